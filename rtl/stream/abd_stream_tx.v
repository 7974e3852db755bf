// Stream send buffer and head-message offer for one class
`include "abd_defines.vh"
module abd_stream_tx (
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

  // Head message and the one behind it
  reg                      head_valid_reg;
  reg                      next_valid_reg;
  reg  [`ABD_STREAM_W-1:0] head_reg;
  reg  [`ABD_STREAM_W-1:0] next_reg;
  reg  [              1:0] offset_reg;

  wire [              2:0] remaining = head_valid_reg ? MSG_SLOTS - {1'b0, offset_reg} : 3'd0;
  wire                     push = s_stream_valid && s_stream_ready;

  // A take in the flush cycle is dropped by the packer, so the head is
  // offered again from its first slot.
  wire                     pop = head_valid_reg && !ls_flush && (pk_st_take == remaining);

  assign s_stream_ready = rst_n && !next_valid_reg;
  assign st_tx_count    = rst_n ? remaining : 3'd0;
  assign st_tx_slots    = head_reg >> {offset_reg, 7'd0};

  always @(posedge clk) begin
    if (!rst_n) begin
      head_valid_reg <= 1'b0;
      next_valid_reg <= 1'b0;
    end else if (pop) begin
      head_valid_reg <= next_valid_reg || push;
      next_valid_reg <= 1'b0;
    end else if (push) begin
      head_valid_reg <= 1'b1;
      next_valid_reg <= head_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (pop && next_valid_reg) begin
      head_reg <= next_reg;
    end else if (push && (pop || !head_valid_reg)) begin
      head_reg <= s_stream_data;
    end
    if (push && head_valid_reg && !pop) begin
      next_reg <= s_stream_data;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || ls_flush || pop) begin
      offset_reg <= 2'd0;
    end else begin
      offset_reg <= offset_reg + pk_st_take[1:0];
    end
  end

endmodule
