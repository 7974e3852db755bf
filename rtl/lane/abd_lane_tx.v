// Lane transmit: lane map, scrambler, markers and PRBS test pattern
`include "abd_defines.vh"
module abd_lane_tx (
    input  wire                      clk,
    input  wire                      rst_n,
    // mode and map from ltsm
    input  wire [               1:0] ls_tx_mode,
    input  wire [  `ABD_LANES-1:0]   ls_tx_map,
    input  wire                      ls_tx_reverse,
    input  wire                      ls_tx_width8,
    input  wire [              15:0] cfg_marker_period,
    // beats from replay
    input  wire                      rp_beat_valid,
    input  wire [ `ABD_BEAT_W-1:0]   rp_beat_data,
    input  wire                      rp_beat_first,
    input  wire                      rp_beat_time,
    output wire                      lt_beat_ready,
    // PHY transmit
    output wire [  `ABD_PHY_W-1:0]   phy_tx_data,
    input  wire                      phy_tx_ready,
    // time flit departure stamp
    input  wire [ `ABD_TIME_W-1:0]   tm_mono,
    output wire                      lt_time_stamp_valid,
    output wire [ `ABD_TIME_W-1:0]   lt_time_stamp
);

  assign lt_beat_ready       = 1'b0;
  assign phy_tx_data         = {`ABD_PHY_W{1'b0}};
  assign lt_time_stamp_valid = 1'b0;
  assign lt_time_stamp       = {`ABD_TIME_W{1'b0}};

endmodule
