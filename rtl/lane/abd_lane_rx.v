// Lane receive: descrambler, lane unmap, 8-lane gather and PRBS checker. Each
// lane descrambles with its own PRBS31, reseeded at every marker. In DATA mode
// the mapped lanes are read in ascending order into beats, and a beat that is
// all zero after descrambling is filler and is dropped. Each beat is labelled
// first or second by its place in its flit slot, counted from the marker, so a
// damaged filler word never shifts the pairing of the beats after it. A second
// beat goes out only behind the first beat of its own slot, and one that follows
// a filler first beat is dropped and counted. In TEST mode we count the one bits
// of every descrambled word per lane.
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
  localparam integer STATE_W = 31;
  localparam integer ID_W = 5;
  localparam integer SEL_W = 5;
  localparam integer ERR_W = 16;
  localparam integer ONES_W = 7;
  localparam integer LOGICAL = 16;
  localparam [30:0] SEED_BASE = 31'h4B3C_2D1E;
  localparam [ID_W-1:0] LANE_LAST = 5'd17;
  localparam [ERR_W-1:0] ERR_SAT = 16'hFFFF;

  `include "lane/abd_lane_prbs.vh"

  reg  [LANES*STATE_W-1:0] state_reg;
  reg  [   LANES*ID_W-1:0] test_id_reg;
  reg  [        LANES-1:0] test_id_valid_reg;
  reg  [LOGICAL*SEL_W-1:0] sel_reg;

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

  // Lane test pipeline
  reg  [   `ABD_PHY_W-1:0] test_word_reg;
  reg  [        LANES-1:0] test_word_valid_reg;
  reg  [ LANES*ONES_W-1:0] ones_reg;
  reg  [        LANES-1:0] ones_valid_reg;
  reg  [  LANES*ERR_W-1:0] err_reg;

  reg  [ LANES*LANE_W-1:0] keystream;
  reg  [LANES*STATE_W-1:0] state_step;
  reg  [LANES*STATE_W-1:0] state_next;
  reg  [   `ABD_PHY_W-1:0] plain;
  reg  [LOGICAL*SEL_W-1:0] sel_comb;
  reg  [       BEAT_W-1:0] logical_word;
  reg  [ LANES*ONES_W-1:0] ones_comb;
  reg  [  LANES*ERR_W-1:0] err_next;
  reg  [         ID_W-1:0] seed_id;
  reg  [        SEL_W-1:0] rank_count;
  reg  [       ONES_W-1:0] ones_count;
  reg  [          ERR_W:0] err_sum;


  wire                     mode_test = (ls_rx_mode == `ABD_LMODE_TEST);
  wire                     mode_data = (ls_rx_mode == `ABD_LMODE_DATA);
  wire                     mode_group = (ls_rx_mode == `ABD_LMODE_ALIGN) || mode_data;
  wire                     group_marker = dk_valid && mode_group && (|dk_marker);
  wire                     group_word = dk_valid && mode_group && !(|dk_marker);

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

  // Descramblers
  always @(*) begin : prbs_step
    integer l;

    for (l = 0; l < LANES; l = l + 1) begin
      {state_step[l*STATE_W+:STATE_W], keystream[l*LANE_W+:LANE_W]} =
          prbs31_step(state_reg[l*STATE_W+:STATE_W]);
    end
  end

  always @(*) begin : reseed
    integer l;

    plain      = dk_data ^ keystream;
    state_next = state_reg;
    for (l = 0; l < LANES; l = l + 1) begin
      if (mode_test) begin
        seed_id = test_id_valid_reg[l] ? test_id_reg[l*ID_W+:ID_W] : dk_data[l*LANE_W+16+:ID_W];
      end else begin
        seed_id = ls_rx_reverse ? LANE_LAST - l[ID_W-1:0] : l[ID_W-1:0];
      end
      if (dk_marker[l]) begin
        state_next[l*STATE_W+:STATE_W] = SEED_BASE ^ {1'b0, {6{seed_id}}};
      end else begin
        state_next[l*STATE_W+:STATE_W] = state_step[l*STATE_W+:STATE_W];
      end
    end
  end

  always @(posedge clk) begin
    if (dk_valid) begin
      state_reg <= state_next;
    end
  end

  // Lane numbers seen in TEST mode
  always @(posedge clk) begin : test_ids
    integer l;

    if (!rst_n || !mode_test) begin
      test_id_valid_reg <= {LANES{1'b0}};
      test_id_reg       <= {(LANES * ID_W) {1'b0}};
    end else if (dk_valid) begin
      for (l = 0; l < LANES; l = l + 1) begin
        if (dk_marker[l] && !test_id_valid_reg[l]) begin
          test_id_valid_reg[l]      <= 1'b1;
          test_id_reg[l*ID_W+:ID_W] <= dk_data[l*LANE_W+16+:ID_W];
        end
      end
    end
  end

  // Unmap
  always @(*) begin : unmap
    integer i;

    logical_word = {BEAT_W{1'b0}};
    for (i = 0; i < LOGICAL; i = i + 1) begin
      logical_word[i*LANE_W+:LANE_W] = plain[sel_reg[i*SEL_W+:SEL_W]*LANE_W+:LANE_W];
    end
  end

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

  // Lane test: descrambled word, one count, saturating sum
  always @(*) begin : ones_count_calc
    integer l;
    integer b;

    ones_comb = {(LANES * ONES_W) {1'b0}};
    for (l = 0; l < LANES; l = l + 1) begin
      ones_count = {ONES_W{1'b0}};
      for (b = 0; b < LANE_W; b = b + 1) begin
        ones_count = ones_count + {{(ONES_W - 1) {1'b0}}, test_word_reg[l*LANE_W+b]};
      end
      ones_comb[l*ONES_W+:ONES_W] = ones_count;
    end
  end

  always @(*) begin : error_sum
    integer l;

    err_next = err_reg;
    for (l = 0; l < LANES; l = l + 1) begin
      err_sum = {1'b0, err_reg[l*ERR_W+:ERR_W]} + {{(ERR_W + 1 - ONES_W) {1'b0}},
          ones_reg[l*ONES_W+:ONES_W]};
      if (ones_valid_reg[l]) begin
        err_next[l*ERR_W+:ERR_W] = err_sum[ERR_W] ? ERR_SAT : err_sum[ERR_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || ls_test_clear) begin
      test_word_valid_reg <= {LANES{1'b0}};
      ones_valid_reg      <= {LANES{1'b0}};
      err_reg             <= {(LANES * ERR_W) {1'b0}};
    end else begin
      test_word_valid_reg <= (dk_valid && mode_test) ? (test_id_valid_reg & ~dk_marker) :
          {LANES{1'b0}};
      ones_valid_reg <= test_word_valid_reg;
      err_reg <= err_next;
    end
    if (dk_valid && mode_test) begin
      test_word_reg <= plain;
    end
    if (|test_word_valid_reg) begin
      ones_reg <= ones_comb;
    end
  end

  assign lr_beat_valid = rst_n && beat_valid_reg;
  assign lr_beat_data  = beat_data_reg;
  assign lr_beat_first = beat_first_reg;
  assign lr_beat_stamp = beat_stamp_reg;
  assign lr_test_err   = err_reg;

  assign ev_beat_drop  = rst_n && drop_reg;

endmodule
