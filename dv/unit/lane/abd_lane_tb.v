// Lane and deskew testbench top: transmit and receive halves, PHY left open
`include "abd_defines.vh"
module abd_lane_tb (
    input  wire                     clk,
    input  wire                     rst_n,
    // transmit side
    input  wire [              1:0] tx_mode,
    input  wire [   `ABD_LANES-1:0] tx_map,
    input  wire                     tx_reverse,
    input  wire                     tx_width8,
    input  wire [             15:0] marker_period,
    input  wire                     rp_beat_valid,
    input  wire [  `ABD_BEAT_W-1:0] rp_beat_data,
    input  wire                     rp_beat_first,
    input  wire                     rp_beat_time,
    output wire                     lt_beat_ready,
    output wire [   `ABD_PHY_W-1:0] phy_tx_data,
    input  wire                     phy_tx_ready,
    output wire                     lt_time_stamp_valid,
    output wire [  `ABD_TIME_W-1:0] lt_time_stamp,
    // receive side
    input  wire [   `ABD_PHY_W-1:0] phy_rx_data,
    input  wire                     phy_rx_valid,
    input  wire [              1:0] rx_mode,
    input  wire [   `ABD_LANES-1:0] rx_map,
    input  wire                     rx_reverse,
    input  wire                     rx_width8,
    input  wire [              3:0] lane_fail_limit,
    input  wire                     test_clear,
    output wire                     dk_valid,
    output wire                     dk_aligned,
    output wire [   `ABD_LANES-1:0] dk_lane_seen,
    output wire [ `ABD_LANES*5-1:0] dk_lane_id,
    output wire [   `ABD_LANES-1:0] dk_lane_failed,
    output wire                     ev_marker_err,
    output wire                     lr_beat_valid,
    output wire [  `ABD_BEAT_W-1:0] lr_beat_data,
    output wire                     lr_beat_first,
    output wire [  `ABD_TIME_W-1:0] lr_beat_stamp,
    output wire [`ABD_LANES*16-1:0] lr_test_err,
    output wire                     ev_beat_drop,
    // cycle count used as tm_mono
    output wire [  `ABD_TIME_W-1:0] tm_mono
);

  reg  [`ABD_TIME_W-1:0] tm_mono_reg;
  wire [ `ABD_LANES-1:0] dk_marker;
  wire [ `ABD_PHY_W-1:0] dk_data;
  wire [`ABD_TIME_W-1:0] dk_stamp;

  // Free-running time, never reset, so stamps stay comparable across resets
  initial tm_mono_reg = {`ABD_TIME_W{1'b0}};
  always @(posedge clk) begin
    tm_mono_reg <= tm_mono_reg + 1'b1;
  end
  assign tm_mono = tm_mono_reg;

  abd_lane_tx u_lane_tx (
      .clk                (clk),
      .rst_n              (rst_n),
      .ls_tx_mode         (tx_mode),
      .ls_tx_map          (tx_map),
      .ls_tx_reverse      (tx_reverse),
      .ls_tx_width8       (tx_width8),
      .cfg_marker_period  (marker_period),
      .rp_beat_valid      (rp_beat_valid),
      .rp_beat_data       (rp_beat_data),
      .rp_beat_first      (rp_beat_first),
      .rp_beat_time       (rp_beat_time),
      .lt_beat_ready      (lt_beat_ready),
      .phy_tx_data        (phy_tx_data),
      .phy_tx_ready       (phy_tx_ready),
      .tm_mono            (tm_mono_reg),
      .lt_time_stamp_valid(lt_time_stamp_valid),
      .lt_time_stamp      (lt_time_stamp)
  );

  abd_deskew u_deskew (
      .clk                (clk),
      .rst_n              (rst_n),
      .phy_rx_data        (phy_rx_data),
      .phy_rx_valid       (phy_rx_valid),
      .ls_rx_mode         (rx_mode),
      .ls_rx_map          (rx_map),
      .ls_rx_reverse      (rx_reverse),
      .cfg_marker_period  (marker_period),
      .cfg_lane_fail_limit(lane_fail_limit),
      .tm_mono            (tm_mono_reg),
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
      .ls_rx_mode   (rx_mode),
      .ls_rx_map    (rx_map),
      .ls_rx_reverse(rx_reverse),
      .ls_rx_width8 (rx_width8),
      .ls_test_clear(test_clear),
      .lr_beat_valid(lr_beat_valid),
      .lr_beat_data (lr_beat_data),
      .lr_beat_first(lr_beat_first),
      .lr_beat_stamp(lr_beat_stamp),
      .lr_test_err  (lr_test_err),
      .ev_beat_drop (ev_beat_drop)
  );

endmodule
