// Stream send FIFO and head-message offer for one class
`include "abd_defines.vh"
module abd_stream_tx #(
    parameter integer DEPTH = 4,
    parameter integer AW    = 2
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     ls_flush,
    // stream slave port
    input  wire                     s_stream_valid,
    output wire                     s_stream_ready,
    input  wire [`ABD_STREAM_W-1:0] s_stream_data,
    // offer to the packer
    output wire [              2:0] st_tx_count,
    output wire [ `ABD_WORD4_W-1:0] st_tx_slots,
    input  wire [              2:0] pk_st_take
);

  localparam [2:0] MSG_SLOTS = 3'd4;

  wire                     fifo_ready;
  wire                     head_valid;
  wire [`ABD_STREAM_W-1:0] head_data;
  wire [             AW:0] fifo_count;
  wire                     pop;
  wire [              2:0] remaining;

  reg  [              1:0] offset_reg;

  abd_fifo #(
      .WIDTH(`ABD_STREAM_W),
      .DEPTH(DEPTH),
      .AW   (AW)
  ) u_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (1'b0),
      .s_valid(s_stream_valid && rst_n),
      .s_ready(fifo_ready),
      .s_data (s_stream_data),
      .m_valid(head_valid),
      .m_ready(pop),
      .m_data (head_data),
      .count  (fifo_count)
  );

  // Head offer
  assign remaining = head_valid ? MSG_SLOTS - {1'b0, offset_reg} : 3'd0;
  assign st_tx_count = rst_n ? remaining : 3'd0;
  assign st_tx_slots = head_data >> {offset_reg, 7'd0};

  // A take in the flush cycle is dropped by the packer, so the head is
  // offered again from its first slot.
  assign pop = head_valid && !ls_flush && (pk_st_take == remaining);

  always @(posedge clk) begin
    if (!rst_n || ls_flush || pop) begin
      offset_reg <= 2'd0;
    end else begin
      offset_reg <= offset_reg + pk_st_take[1:0];
    end
  end

  assign s_stream_ready = rst_n && fifo_ready;

  wire unused_count = &{1'b0, fifo_count};

endmodule
