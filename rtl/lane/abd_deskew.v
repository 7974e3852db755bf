// Deskew: per-lane marker FIFOs and lane-to-lane alignment
`include "abd_defines.vh"
module abd_deskew (
    input  wire                         clk,
    input  wire                         rst_n,
    // PHY receive
    input  wire [     `ABD_PHY_W-1:0]   phy_rx_data,
    input  wire                         phy_rx_valid,
    // mode and map from ltsm
    input  wire [                  1:0] ls_rx_mode,
    input  wire [     `ABD_LANES-1:0]   ls_rx_map,
    input  wire                         ls_rx_reverse,
    input  wire [                 15:0] cfg_marker_period,
    input  wire [                  3:0] cfg_lane_fail_limit,
    input  wire [    `ABD_TIME_W-1:0]   tm_mono,
    // aligned words to lane receive
    output wire                         dk_valid,
    output wire [     `ABD_LANES-1:0]   dk_marker,
    output wire [     `ABD_PHY_W-1:0]   dk_data,
    output wire [    `ABD_TIME_W-1:0]   dk_stamp,
    // status to ltsm
    output wire                         dk_aligned,
    output wire [     `ABD_LANES-1:0]   dk_lane_seen,
    output wire [ `ABD_LANES*5-1:0]     dk_lane_id,
    output wire [     `ABD_LANES-1:0]   dk_lane_failed,
    output wire                         ev_marker_err
);

  assign dk_valid       = 1'b0;
  assign dk_marker      = {`ABD_LANES{1'b0}};
  assign dk_data        = {`ABD_PHY_W{1'b0}};
  assign dk_stamp       = {`ABD_TIME_W{1'b0}};
  assign dk_aligned     = 1'b0;
  assign dk_lane_seen   = {`ABD_LANES{1'b0}};
  assign dk_lane_id     = {(`ABD_LANES * 5) {1'b0}};
  assign dk_lane_failed = {`ABD_LANES{1'b0}};
  assign ev_marker_err  = 1'b0;

endmodule
