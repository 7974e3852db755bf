// Link management: ltsm and sideband channel
`include "abd_defines.vh"
module abd_link (
    input  wire                     clk,
    input  wire                     rst_n,
    // sideband pins
    output wire                     sb_tx,
    input  wire                     sb_rx,
    // configuration
    input  wire [              7:0] cfg_sb_bit_time,
    input  wire                     cfg_retrain_req,
    // lane transmit control
    output wire [              1:0] ls_tx_mode,
    output wire [   `ABD_LANES-1:0] ls_tx_map,
    output wire                     ls_tx_reverse,
    output wire                     ls_tx_width8,
    // lane receive control
    output wire [              1:0] ls_rx_mode,
    output wire [   `ABD_LANES-1:0] ls_rx_map,
    output wire                     ls_rx_reverse,
    output wire                     ls_rx_width8,
    output wire                     ls_test_clear,
    // lane status
    input  wire [`ABD_LANES*16-1:0] lr_test_err,
    input  wire                     dk_aligned,
    input  wire [   `ABD_LANES-1:0] dk_lane_seen,
    input  wire [ `ABD_LANES*5-1:0] dk_lane_id,
    input  wire [   `ABD_LANES-1:0] dk_lane_failed,
    // flit layer control
    output wire                     ls_active,
    output wire                     ls_link_up,
    output wire                     ls_link_init,
    output wire                     ls_flush,
    output wire                     ls_failed,
    output wire                     ls_retrain,
    input  wire                     rp_retrain_req,
    input  wire                     as_rsp_err,
    input  wire                     rp_no_progress,
    // deterministic report
    input  wire                     dl_report_known,
    input  wire [   `ABD_SEQ_W-1:0] dl_report_seq,
    output wire                     ls_far_report,
    output wire                     ls_far_known,
    output wire [   `ABD_SEQ_W-1:0] ls_far_seq,
    // remote register window, local requests to the far die
    input  wire                     rg_rw_req_valid,
    output wire                     sb_rw_req_ready,
    input  wire                     rg_rw_req_write,
    input  wire [  `ABD_APB_AW-1:0] rg_rw_req_addr,
    input  wire [  `ABD_APB_DW-1:0] rg_rw_req_wdata,
    output wire                     sb_rw_rsp_valid,
    output wire [  `ABD_APB_DW-1:0] sb_rw_rsp_rdata,
    output wire                     sb_rw_rsp_err,
    // register access requested by the far die
    output wire                     sb_ra_req_valid,
    output wire                     sb_ra_req_write,
    output wire [  `ABD_APB_AW-1:0] sb_ra_req_addr,
    output wire [  `ABD_APB_DW-1:0] sb_ra_req_wdata,
    input  wire                     rg_ra_rsp_valid,
    input  wire [  `ABD_APB_DW-1:0] rg_ra_rsp_rdata,
    input  wire                     rg_ra_rsp_err,
    // status and events
    output wire [              3:0] ls_state,
    output wire                     ev_retrain,
    output wire                     ev_repair,
    output wire                     ev_train_fail,
    output wire                     ev_sb_err,
    output wire                     ev_retrain_drop,
    output wire                     ev_link_fail
);

  wire        lt_req_valid;
  wire [63:0] lt_req_msg;
  wire        sb_lt_req_ready;
  wire        sb_lt_req_done;
  wire        lt_rsp_valid;
  wire [63:0] lt_rsp_msg;
  wire        sb_lt_rsp_ready;
  wire        sb_lt_rsp_done;
  wire        lt_open;
  wire        lt_restart;
  wire        sb_msg_valid;
  wire [63:0] sb_msg;
  wire        sb_tick;
  wire        sb_break;

  abd_ltsm u_ltsm (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_retrain_req(cfg_retrain_req),
      .rp_retrain_req (rp_retrain_req),
      .as_rsp_err     (as_rsp_err),
      .rp_no_progress (rp_no_progress),
      .dl_report_known(dl_report_known),
      .dl_report_seq  (dl_report_seq),
      .ls_far_report  (ls_far_report),
      .ls_far_known   (ls_far_known),
      .ls_far_seq     (ls_far_seq),
      .ls_tx_mode     (ls_tx_mode),
      .ls_tx_map      (ls_tx_map),
      .ls_tx_reverse  (ls_tx_reverse),
      .ls_tx_width8   (ls_tx_width8),
      .ls_rx_mode     (ls_rx_mode),
      .ls_rx_map      (ls_rx_map),
      .ls_rx_reverse  (ls_rx_reverse),
      .ls_rx_width8   (ls_rx_width8),
      .ls_test_clear  (ls_test_clear),
      .lr_test_err    (lr_test_err),
      .dk_aligned     (dk_aligned),
      .dk_lane_seen   (dk_lane_seen),
      .dk_lane_id     (dk_lane_id),
      .dk_lane_failed (dk_lane_failed),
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
      .ev_retrain_drop(ev_retrain_drop),
      .ev_link_fail   (ev_link_fail),
      .lt_req_valid   (lt_req_valid),
      .lt_req_msg     (lt_req_msg),
      .sb_lt_req_ready(sb_lt_req_ready),
      .sb_lt_req_done (sb_lt_req_done),
      .lt_rsp_valid   (lt_rsp_valid),
      .lt_rsp_msg     (lt_rsp_msg),
      .sb_lt_rsp_ready(sb_lt_rsp_ready),
      .sb_lt_rsp_done (sb_lt_rsp_done),
      .lt_open        (lt_open),
      .lt_restart     (lt_restart),
      .sb_msg_valid   (sb_msg_valid),
      .sb_msg         (sb_msg),
      .sb_tick        (sb_tick),
      .sb_break       (sb_break)
  );

  abd_sideband u_sideband (
      .clk            (clk),
      .rst_n          (rst_n),
      .sb_tx          (sb_tx),
      .sb_rx          (sb_rx),
      .cfg_sb_bit_time(cfg_sb_bit_time),
      .rg_rw_req_valid(rg_rw_req_valid),
      .sb_rw_req_ready(sb_rw_req_ready),
      .rg_rw_req_write(rg_rw_req_write),
      .rg_rw_req_addr (rg_rw_req_addr),
      .rg_rw_req_wdata(rg_rw_req_wdata),
      .sb_rw_rsp_valid(sb_rw_rsp_valid),
      .sb_rw_rsp_rdata(sb_rw_rsp_rdata),
      .sb_rw_rsp_err  (sb_rw_rsp_err),
      .sb_ra_req_valid(sb_ra_req_valid),
      .sb_ra_req_write(sb_ra_req_write),
      .sb_ra_req_addr (sb_ra_req_addr),
      .sb_ra_req_wdata(sb_ra_req_wdata),
      .rg_ra_rsp_valid(rg_ra_rsp_valid),
      .rg_ra_rsp_rdata(rg_ra_rsp_rdata),
      .rg_ra_rsp_err  (rg_ra_rsp_err),
      .lt_req_valid   (lt_req_valid),
      .lt_req_msg     (lt_req_msg),
      .sb_lt_req_ready(sb_lt_req_ready),
      .sb_lt_req_done (sb_lt_req_done),
      .lt_rsp_valid   (lt_rsp_valid),
      .lt_rsp_msg     (lt_rsp_msg),
      .sb_lt_rsp_ready(sb_lt_rsp_ready),
      .sb_lt_rsp_done (sb_lt_rsp_done),
      .lt_open        (lt_open),
      .lt_restart     (lt_restart),
      .sb_msg_valid   (sb_msg_valid),
      .sb_msg         (sb_msg),
      .sb_tick        (sb_tick),
      .sb_break       (sb_break),
      .ev_sb_err      (ev_sb_err)
  );

endmodule
