// Lane transmit: lane map, scrambler, markers and the PRBS test pattern. All
// 18 lanes run one frame, a marker word followed by 16 words (TEST, ALIGN) or
// cfg_marker_period words (DATA). We build each PHY word one cycle ahead in
// word_reg and move on only when the PHY takes it. Flits fill DATA frames in
// whole flit slots, and a slot with no beat offered goes out as filler.
`include "abd_defines.vh"
module abd_lane_tx (
    input  wire                   clk,
    input  wire                   rst_n,
    // mode and map from ltsm
    input  wire [            1:0] ls_tx_mode,
    input  wire [ `ABD_LANES-1:0] ls_tx_map,
    input  wire                   ls_tx_reverse,
    input  wire                   ls_tx_width8,
    input  wire [           15:0] cfg_marker_period,
    // beats from replay
    input  wire                   rp_beat_valid,
    input  wire [`ABD_BEAT_W-1:0] rp_beat_data,
    input  wire                   rp_beat_first,
    input  wire                   rp_beat_time,
    output wire                   lt_beat_ready,
    // PHY transmit
    output wire [ `ABD_PHY_W-1:0] phy_tx_data,
    input  wire                   phy_tx_ready,
    // time flit departure stamp
    input  wire [`ABD_TIME_W-1:0] tm_mono,
    output wire                   lt_time_stamp_valid,
    output wire [`ABD_TIME_W-1:0] lt_time_stamp
);

  localparam integer LANES = `ABD_LANES;
  localparam integer LANE_W = `ABD_LANE_W;
  localparam integer HALF_W = `ABD_WORD4_W;
  localparam integer STATE_W = 31;
  localparam integer SEL_W = 5;
  localparam [15:0] SHORT_LEN = `ABD_MARKER_PERIOD_TRN;
  localparam [15:0] MIN_LEN = 16'd4;
  localparam [30:0] SEED_BASE = 31'h4B3C_2D1E;
  localparam [SEL_W-1:0] WIDTH_FULL = 5'd16;
  localparam [SEL_W-1:0] WIDTH_HALF = 5'd8;

  `include "lane/abd_lane_prbs.vh"

  // Frame state
  reg [`ABD_PHY_W-1:0] word_reg;
  reg marker_next_reg;
  reg data_frame_reg;
  reg [15:0] pos_reg;
  reg [7:0] count_reg;
  reg [1:0] flit_word_reg;
  reg live_reg;
  reg [HALF_W-1:0] upper_reg;
  reg upper_valid_reg;
  reg time_word_reg;
  reg stamp_valid_reg;
  reg [`ABD_TIME_W-1:0] stamp_reg;
  reg [LANES*STATE_W-1:0] state_reg;

  // Lane map and width, taken with every marker
  reg [LANES*SEL_W-1:0] sel_reg;
  reg [LANES-1:0] used_reg;
  reg width8_reg;
  reg [LANES*SEL_W-1:0] rank_comb;
  reg [LANES-1:0] used_comb;
  reg [SEL_W-1:0] rank_count;

  reg [LANES*LANE_W-1:0] keystream;
  reg [LANES*STATE_W-1:0] state_next;
  reg [`ABD_PHY_W-1:0] word_next;
  reg [LANES*STATE_W-1:0] seeds;


  // Mode and frame length
  wire mode_off = (ls_tx_mode == `ABD_LMODE_OFF);
  wire mode_data = (ls_tx_mode == `ABD_LMODE_DATA);
  wire [15:0] period_raw = cfg_marker_period & 16'hFFFC;
  wire [15:0] period = (period_raw < MIN_LEN) ? MIN_LEN : period_raw;
  wire [15:0] pos_inc = pos_reg + 16'd1;
  wire frame_long = data_frame_reg && mode_data;
  wire frame_end = (data_frame_reg && (pos_inc == period)) ||
      (!frame_long && (pos_inc == SHORT_LEN));

  // Beat slots inside a flit
  wire [1:0] flit_last = width8_reg ? 2'd3 : 2'd1;
  wire flit_start = (flit_word_reg == 2'd0);
  wire beat_word = !width8_reg || !flit_word_reg[0];
  wire data_word = !mode_off && !marker_next_reg;
  wire ready_int = phy_tx_ready && data_word && data_frame_reg && beat_word &&
      (flit_start ? mode_data : live_reg);
  wire take = ready_int && rp_beat_valid;
  wire beat_here = beat_word ? take : upper_valid_reg;

  // Physical lane to logical lane
  always @(*) begin : lane_rank
    integer p;
    integer q;

    rank_comb = {(LANES * SEL_W) {1'b0}};
    used_comb = {LANES{1'b0}};
    for (p = 0; p < LANES; p = p + 1) begin
      rank_count = {SEL_W{1'b0}};
      for (q = 0; q < LANES; q = q + 1) begin
        if (ls_tx_map[q] && (ls_tx_reverse ? (q > p) : (q < p))) begin
          rank_count = rank_count + 1'b1;
        end
      end
      rank_comb[p*SEL_W+:SEL_W] = rank_count;
      used_comb[p] = ls_tx_map[p] && (rank_count < (ls_tx_width8 ? WIDTH_HALF : WIDTH_FULL));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sel_reg    <= {(LANES * SEL_W) {1'b0}};
      used_reg   <= {LANES{1'b0}};
      width8_reg <= 1'b0;
    end else if (phy_tx_ready && (mode_off || marker_next_reg)) begin
      sel_reg    <= rank_comb;
      used_reg   <= used_comb;
      width8_reg <= ls_tx_width8;
    end
  end

  // Scramblers
  always @(*) begin : prbs_step
    integer p;

    for (p = 0; p < LANES; p = p + 1) begin
      {state_next[p*STATE_W+:STATE_W], keystream[p*LANE_W+:LANE_W]} =
          prbs31_step(state_reg[p*STATE_W+:STATE_W]);
    end
  end

  // Next word
  always @(*) begin : word_build
    integer p;

    word_next = {`ABD_PHY_W{1'b0}};
    seeds     = {(LANES * STATE_W) {1'b0}};
    for (p = 0; p < LANES; p = p + 1) begin
      seeds[p*STATE_W+:STATE_W] = SEED_BASE ^ {1'b0, {6{p[4:0]}}};
      if (marker_next_reg) begin
        word_next[p*LANE_W+:LANE_W] = {
          `ABD_MK_MAGIC_HI, count_reg, 3'b000, p[4:0], `ABD_MK_MAGIC_LO
        };
      end else if (used_reg[p] && beat_here) begin
        if (!width8_reg) begin
          word_next[p*LANE_W+:LANE_W] = rp_beat_data[sel_reg[p*SEL_W+:4]*LANE_W+:LANE_W] ^
              keystream[p*LANE_W+:LANE_W];
        end else if (!flit_word_reg[0]) begin
          word_next[p*LANE_W+:LANE_W] = rp_beat_data[sel_reg[p*SEL_W+:3]*LANE_W+:LANE_W] ^
              keystream[p*LANE_W+:LANE_W];
        end else begin
          word_next[p*LANE_W+:LANE_W] = upper_reg[sel_reg[p*SEL_W+:3]*LANE_W+:LANE_W] ^
              keystream[p*LANE_W+:LANE_W];
        end
      end else begin
        word_next[p*LANE_W+:LANE_W] = keystream[p*LANE_W+:LANE_W];
      end
    end
  end

  // Frame sequencing, one step per word taken
  always @(posedge clk) begin
    if (!rst_n) begin
      word_reg        <= {`ABD_PHY_W{1'b0}};
      marker_next_reg <= 1'b1;
      data_frame_reg  <= 1'b0;
      pos_reg         <= 16'd0;
      count_reg       <= 8'd0;
      flit_word_reg   <= 2'd0;
      live_reg        <= 1'b0;
      upper_valid_reg <= 1'b0;
      time_word_reg   <= 1'b0;
    end else if (phy_tx_ready) begin
      if (mode_off) begin
        word_reg        <= {`ABD_PHY_W{1'b0}};
        marker_next_reg <= 1'b1;
        data_frame_reg  <= 1'b0;
        pos_reg         <= 16'd0;
        flit_word_reg   <= 2'd0;
        live_reg        <= 1'b0;
        upper_valid_reg <= 1'b0;
        time_word_reg   <= 1'b0;
      end else if (marker_next_reg) begin
        word_reg        <= word_next;
        marker_next_reg <= 1'b0;
        data_frame_reg  <= mode_data;
        pos_reg         <= 16'd0;
        count_reg       <= count_reg + 8'd1;
        flit_word_reg   <= 2'd0;
        live_reg        <= 1'b0;
        upper_valid_reg <= 1'b0;
        time_word_reg   <= 1'b0;
      end else begin
        word_reg        <= word_next;
        marker_next_reg <= frame_end;
        pos_reg         <= pos_inc;
        flit_word_reg   <= (flit_word_reg == flit_last) ? 2'd0 : flit_word_reg + 2'd1;
        if (flit_start) begin
          live_reg <= take;
        end
        if (beat_word) begin
          upper_valid_reg <= take;
        end
        time_word_reg <= take && rp_beat_first && rp_beat_time;
      end
    end
  end

  // Scrambler state and upper half of an 8-lane beat
  always @(posedge clk) begin
    if (phy_tx_ready && !mode_off) begin
      state_reg <= marker_next_reg ? seeds : state_next;
    end
    if (take) begin
      upper_reg <= rp_beat_data[`ABD_BEAT_W-1:HALF_W];
    end
  end

  // Departure stamp of a time flit
  always @(posedge clk) begin
    if (!rst_n) begin
      stamp_valid_reg <= 1'b0;
      stamp_reg       <= {`ABD_TIME_W{1'b0}};
    end else begin
      stamp_valid_reg <= phy_tx_ready && time_word_reg;
      if (phy_tx_ready && time_word_reg) begin
        stamp_reg <= tm_mono;
      end
    end
  end

  assign lt_beat_ready       = rst_n && ready_int;
  assign phy_tx_data         = rst_n ? word_reg : {`ABD_PHY_W{1'b0}};
  assign lt_time_stamp_valid = rst_n && stamp_valid_reg;
  assign lt_time_stamp       = stamp_reg;

endmodule
