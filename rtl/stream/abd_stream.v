// Stream bridge: four credited message classes
`include "abd_defines.vh"
// Each class has a two-message send buffer that offers its head message to the
// packer and a receive buffer that rebuilds messages from the slots of its
// class. A flit is registered once and unpacked in two halves, slots 0 to 7 in
// the next cycle and slots 8 to 14 in the one after, which relies on flits
// being at least two cycles apart.
module abd_stream (
    input  wire                                   clk,
    input  wire                                   rst_n,
    // stream slave ports
    input  wire [               `ABD_STREAMS-1:0] s_stream_valid,
    output wire [               `ABD_STREAMS-1:0] s_stream_ready,
    input  wire [ `ABD_STREAMS*`ABD_STREAM_W-1:0] s_stream_data,
    // stream master ports
    output wire [               `ABD_STREAMS-1:0] m_stream_valid,
    input  wire [               `ABD_STREAMS-1:0] m_stream_ready,
    output wire [ `ABD_STREAMS*`ABD_STREAM_W-1:0] m_stream_data,
    // link state
    input  wire                                   ls_flush,
    // send side to packer
    output wire [             `ABD_STREAMS*3-1:0] st_tx_count,
    output wire [  `ABD_STREAMS*`ABD_WORD4_W-1:0] st_tx_slots,
    input  wire [             `ABD_STREAMS*3-1:0] pk_st_take,
    // receive side from rxcheck
    input  wire                                   rx_flit_valid,
    input  wire [               `ABD_SLOTS_W-1:0] rx_flit_slots,
    input  wire [               `ABD_SLOTS*4-1:0] rx_flit_types,
    // receive buffer credits
    output wire [`ABD_STREAMS*`ABD_CR_FREE_W-1:0] st_rcv_free,
    output wire [     `ABD_STREAMS*`ABD_CR_W-1:0] st_rcv_used
);

  localparam integer HALF_SLOTS = 8;
  localparam integer SW = `ABD_SLOT_W;
  localparam integer TW = 4;

  // Registered flit
  reg                     lower_valid_reg;
  reg                     upper_valid_reg;
  reg [ `ABD_SLOTS_W-1:0] flit_slots_reg;
  reg [`ABD_SLOTS*TW-1:0] flit_types_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lower_valid_reg <= 1'b0;
      upper_valid_reg <= 1'b0;
    end else begin
      lower_valid_reg <= rx_flit_valid;
      upper_valid_reg <= lower_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (rx_flit_valid) begin
      flit_slots_reg <= rx_flit_slots;
      flit_types_reg <= rx_flit_types;
    end
  end

  // Half being unpacked
  wire                     half_valid = lower_valid_reg || upper_valid_reg;
  wire [HALF_SLOTS*SW-1:0] half_slots;
  wire [HALF_SLOTS*TW-1:0] half_types;

  assign half_slots = upper_valid_reg ? {{SW{1'b0}}, flit_slots_reg[`ABD_SLOTS_W-1:HALF_SLOTS*SW]} :
      flit_slots_reg[HALF_SLOTS*SW-1:0];
  assign half_types = upper_valid_reg ?
      {`ABD_SC_IDLE, flit_types_reg[`ABD_SLOTS*TW-1:HALF_SLOTS*TW]} :
      flit_types_reg[HALF_SLOTS*TW-1:0];

  // A flush waits for the last half of every flit delivered up to its cycle,
  // so that those slots are unpacked before the partial message drops.
  reg  [1:0] flush_wait_reg;
  wire       clear_now = ls_flush && !rx_flit_valid && !lower_valid_reg;
  wire       clear_partial = clear_now || (flush_wait_reg == 2'd1);

  always @(posedge clk) begin
    if (!rst_n) begin
      flush_wait_reg <= 2'd0;
    end else if (ls_flush && rx_flit_valid) begin
      flush_wait_reg <= 2'd2;
    end else if (ls_flush && lower_valid_reg) begin
      flush_wait_reg <= 2'd1;
    end else if (flush_wait_reg != 2'd0) begin
      flush_wait_reg <= flush_wait_reg - 2'd1;
    end
  end

  genvar c;
  genvar s;
  generate
    for (c = 0; c < `ABD_STREAMS; c = c + 1) begin : g_class
      wire [HALF_SLOTS-1:0] half_mask;

      for (s = 0; s < HALF_SLOTS; s = s + 1) begin : g_slot
        assign half_mask[s] = half_valid && (half_types[TW*s+:TW] == `ABD_SC_ST0 + c);
      end

      abd_stream_tx u_tx (
          .clk           (clk),
          .rst_n         (rst_n),
          .ls_flush      (ls_flush),
          .s_stream_valid(s_stream_valid[c]),
          .s_stream_ready(s_stream_ready[c]),
          .s_stream_data (s_stream_data[`ABD_STREAM_W*c+:`ABD_STREAM_W]),
          .st_tx_count   (st_tx_count[3*c+:3]),
          .st_tx_slots   (st_tx_slots[`ABD_WORD4_W*c+:`ABD_WORD4_W]),
          .pk_st_take    (pk_st_take[3*c+:3])
      );

      abd_stream_rx #(
          .HALF_SLOTS(HALF_SLOTS)
      ) u_rx (
          .clk           (clk),
          .rst_n         (rst_n),
          .half_mask     (half_mask),
          .half_slots    (half_slots),
          .clear_partial (clear_partial),
          .m_stream_valid(m_stream_valid[c]),
          .m_stream_ready(m_stream_ready[c]),
          .m_stream_data (m_stream_data[`ABD_STREAM_W*c+:`ABD_STREAM_W]),
          .st_rcv_free   (st_rcv_free[`ABD_CR_FREE_W*c+:`ABD_CR_FREE_W]),
          .st_rcv_used   (st_rcv_used[`ABD_CR_W*c+:`ABD_CR_W])
      );
    end
  endgenerate

endmodule
