// Assertions for abd_ltsm
`include "abd_defines.vh"
`include "link/abd_sb_msg.vh"
module abd_ltsm_chk (
    input logic                  clk,
    input logic                  rst_n,
    input logic [           1:0] ls_tx_mode,
    input logic [`ABD_LANES-1:0] ls_tx_map,
    input logic                  ls_tx_width8,
    input logic [           1:0] ls_rx_mode,
    input logic [`ABD_LANES-1:0] ls_rx_map,
    input logic                  ls_rx_width8,
    input logic                  ls_test_clear,
    input logic                  ls_active,
    input logic                  ls_link_up,
    input logic                  ls_link_init,
    input logic                  ls_flush,
    input logic                  ls_failed,
    input logic                  ls_retrain,
    input logic [           3:0] ls_state,
    input logic                  ev_retrain,
    input logic                  ev_repair,
    input logic                  ev_train_fail,
    input logic                  cfg_retrain_req,
    input logic                  ev_retrain_drop,
    input logic                  as_rsp_err,
    input logic                  rp_retrain_req,
    input logic                  rp_no_progress,
    input logic                  lane_failure,
    input logic                  far_lane_failed,
    input logic                  map_new,
    input logic                  map_outside,
    input logic                  map_reply,
    input logic                  ev_link_fail,
    input logic                  lt_req_valid,
    input logic                  sb_lt_req_ready,
    input logic                  lt_rsp_valid,
    input logic                  sb_lt_rsp_ready,
    input logic [          63:0] lt_rsp_msg,
    input logic                  rs_store_empty,
    input logic [           3:0] rq_tries,
    input logic                  rq_active,
    input logic                  rq_inflight,
    input logic                  sb_break,
    input logic                  sb_msg_valid,
    input logic                  heard_reg
);

  localparam logic [3:0] REQ_TRIES = 4'd8;

  // Quiet in reset
  always_comb begin
    if (!rst_n) begin
      assert (!ls_active && !ls_link_up && !ls_link_init && !ls_flush && !ls_failed &&
              !ls_retrain && !ls_test_clear && !lt_req_valid && !lt_rsp_valid);
      assert (ls_tx_mode == `ABD_LMODE_OFF && ls_rx_mode == `ABD_LMODE_OFF);
    end
  end

  logic                  rx_in_use;
  logic                  tx_in_data;
  logic [           4:0] rx_lanes;
  logic [           4:0] tx_lanes;
  logic                  up_before;
  logic                  retrain_before;
  logic                  active_before;
  logic                  rx_in_use_before;
  logic                  tx_in_data_before;
  logic [`ABD_LANES-1:0] rx_map_before;
  logic [`ABD_LANES-1:0] tx_map_before;
  logic [           3:0] state_before;
  logic                  retrain_req_before;
  logic                  rst_before;
  logic [           3:0] rsp_type;

  assign rsp_type   = lt_rsp_msg[63:60];

  assign rx_in_use  = (ls_rx_mode == `ABD_LMODE_ALIGN) || (ls_rx_mode == `ABD_LMODE_DATA);
  assign tx_in_data = (ls_tx_mode == `ABD_LMODE_DATA);
  assign rx_lanes   = 5'($countones(ls_rx_map));
  assign tx_lanes   = 5'($countones(ls_tx_map));

  // Last cycle's values, for the checks below
  always_ff @(posedge clk) begin
    up_before          <= ls_link_up;
    retrain_before     <= ls_retrain;
    active_before      <= ls_active;
    rx_in_use_before   <= rx_in_use;
    tx_in_data_before  <= tx_in_data;
    rx_map_before      <= ls_rx_map;
    tx_map_before      <= ls_tx_map;
    state_before       <= ls_state;
    retrain_req_before <= cfg_retrain_req;
    rst_before         <= rst_n;
  end

  // Status follows the state
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) ls_state <= `ABD_LS_FAILED);
  a_active_state :
  assert property (@(posedge clk) disable iff (!rst_n) ls_active == (ls_state == `ABD_LS_ACTIVE));
  a_retrain_state :
  assert property (@(posedge clk) disable iff (!rst_n) ls_retrain == (ls_state == `ABD_LS_RETRAIN));
  a_failed_state :
  assert property (@(posedge clk) disable iff (!rst_n) ls_failed == (ls_state == `ABD_LS_FAILED));
  a_data_only_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ls_tx_mode == `ABD_LMODE_DATA) == ls_active && (ls_rx_mode == `ABD_LMODE_DATA) == ls_active);
  a_up_when_active :
  assert property (@(posedge clk) disable iff (!rst_n) (ls_active || ls_retrain) |-> ls_link_up);
  a_not_up_when_failed :
  assert property (@(posedge clk) disable iff (!rst_n) ls_failed |-> !ls_link_up);

  // Pulses
  a_init_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ls_link_init |-> ls_active ##1 !ls_link_init);
  a_init_on_entry :
  assert property (@(posedge clk) disable iff (!rst_n) ls_link_init |-> !active_before);
  a_flush_drops_up :
  assert property (@(posedge clk) disable iff (!rst_n) ls_flush |-> !ls_link_up && up_before);
  a_up_falls_with_flush :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(ls_link_up) |-> ls_flush);
  a_event_pulses :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ev_retrain |=> !ev_retrain) and (ev_repair |=> !ev_repair) and
      (ev_train_fail |=> !ev_train_fail) and (ls_flush |=> !ls_flush));
  a_retrain_event :
  assert property (@(posedge clk) disable iff (!rst_n) ev_retrain |-> ls_retrain && !retrain_before);

  // A software retrain request either starts a retrain or is counted as refused
  a_retrain_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_before |-> ev_retrain_drop == (retrain_req_before &&
      !(state_before == `ABD_LS_ACTIVE && ls_state == `ABD_LS_RETRAIN)));

  // A response error drops a running link as a far SBINIT request does
  a_rsp_err_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      as_rsp_err && (ls_active || ls_retrain) |=> ls_state == `ABD_LS_RESET && ls_flush);

  // Retrains without progress: a further cause other than a lane failure drops the link
  a_stuck_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      ls_active && rp_no_progress && !lane_failure &&
      (rp_retrain_req || cfg_retrain_req || map_new)
      |=> ls_state == `ABD_LS_RESET && ls_flush && ev_link_fail);
  a_link_fail_cause :
  assert property (@(posedge clk) disable iff (!rst_n) ev_link_fail |-> ls_flush && $past(
      ls_active && rp_no_progress && !lane_failure
  ));

  // A far die's repair is followed at the no-progress level like our own
  a_far_repair :
  assert property (@(posedge clk) disable iff (!rst_n)
      ls_active && far_lane_failed && !as_rsp_err |=> ls_state == `ABD_LS_RETRAIN && !ev_link_fail);

  // Map requests in RESET, SBINIT and FAILED get no reply, not even from the store
  a_map_ignored :
  assert property (@(posedge clk) disable iff (!rst_n) map_outside |-> !map_reply);
  a_link_fail_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ev_link_fail |=> !ev_link_fail);

  // Maps hold while the lanes use them
  a_rx_map_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_in_use && rx_in_use_before |-> ls_rx_map == rx_map_before);
  a_tx_map_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_in_data && tx_in_data_before |-> ls_tx_map == tx_map_before);
  a_rx_width :
  assert property (@(posedge clk) disable iff (!rst_n) ls_active |-> rx_lanes == (ls_rx_width8 ? 8 : 16));
  a_tx_width :
  assert property (@(posedge clk) disable iff (!rst_n) ls_active |-> tx_lanes == (ls_tx_width8 ? 8 : 16));

  // Training requests
  a_tries_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) rq_tries <= REQ_TRIES);
  a_one_frame :
  assert property (@(posedge clk) disable iff (!rst_n) !(sb_lt_req_ready && rq_inflight));
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      lt_req_valid && !sb_lt_req_ready |=> lt_req_valid || !rq_active || (ls_state != state_before));
  a_rsp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      lt_rsp_valid && !sb_lt_rsp_ready && !rs_store_empty |=> lt_rsp_valid);
  a_stale_rsp_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      lt_rsp_valid && !sb_lt_rsp_ready && rs_store_empty &&
      (rsp_type == `ABD_SBM_LT_RSP || rsp_type == `ABD_SBM_MAP_RSP || rsp_type == `ABD_SBM_ALN_RSP)
      |=> !lt_rsp_valid || rsp_type == `ABD_SBM_SBINIT_RSP);

  // A far break takes the link down from training and up states, heard not set
  wire break_acted = sb_break && (ls_state == `ABD_LS_LANETEST || ls_state == `ABD_LS_MAP ||
      ls_state == `ABD_LS_DESKEW || ls_state == `ABD_LS_ACTIVE || ls_state == `ABD_LS_RETRAIN);
  a_break_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      break_acted |=> ls_state == `ABD_LS_RESET && !heard_reg && ls_flush == $past(
      ls_link_up
  ));
  a_break_alone :
  assert property (@(posedge clk) disable iff (!rst_n) sb_break |-> !sb_msg_valid);

endmodule

bind abd_ltsm abd_ltsm_chk u_ltsm_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ls_tx_mode     (ls_tx_mode),
    .ls_tx_map      (ls_tx_map),
    .ls_tx_width8   (ls_tx_width8),
    .ls_rx_mode     (ls_rx_mode),
    .ls_rx_map      (ls_rx_map),
    .ls_rx_width8   (ls_rx_width8),
    .ls_test_clear  (ls_test_clear),
    .ls_active      (ls_active),
    .ls_link_up     (ls_link_up),
    .ls_link_init   (ls_link_init),
    .ls_flush       (ls_flush),
    .ls_failed      (ls_failed),
    .ls_retrain     (ls_retrain),
    .ls_state       (ls_state),
    .ev_retrain     (ev_retrain),
    .ev_repair      (ev_repair),
    .ev_train_fail  (ev_train_fail),
    .cfg_retrain_req(cfg_retrain_req),
    .ev_retrain_drop(ev_retrain_drop),
    .as_rsp_err     (as_rsp_err),
    .rp_retrain_req (rp_retrain_req),
    .rp_no_progress (rp_no_progress),
    .lane_failure   (lane_failure),
    .far_lane_failed(far_lane_failed),
    .map_new        (map_new),
    .map_outside    (rx_map && !map_state),
    .map_reply      (rs_send && (rs_send_type == `ABD_SBM_MAP_RSP)),
    .ev_link_fail   (ev_link_fail),
    .lt_req_valid   (lt_req_valid),
    .sb_lt_req_ready(sb_lt_req_ready),
    .lt_rsp_valid   (lt_rsp_valid),
    .sb_lt_rsp_ready(sb_lt_rsp_ready),
    .lt_rsp_msg     (lt_rsp_msg),
    .rs_store_empty (rs_store_empty),
    .rq_tries       (u_request.tries_reg),
    .rq_active      (u_request.active_reg),
    .rq_inflight    (u_request.inflight_reg),
    .sb_break       (sb_break),
    .sb_msg_valid   (sb_msg_valid),
    .heard_reg      (heard_reg)
);
