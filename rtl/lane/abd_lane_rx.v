// Lane receive: descrambler, lane unmap, 8-lane gather and PRBS checker
`include "abd_defines.vh"
module abd_lane_rx (
    input  wire                          clk,
    input  wire                          rst_n,
    // aligned words from deskew
    input  wire                          dk_valid,
    input  wire [     `ABD_LANES-1:0]    dk_marker,
    input  wire [     `ABD_PHY_W-1:0]    dk_data,
    input  wire [    `ABD_TIME_W-1:0]    dk_stamp,
    // mode and map from ltsm
    input  wire [                  1:0]  ls_rx_mode,
    input  wire [     `ABD_LANES-1:0]    ls_rx_map,
    input  wire                          ls_rx_reverse,
    input  wire                          ls_rx_width8,
    input  wire                          ls_test_clear,
    // beats to rxcheck
    output wire                          lr_beat_valid,
    output wire [    `ABD_BEAT_W-1:0]    lr_beat_data,
    output wire                          lr_beat_first,
    output wire [    `ABD_TIME_W-1:0]    lr_beat_stamp,
    // lane test error counts, 16 bits per lane
    output wire [`ABD_LANES*16-1:0]      lr_test_err
);

  assign lr_beat_valid = 1'b0;
  assign lr_beat_data  = {`ABD_BEAT_W{1'b0}};
  assign lr_beat_first = 1'b0;
  assign lr_beat_stamp = {`ABD_TIME_W{1'b0}};
  assign lr_test_err   = {(`ABD_LANES * 16) {1'b0}};

endmodule
