// Lane receive: descrambler, lane unmap, 8-lane gather and PRBS checker. Each
// lane descrambles with its own PRBS31, reseeded at every marker. In DATA mode
// the mapped lanes are read in ascending order into beats, and a beat that is
// all zero after descrambling is filler and is dropped. Each beat is labelled
// first or second by its place in its flit slot, counted from the marker, so a
// damaged filler word never shifts the pairing of the beats after it. A second
// beat goes out only behind the first beat of its own slot, and one that follows
// a filler first beat is dropped and counted. In TEST mode we count the one bits
// of every descrambled word per lane. Each lane's descrambler and counter is
// one abd_lane_rx_lane, the unmap is two 32-bit slices of abd_lane_rx_unmap,
// and the lane select and beat assembly are here.
`include "abd_defines.vh"
module abd_lane_rx (
    input  wire                     clk,
    input  wire                     rst_n,
    // aligned words from deskew
    input  wire                     dk_valid,
    input  wire [   `ABD_LANES-1:0] dk_marker,
    input  wire [   `ABD_PHY_W-1:0] dk_data,
    input  wire [  `ABD_TIME_W-1:0] dk_stamp,
    // mode and map from ltsm
    input  wire [              1:0] ls_rx_mode,
    input  wire [   `ABD_LANES-1:0] ls_rx_map,
    input  wire                     ls_rx_reverse,
    input  wire                     ls_rx_width8,
    input  wire                     ls_test_clear,
    // beats to rxcheck
    output wire                     lr_beat_valid,
    output wire [  `ABD_BEAT_W-1:0] lr_beat_data,
    output wire                     lr_beat_first,
    output wire [  `ABD_TIME_W-1:0] lr_beat_stamp,
    // lane test error counts, 16 bits per lane
    output wire [`ABD_LANES*16-1:0] lr_test_err,
    output wire                     ev_beat_drop
);

  localparam integer LANES = `ABD_LANES;
  localparam integer LANE_W = `ABD_LANE_W;
  localparam integer HALF_W = `ABD_WORD4_W;
  localparam integer BEAT_W = `ABD_BEAT_W;
  localparam integer TIME_W = `ABD_TIME_W;
  localparam integer ERR_W = 16;
  localparam integer SEL_W = 5;
  localparam integer LOGICAL = 16;
  localparam integer SLICE_W = 32;
  localparam integer SLICES = LANE_W / SLICE_W;

  reg  [LOGICAL*SEL_W-1:0] sel_reg;
  reg  [LOGICAL*SEL_W-1:0] sel_comb;
  reg  [        SEL_W-1:0] rank_count;

  // Beat assembly
  reg                      half_reg;
  reg                      beat_index_reg;
  reg                      first_kept_reg;
  reg                      first_filler_reg;
  reg                      drop_reg;
  reg  [       HALF_W-1:0] lower_reg;
  reg                      lower_zero_reg;
  reg  [       TIME_W-1:0] lower_stamp_reg;
  reg                      beat_valid_reg;
  reg  [       BEAT_W-1:0] beat_data_reg;
  reg                      beat_first_reg;
  reg  [       TIME_W-1:0] beat_stamp_reg;

  wire [   `ABD_PHY_W-1:0] plain;
  wire [       BEAT_W-1:0] logical_word;
  wire [        LANES-1:0] test_word_valid;

  wire                     mode_test = (ls_rx_mode == `ABD_LMODE_TEST);
  wire                     mode_data = (ls_rx_mode == `ABD_LMODE_DATA);
  wire                     mode_group = (ls_rx_mode == `ABD_LMODE_ALIGN) || mode_data;
  wire                     group_marker = dk_valid && mode_group && (|dk_marker);
  wire                     group_word = dk_valid && mode_group && !(|dk_marker);

  // Lanes
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      abd_lane_rx_lane #(
          .LANE(lane)
      ) u_lane (
          .clk            (clk),
          .rst_n          (rst_n),
          .dk_valid       (dk_valid),
          .marker         (dk_marker[lane]),
          .data           (dk_data[lane*LANE_W+:LANE_W]),
          .mode_test      (mode_test),
          .reverse        (ls_rx_reverse),
          .test_clear     (ls_test_clear),
          .plain          (plain[lane*LANE_W+:LANE_W]),
          .ones_load      (|test_word_valid),
          .test_word_valid(test_word_valid[lane]),
          .test_err       (lr_test_err[lane*ERR_W+:ERR_W])
      );
    end
  endgenerate

  // Logical lane i reads the i-th mapped lane counted from lane 0
  always @(*) begin : unmap_select
    integer l;
    integer i;

    sel_comb   = {(LOGICAL * SEL_W) {1'b0}};
    rank_count = {SEL_W{1'b0}};
    for (l = 0; l < LANES; l = l + 1) begin
      if (ls_rx_map[l]) begin
        for (i = 0; i < LOGICAL; i = i + 1) begin
          if (rank_count == i[SEL_W-1:0]) begin
            sel_comb[i*SEL_W+:SEL_W] = l[SEL_W-1:0];
          end
        end
        rank_count = rank_count + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sel_reg <= {(LOGICAL * SEL_W) {1'b0}};
    end else begin
      sel_reg <= sel_comb;
    end
  end

  // Unmap, in bit slices
  genvar slice;
  genvar word;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
      wire [  LANES*SLICE_W-1:0] plain_slice;
      wire [LOGICAL*SLICE_W-1:0] logical_slice;

      for (word = 0; word < LANES; word = word + 1) begin : g_lane_word
        assign plain_slice[word*SLICE_W+:SLICE_W] = plain[word*LANE_W+slice*SLICE_W+:SLICE_W];
      end

      for (word = 0; word < LOGICAL; word = word + 1) begin : g_word
        assign logical_word[word*LANE_W+slice*SLICE_W+:SLICE_W] =
            logical_slice[word*SLICE_W+:SLICE_W];
      end

      abd_lane_rx_unmap #(
          .SLICE_W(SLICE_W)
      ) u_unmap (
          .plain       (plain_slice),
          .sel         (sel_reg),
          .logical_word(logical_slice)
      );
    end
  endgenerate

  wire lower_zero = ~|logical_word[HALF_W-1:0];
  wire upper_zero = ~|logical_word[BEAT_W-1:HALF_W];
  wire beat_done = group_word && (!ls_rx_width8 || half_reg);
  wire beat_zero = ls_rx_width8 ? (lower_zero_reg && lower_zero) : (lower_zero && upper_zero);
  wire beat_real = beat_done && !beat_zero;
  wire beat_first = !beat_index_reg;
  wire beat_deliver = beat_real && mode_data && (beat_first || first_kept_reg);
  wire beat_drop = beat_real && mode_data && !beat_first && first_filler_reg;

  // Beat assembly
  always @(posedge clk) begin
    if (!rst_n) begin
      half_reg         <= 1'b0;
      beat_index_reg   <= 1'b0;
      first_kept_reg   <= 1'b0;
      first_filler_reg <= 1'b0;
      drop_reg         <= 1'b0;
      beat_valid_reg   <= 1'b0;
      beat_first_reg   <= 1'b0;
      lower_zero_reg   <= 1'b1;
    end else begin
      beat_valid_reg <= beat_deliver;
      drop_reg       <= beat_drop;
      if (group_marker) begin
        half_reg       <= 1'b0;
        beat_index_reg <= 1'b0;
      end else if (group_word) begin
        half_reg <= ls_rx_width8 && !half_reg;
        if (beat_done) begin
          beat_index_reg <= !beat_index_reg;
        end
        if (ls_rx_width8 && !half_reg) begin
          lower_zero_reg <= lower_zero;
        end
      end

      // First beat of the slot, kept for its second
      if (group_marker) begin
        first_kept_reg   <= 1'b0;
        first_filler_reg <= 1'b0;
      end else if (beat_done && beat_first) begin
        first_kept_reg   <= beat_deliver;
        first_filler_reg <= beat_zero;
      end else if (!mode_data) begin
        first_kept_reg <= 1'b0;
      end

      if (beat_deliver) begin
        beat_first_reg <= beat_first;
      end
    end
  end

  always @(posedge clk) begin
    if (group_word && ls_rx_width8 && !half_reg) begin
      lower_reg       <= logical_word[HALF_W-1:0];
      lower_stamp_reg <= dk_stamp;
    end
    if (beat_deliver) begin
      beat_data_reg  <= ls_rx_width8 ? {logical_word[HALF_W-1:0], lower_reg} : logical_word;
      beat_stamp_reg <= ls_rx_width8 ? lower_stamp_reg : dk_stamp;
    end
  end

  assign lr_beat_valid = rst_n && beat_valid_reg;
  assign lr_beat_data  = beat_data_reg;
  assign lr_beat_first = beat_first_reg;
  assign lr_beat_stamp = beat_stamp_reg;

  assign ev_beat_drop  = rst_n && drop_reg;

endmodule
