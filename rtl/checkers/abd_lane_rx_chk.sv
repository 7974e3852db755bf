// Bound checker for abd_lane_rx
module abd_lane_rx_chk (
    input logic          clk,
    input logic          rst_n,
    input logic [   1:0] ls_rx_mode,
    input logic          ls_rx_width8,
    input logic          ls_test_clear,
    input logic          group_marker,
    input logic          lr_beat_valid,
    input logic          lr_beat_first,
    input logic [1023:0] lr_beat_data,
    input logic [ 287:0] lr_test_err
);

  localparam logic [1:0] MODE_DATA = 2'd3;

  logic         second_due_reg;
  logic         mode_data_q;
  logic         width8_q;
  logic [287:0] err_q;
  logic         err_zeroed_q;

  always_ff @(posedge clk) begin
    if (!rst_n || ls_rx_mode != MODE_DATA) begin
      second_due_reg <= 1'b0;
    end else if (group_marker) begin
      second_due_reg <= 1'b0;
    end else if (lr_beat_valid) begin
      second_due_reg <= lr_beat_first;
    end
  end

  always_ff @(posedge clk) begin
    mode_data_q  <= (ls_rx_mode == MODE_DATA);
    width8_q     <= ls_rx_width8;
    err_q        <= lr_test_err;
    err_zeroed_q <= !rst_n || ls_test_clear;
  end

  // Reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !lr_beat_valid);

  // Beats only in DATA mode
  a_beat_mode :
  assert property (@(posedge clk) disable iff (!rst_n) lr_beat_valid |-> mode_data_q);

  // Filler never leaves
  a_beat_not_filler :
  assert property (@(posedge clk) disable iff (!rst_n) lr_beat_valid |-> (lr_beat_data != '0));

  // Two-beat flits, pairing restarts at every marker
  a_flit_pairs :
  assert property (@(posedge clk) disable iff (!rst_n || ls_rx_mode != MODE_DATA)
      lr_beat_valid |-> (lr_beat_first != second_due_reg));

  // One beat every other cycle at 8 lanes
  a_width8_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
      ls_rx_width8 && width8_q && lr_beat_valid |=> !lr_beat_valid);

  // Lane test counts only grow until cleared
  genvar g;
  generate
    for (g = 0; g < 18; g++) begin : g_err
      a_err_monotonic :
      assert property (@(posedge clk) disable iff (!rst_n || err_zeroed_q)
          lr_test_err[16*g+:16] >= err_q[16*g+:16]);
    end
  endgenerate

endmodule

bind abd_lane_rx abd_lane_rx_chk u_abd_lane_rx_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .ls_rx_mode   (ls_rx_mode),
    .ls_rx_width8 (ls_rx_width8),
    .ls_test_clear(ls_test_clear),
    .group_marker (group_marker),
    .lr_beat_valid(lr_beat_valid),
    .lr_beat_first(lr_beat_first),
    .lr_beat_data (lr_beat_data),
    .lr_test_err  (lr_test_err)
);
