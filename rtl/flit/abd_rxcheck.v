// Receive check: CRC, sequence check, nak generation and slot decode
`include "abd_defines.vh"
module abd_rxcheck (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              ls_active,
    input  wire                              ls_link_init,
    input  wire                              ls_flush,
    // beats from lane receive
    input  wire                              lr_beat_valid,
    input  wire [           `ABD_BEAT_W-1:0] lr_beat_data,
    input  wire                              lr_beat_first,
    input  wire [           `ABD_TIME_W-1:0] lr_beat_stamp,
    // ack and nak received, to the local replay unit
    output wire                              rx_ack_valid,
    output wire [            `ABD_SEQ_W-1:0] rx_ack_seq,
    output wire                              rx_nak,
    output wire                              rx_nak_id,
    // ack and nak to send
    output wire [            `ABD_SEQ_W-1:0] rx_my_ack_seq,
    output wire                              rx_my_nak,
    output wire                              rx_my_nak_id,
    // credit return of an accepted flit
    output wire                              rx_cr_ret_valid,
    output wire [                       2:0] rx_cr_ret_class,
    output wire [                       4:0] rx_cr_ret_count,
    // slots of an accepted flit
    output wire                              rx_flit_valid,
    output wire [          `ABD_SLOTS_W-1:0] rx_flit_slots,
    output wire [          `ABD_SLOTS*4-1:0] rx_flit_types,
    // deterministic message
    output wire                              rx_det_valid,
    output wire [            `ABD_DET_W-1:0] rx_det_msg,
    output wire [         `ABD_LAUNCH_W-1:0] rx_det_launch,
    output wire                              rx_det_late,
    // time flit
    output wire                              rx_time_valid,
    output wire [   `ABD_TIME_PAYLOAD_W-1:0] rx_time_payload,
    output wire [           `ABD_TIME_W-1:0] rx_time_stamp,
    // events
    output wire                              ev_crc_err,
    output wire                              ev_nak_sent
);

  assign rx_ack_valid    = 1'b0;
  assign rx_ack_seq      = {`ABD_SEQ_W{1'b0}};
  assign rx_nak          = 1'b0;
  assign rx_nak_id       = 1'b0;
  assign rx_my_ack_seq   = {`ABD_SEQ_W{1'b0}};
  assign rx_my_nak       = 1'b0;
  assign rx_my_nak_id    = 1'b0;
  assign rx_cr_ret_valid = 1'b0;
  assign rx_cr_ret_class = 3'd0;
  assign rx_cr_ret_count = 5'd0;
  assign rx_flit_valid   = 1'b0;
  assign rx_flit_slots   = {`ABD_SLOTS_W{1'b0}};
  assign rx_flit_types   = {(`ABD_SLOTS * 4) {1'b0}};
  assign rx_det_valid    = 1'b0;
  assign rx_det_msg      = {`ABD_DET_W{1'b0}};
  assign rx_det_launch   = {`ABD_LAUNCH_W{1'b0}};
  assign rx_det_late     = 1'b0;
  assign rx_time_valid   = 1'b0;
  assign rx_time_payload = {`ABD_TIME_PAYLOAD_W{1'b0}};
  assign rx_time_stamp   = {`ABD_TIME_W{1'b0}};
  assign ev_crc_err      = 1'b0;
  assign ev_nak_sent     = 1'b0;

endmodule
