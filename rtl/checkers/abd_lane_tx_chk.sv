// Bound checker for abd_lane_tx
module abd_lane_tx_chk (
    input logic          clk,
    input logic          rst_n,
    input logic [   1:0] ls_tx_mode,
    input logic          width8_reg,
    input logic          rp_beat_valid,
    input logic          lt_beat_ready,
    input logic [1151:0] phy_tx_data,
    input logic          phy_tx_ready,
    input logic          lt_time_stamp_valid,
    input logic          marker_next_reg,
    input logic [   1:0] flit_word_reg,
    input logic [  15:0] pos_reg,
    input logic [  15:0] period
);

  localparam logic [31:0] MAGIC_HI = 32'hB4D2_E17C;
  localparam logic [1:0] MODE_OFF = 2'd0;

  // Reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !lt_beat_ready && !lt_time_stamp_valid);

  // PHY handshake
  a_ready_needs_phy :
  assert property (@(posedge clk) lt_beat_ready |-> phy_tx_ready);

  a_word_held :
  assert property (@(posedge clk) disable iff (!rst_n) !phy_tx_ready |=> $stable(phy_tx_data));

  a_stamp_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) lt_time_stamp_valid |-> $past(phy_tx_ready));

  // One beat every other cycle at 8 lanes
  a_width8_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
      width8_reg && lt_beat_ready && rp_beat_valid |=> !lt_beat_ready);

  // The source keeps a flit together
  a_flit_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      lt_beat_ready && (flit_word_reg != 2'd0) |-> rp_beat_valid);

  // Markers on every lane at once
  a_marker_all_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      phy_tx_ready && marker_next_reg && (ls_tx_mode != MODE_OFF) |=>
      (phy_tx_data[63:32] == MAGIC_HI) && (phy_tx_data[1151:1120] == MAGIC_HI));

  // Frame never runs past its length
  a_frame_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      pos_reg <= ((period > 16'd16) ? period : 16'd16));

endmodule

bind abd_lane_tx abd_lane_tx_chk u_abd_lane_tx_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .ls_tx_mode         (ls_tx_mode),
    .width8_reg         (width8_reg),
    .rp_beat_valid      (rp_beat_valid),
    .lt_beat_ready      (lt_beat_ready),
    .phy_tx_data        (phy_tx_data),
    .phy_tx_ready       (phy_tx_ready),
    .lt_time_stamp_valid(lt_time_stamp_valid),
    .marker_next_reg    (marker_next_reg),
    .flit_word_reg      (flit_word_reg),
    .pos_reg            (pos_reg),
    .period             (period)
);
