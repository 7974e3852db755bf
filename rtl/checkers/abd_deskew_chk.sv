// Bound checker for abd_deskew
module abd_deskew_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 1:0] ls_rx_mode,
    input logic [17:0] ls_rx_map,
    input logic        dk_valid,
    input logic [17:0] dk_marker,
    input logic        dk_aligned,
    input logic [17:0] dk_lane_failed,
    input logic        ev_marker_err,
    input logic        aligned_reg,
    input logic [35:0] delay_reg,
    input logic        align_event,
    input logic        tap_load_reg,
    input logic [ 1:0] stamp_tap_reg,
    input logic [17:0] offset_valid_reg
);

  localparam logic [1:0] MODE_TEST = 2'd1;
  localparam logic [1:0] MODE_ALIGN = 2'd2;
  localparam logic [1:0] MODE_DATA = 2'd3;

  logic        mode_group;
  logic        mode_group_q;
  logic        mode_test_q;
  logic        aligned_q;
  logic [17:0] map_q;
  logic [17:0] failed_q;
  logic        rst_q;
  logic        tap_load_q;

  assign mode_group = (ls_rx_mode == MODE_ALIGN) || (ls_rx_mode == MODE_DATA);

  always_ff @(posedge clk) begin
    mode_group_q <= mode_group;
    mode_test_q  <= (ls_rx_mode == MODE_TEST);
    aligned_q    <= aligned_reg;
    map_q        <= ls_rx_map;
    failed_q     <= dk_lane_failed;
    rst_q        <= rst_n;
    tap_load_q   <= tap_load_reg;
  end

  // Reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !dk_valid && !ev_marker_err);

  // Aligned words only once aligned
  a_valid_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) dk_valid && mode_group_q |-> dk_aligned);

  a_valid_mode :
  assert property (@(posedge clk) disable iff (!rst_n) dk_valid |-> mode_test_q || mode_group_q);

  a_aligned_state :
  assert property (@(posedge clk) disable iff (!rst_n) dk_aligned |-> aligned_reg);

  // Group markers cover exactly the map
  a_marker_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      dk_valid && mode_group_q |-> (dk_marker == 18'd0) || (dk_marker == map_q));

  a_failed_mapped :
  assert property (@(posedge clk) disable iff (!rst_n) (dk_lane_failed & ~ls_rx_map) == 18'd0);

  a_fail_with_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dk_lane_failed & ~failed_q) != 18'd0 |-> ev_marker_err);

  a_marker_err_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) ev_marker_err |-> aligned_q);

  // Skew absorbed is at most two words
  genvar g;
  generate
    for (g = 0; g < 18; g++) begin : g_delay
      a_delay_range :
      assert property (@(posedge clk) disable iff (!rst_n) delay_reg[2*g+:2] != 2'd3);
    end
  endgenerate

  // Stamp tap moves only after an alignment
  a_tap_range :
  assert property (@(posedge clk) disable iff (!rst_n) stamp_tap_reg != 2'd3);

  a_tap_load :
  assert property (@(posedge clk) disable iff (!rst_n) tap_load_reg |-> $past(align_event));

  a_tap_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rst_q && !tap_load_q |-> $stable(
      stamp_tap_reg
  ));

  a_offsets_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_q && mode_test_q |-> offset_valid_reg == 18'd0);

endmodule

bind abd_deskew abd_deskew_chk u_abd_deskew_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .ls_rx_mode      (ls_rx_mode),
    .ls_rx_map       (ls_rx_map),
    .dk_valid        (dk_valid),
    .dk_marker       (dk_marker),
    .dk_aligned      (dk_aligned),
    .dk_lane_failed  (dk_lane_failed),
    .ev_marker_err   (ev_marker_err),
    .aligned_reg     (aligned_reg),
    .delay_reg       (delay_reg),
    .align_event     (align_event),
    .tap_load_reg    (tap_load_reg),
    .stamp_tap_reg   (stamp_tap_reg),
    .offset_valid_reg(offset_valid_reg)
);
