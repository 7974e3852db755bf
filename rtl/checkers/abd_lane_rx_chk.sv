// Bound checker for abd_lane_rx
module abd_lane_rx_chk (
    input logic          clk,
    input logic          rst_n,
    input logic [   1:0] ls_rx_mode,
    input logic          ls_rx_width8,
    input logic          ls_test_clear,
    input logic          group_marker,
    input logic          beat_done,
    input logic          beat_zero,
    input logic          lr_beat_valid,
    input logic          lr_beat_first,
    input logic [1023:0] lr_beat_data,
    input logic [ 287:0] lr_test_err,
    input logic          ev_beat_drop
);

  localparam logic [1:0] MODE_DATA = 2'd3;

  logic         slot_second_reg;
  logic         label_first_reg;
  logic         word_out_reg;
  logic         first_out_reg;
  logic         first_zero_reg;
  logic         drop_due_reg;
  logic         mode_data_q;
  logic         width8_q;
  logic [287:0] err_q;
  logic         err_zeroed_q;

  // Place of each beat word in its flit slot, filler included
  always_ff @(posedge clk) begin
    if (!rst_n || group_marker) begin
      slot_second_reg <= 1'b0;
    end else if (beat_done) begin
      slot_second_reg <= !slot_second_reg;
    end
    if (beat_done) begin
      label_first_reg <= !slot_second_reg;
    end
  end

  // First beat of the slot: filler, and delivered or not
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_out_reg   <= 1'b0;
      first_out_reg  <= 1'b0;
      first_zero_reg <= 1'b0;
      drop_due_reg   <= 1'b0;
    end else begin
      word_out_reg <= beat_done;
      drop_due_reg <= beat_done && slot_second_reg && !beat_zero && first_zero_reg &&
          (ls_rx_mode == MODE_DATA);
      if (group_marker) begin
        first_zero_reg <= 1'b0;
      end else if (beat_done && !slot_second_reg) begin
        first_zero_reg <= beat_zero;
      end
      if (word_out_reg && label_first_reg) begin
        first_out_reg <= lr_beat_valid;
      end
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

  // Every beat carries the label of its place in the slot
  a_flit_pairs :
  assert property (@(posedge clk) disable iff (!rst_n)
      lr_beat_valid |-> (lr_beat_first == label_first_reg));

  // A second beat only behind the first beat of its own slot
  a_second_after_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      lr_beat_valid && !lr_beat_first |-> first_out_reg);

  // Dropped exactly when the first beat was filler
  a_drop_exact :
  assert property (@(posedge clk) disable iff (!rst_n) ev_beat_drop == drop_due_reg);

  a_drop_not_delivered :
  assert property (@(posedge clk) disable iff (!rst_n) ev_beat_drop |-> !lr_beat_valid);

  a_drop_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !ev_beat_drop);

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
    .beat_done    (beat_done),
    .beat_zero    (beat_zero),
    .lr_beat_valid(lr_beat_valid),
    .lr_beat_first(lr_beat_first),
    .lr_beat_data (lr_beat_data),
    .lr_test_err  (lr_test_err),
    .ev_beat_drop (ev_beat_drop)
);
