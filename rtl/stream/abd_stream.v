// Stream bridge: four credited message classes
`include "abd_defines.vh"
module abd_stream (
    input  wire                                  clk,
    input  wire                                  rst_n,
    // stream slave ports
    input  wire [              `ABD_STREAMS-1:0] s_stream_valid,
    output wire [              `ABD_STREAMS-1:0] s_stream_ready,
    input  wire [`ABD_STREAMS*`ABD_STREAM_W-1:0] s_stream_data,
    // stream master ports
    output wire [              `ABD_STREAMS-1:0] m_stream_valid,
    input  wire [              `ABD_STREAMS-1:0] m_stream_ready,
    output wire [`ABD_STREAMS*`ABD_STREAM_W-1:0] m_stream_data,
    // link state
    input  wire                                  ls_flush,
    // send side to packer
    output wire [            `ABD_STREAMS*3-1:0] st_tx_count,
    output wire [`ABD_STREAMS*`ABD_WORD4_W-1:0]  st_tx_slots,
    input  wire [            `ABD_STREAMS*3-1:0] pk_st_take,
    // receive side from rxcheck
    input  wire                                  rx_flit_valid,
    input  wire [              `ABD_SLOTS_W-1:0] rx_flit_slots,
    input  wire [              `ABD_SLOTS*4-1:0] rx_flit_types,
    // receive buffer credits
    output wire [`ABD_STREAMS*`ABD_CR_FREE_W-1:0] st_rcv_free,
    output wire [  `ABD_STREAMS*`ABD_CR_W-1:0]    st_rcv_used
);

  assign s_stream_ready = {`ABD_STREAMS{1'b0}};
  assign m_stream_valid = {`ABD_STREAMS{1'b0}};
  assign m_stream_data  = {(`ABD_STREAMS * `ABD_STREAM_W) {1'b0}};
  assign st_tx_count    = {(`ABD_STREAMS * 3) {1'b0}};
  assign st_tx_slots    = {(`ABD_STREAMS * `ABD_WORD4_W) {1'b0}};
  assign st_rcv_free    = {(`ABD_STREAMS * `ABD_CR_FREE_W) {1'b0}};
  assign st_rcv_used    = {(`ABD_STREAMS * `ABD_CR_W) {1'b0}};

endmodule
