// Replay: sequence numbers, replay RAM, go-back-N, header fill-in and CRC
`include "abd_defines.vh"
module abd_replay (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          ls_active,
    input  wire                          ls_link_init,
    input  wire                          ls_flush,
    input  wire                          ls_retrain,
    input  wire [                  15:0] cfg_replay_timeout,
    input  wire [                   7:0] cfg_replay_limit,
    // flits from packer
    input  wire                          pk_flit_valid,
    input  wire [                   1:0] pk_flit_kind,
    input  wire [    `ABD_CONTENT_W-1:0] pk_flit_data,
    input  wire [   `ABD_DEADLINE_W-1:0] pk_flit_deadline,
    output wire                          rp_flit_ready,
    output wire                          rp_full,
    // ack and nak received from the far die
    input  wire                          rx_ack_valid,
    input  wire [        `ABD_SEQ_W-1:0] rx_ack_seq,
    input  wire                          rx_nak,
    input  wire                          rx_nak_id,
    // ack and nak to send
    input  wire [        `ABD_SEQ_W-1:0] rx_my_ack_seq,
    input  wire                          rx_my_nak,
    input  wire                          rx_my_nak_id,
    // late check of deterministic messages
    input  wire [       `ABD_TIME_W-1:0] tm_mono,
    // beats to lane transmit
    output wire                          rp_beat_valid,
    output wire [       `ABD_BEAT_W-1:0] rp_beat_data,
    output wire                          rp_beat_first,
    output wire                          rp_beat_time,
    input  wire                          lt_beat_ready,
    // retrain request and events
    output wire                          rp_retrain_req,
    output wire                          ev_replay,
    output wire                          ev_timeout,
    output wire                          ev_flit_sent
);

  assign rp_flit_ready  = 1'b0;
  assign rp_full        = 1'b0;
  assign rp_beat_valid  = 1'b0;
  assign rp_beat_data   = {`ABD_BEAT_W{1'b0}};
  assign rp_beat_first  = 1'b0;
  assign rp_beat_time   = 1'b0;
  assign rp_retrain_req = 1'b0;
  assign ev_replay      = 1'b0;
  assign ev_timeout     = 1'b0;
  assign ev_flit_sent   = 1'b0;

endmodule
