// One die's link unit with its lane units, no flit layer
`include "abd_defines.vh"
module tb_link_die (
    input  wire                  clk,
    input  wire                  rst_n,
    output wire                  sb_tx,
    input  wire                  sb_rx,
    input  wire                  cfg_retrain_req,
    input  wire                  as_rsp_err,
    output wire [`ABD_PHY_W-1:0] phy_tx_data,
    input  wire [`ABD_PHY_W-1:0] phy_rx_data,
    output wire [          31:0] status,
    output wire [`ABD_LANES-1:0] tx_map,
    output wire                  tx_reverse,
    output wire                  tx_width8,
    output wire [`ABD_LANES-1:0] rx_map,
    output wire                  rx_reverse,
    output wire                  rx_width8,
    output wire                  lr_beat_valid
);

  localparam [15:0] MARKER_PERIOD = 16'd256;
  localparam [3:0] LANE_FAIL_LIMIT = 4'd2;
  localparam [7:0] BIT_TIME = 8'd4;

  wire [              1:0] ls_tx_mode;
  wire [              1:0] ls_rx_mode;
  wire                     ls_test_clear;
  wire [`ABD_LANES*16-1:0] lr_test_err;
  wire                     dk_aligned;
  wire [   `ABD_LANES-1:0] dk_lane_seen;
  wire [ `ABD_LANES*5-1:0] dk_lane_id;
  wire [   `ABD_LANES-1:0] dk_lane_failed;
  wire                     dk_valid;
  wire [   `ABD_LANES-1:0] dk_marker;
  wire [   `ABD_PHY_W-1:0] dk_data;
  wire [  `ABD_TIME_W-1:0] dk_stamp;
  wire                     ls_active;
  wire                     ls_link_up;
  wire                     ls_link_init;
  wire                     ls_flush;
  wire                     ls_failed;
  wire                     ls_retrain;
  wire [              3:0] ls_state;
  wire                     ev_retrain;
  wire                     ev_repair;
  wire                     ev_train_fail;
  wire                     ev_sb_err;
  wire                     ev_marker_err;
  wire                     sb_rw_req_ready;
  wire                     sb_rw_rsp_valid;
  wire [  `ABD_APB_DW-1:0] sb_rw_rsp_rdata;
  wire                     sb_rw_rsp_err;
  wire                     sb_ra_req_valid;
  wire                     sb_ra_req_write;
  wire [  `ABD_APB_AW-1:0] sb_ra_req_addr;
  wire [  `ABD_APB_DW-1:0] sb_ra_req_wdata;
  wire                     lt_beat_ready;
  wire                     lt_time_stamp_valid;
  wire [  `ABD_TIME_W-1:0] lt_time_stamp;
  wire [  `ABD_BEAT_W-1:0] lr_beat_data;
  wire                     lr_beat_first;
  wire [  `ABD_TIME_W-1:0] lr_beat_stamp;

  abd_link u_link (
      .clk            (clk),
      .rst_n          (rst_n),
      .sb_tx          (sb_tx),
      .sb_rx          (sb_rx),
      .cfg_sb_bit_time(BIT_TIME),
      .cfg_retrain_req(cfg_retrain_req),
      .ls_tx_mode     (ls_tx_mode),
      .ls_tx_map      (tx_map),
      .ls_tx_reverse  (tx_reverse),
      .ls_tx_width8   (tx_width8),
      .ls_rx_mode     (ls_rx_mode),
      .ls_rx_map      (rx_map),
      .ls_rx_reverse  (rx_reverse),
      .ls_rx_width8   (rx_width8),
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
      .rp_retrain_req (1'b0),
      .as_rsp_err     (as_rsp_err),
      .rp_no_progress (1'b0),
      .rg_rw_req_valid(1'b0),
      .sb_rw_req_ready(sb_rw_req_ready),
      .rg_rw_req_write(1'b0),
      .rg_rw_req_addr ({`ABD_APB_AW{1'b0}}),
      .rg_rw_req_wdata({`ABD_APB_DW{1'b0}}),
      .sb_rw_rsp_valid(sb_rw_rsp_valid),
      .sb_rw_rsp_rdata(sb_rw_rsp_rdata),
      .sb_rw_rsp_err  (sb_rw_rsp_err),
      .sb_ra_req_valid(sb_ra_req_valid),
      .sb_ra_req_write(sb_ra_req_write),
      .sb_ra_req_addr (sb_ra_req_addr),
      .sb_ra_req_wdata(sb_ra_req_wdata),
      .rg_ra_rsp_valid(1'b0),
      .rg_ra_rsp_rdata({`ABD_APB_DW{1'b0}}),
      .rg_ra_rsp_err  (1'b0),
      .ls_state       (ls_state),
      .ev_retrain     (ev_retrain),
      .ev_repair      (ev_repair),
      .ev_train_fail  (ev_train_fail),
      .ev_sb_err      (ev_sb_err)
  );

  abd_lane_tx u_lane_tx (
      .clk                (clk),
      .rst_n              (rst_n),
      .ls_tx_mode         (ls_tx_mode),
      .ls_tx_map          (tx_map),
      .ls_tx_reverse      (tx_reverse),
      .ls_tx_width8       (tx_width8),
      .cfg_marker_period  (MARKER_PERIOD),
      .rp_beat_valid      (1'b0),
      .rp_beat_data       ({`ABD_BEAT_W{1'b0}}),
      .rp_beat_first      (1'b0),
      .rp_beat_time       (1'b0),
      .lt_beat_ready      (lt_beat_ready),
      .phy_tx_data        (phy_tx_data),
      .phy_tx_ready       (1'b1),
      .tm_mono            ({`ABD_TIME_W{1'b0}}),
      .lt_time_stamp_valid(lt_time_stamp_valid),
      .lt_time_stamp      (lt_time_stamp)
  );

  abd_deskew u_deskew (
      .clk                (clk),
      .rst_n              (rst_n),
      .phy_rx_data        (phy_rx_data),
      .phy_rx_valid       (1'b1),
      .ls_rx_mode         (ls_rx_mode),
      .ls_rx_map          (rx_map),
      .ls_rx_reverse      (rx_reverse),
      .cfg_marker_period  (MARKER_PERIOD),
      .cfg_lane_fail_limit(LANE_FAIL_LIMIT),
      .tm_mono            ({`ABD_TIME_W{1'b0}}),
      .dk_valid           (dk_valid),
      .dk_marker          (dk_marker),
      .dk_data            (dk_data),
      .dk_stamp           (dk_stamp),
      .dk_aligned         (dk_aligned),
      .dk_lane_seen       (dk_lane_seen),
      .dk_lane_id         (dk_lane_id),
      .dk_lane_failed     (dk_lane_failed),
      .ev_marker_err      (ev_marker_err)
  );

  abd_lane_rx u_lane_rx (
      .clk          (clk),
      .rst_n        (rst_n),
      .dk_valid     (dk_valid),
      .dk_marker    (dk_marker),
      .dk_data      (dk_data),
      .dk_stamp     (dk_stamp),
      .ls_rx_mode   (ls_rx_mode),
      .ls_rx_map    (rx_map),
      .ls_rx_reverse(rx_reverse),
      .ls_rx_width8 (rx_width8),
      .ls_test_clear(ls_test_clear),
      .lr_beat_valid(lr_beat_valid),
      .lr_beat_data (lr_beat_data),
      .lr_beat_first(lr_beat_first),
      .lr_beat_stamp(lr_beat_stamp),
      .lr_test_err  (lr_test_err)
  );

  // Same packing as the link pair testbench
  assign status = {
    10'd0,
    sb_rw_rsp_valid,
    sb_ra_req_valid,
    sb_tx,
    ev_sb_err,
    ev_train_fail,
    ev_repair,
    ev_retrain,
    ls_state,
    ls_retrain,
    ls_failed,
    ls_flush,
    ls_link_init,
    ls_link_up,
    ls_active,
    ls_test_clear,
    ls_rx_mode,
    ls_tx_mode
  };

endmodule
