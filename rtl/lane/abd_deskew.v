// Deskew: per-lane marker tracking and lane-to-lane alignment. Every lane keeps
// its last three valid words in a shift register (the lane FIFO) and a tracker
// that locks to its markers. Once every mapped lane has shown the same marker
// within three words, each lane is read from the tap that held its marker, so
// all lanes leave together. A group tracker then checks every marker in place
// and fails a lane after cfg_lane_fail_limit bad ones in a row. Arrival
// stamps are taken at the tap of the earliest lane of the map the link came up
// with, which every lane remembers as its own offset, so a retrain onto a new
// map does not move them.
`include "abd_defines.vh"
module abd_deskew (
    input  wire                    clk,
    input  wire                    rst_n,
    // PHY receive
    input  wire [  `ABD_PHY_W-1:0] phy_rx_data,
    input  wire                    phy_rx_valid,
    // mode and map from ltsm
    input  wire [             1:0] ls_rx_mode,
    input  wire [  `ABD_LANES-1:0] ls_rx_map,
    input  wire                    ls_rx_reverse,
    input  wire [            15:0] cfg_marker_period,
    input  wire [             3:0] cfg_lane_fail_limit,
    input  wire [ `ABD_TIME_W-1:0] tm_mono,
    // aligned words to lane receive
    output wire                    dk_valid,
    output wire [  `ABD_LANES-1:0] dk_marker,
    output wire [  `ABD_PHY_W-1:0] dk_data,
    output wire [ `ABD_TIME_W-1:0] dk_stamp,
    // status to ltsm
    output wire                    dk_aligned,
    output wire [  `ABD_LANES-1:0] dk_lane_seen,
    output wire [`ABD_LANES*5-1:0] dk_lane_id,
    output wire [  `ABD_LANES-1:0] dk_lane_failed,
    output wire                    ev_marker_err
);

  localparam integer LANES = `ABD_LANES;
  localparam integer LANE_W = `ABD_LANE_W;
  localparam integer TIME_W = `ABD_TIME_W;
  localparam integer POS_W = 16;
  localparam integer CNT_W = 8;
  localparam integer ID_W = 5;
  localparam integer RUN_W = 4;
  localparam integer DELAY_W = 2;
  localparam integer OFFSET_W = 3;
  localparam [POS_W-1:0] SHORT_LEN = `ABD_MARKER_PERIOD_TRN;
  localparam [POS_W-1:0] MIN_LEN = 16'd4;
  localparam [POS_W-1:0] SKEW_MAX = 16'd2;
  localparam [ID_W-1:0] LANE_LAST = 5'd17;
  localparam [RUN_W-1:0] RUN_SAT = 4'hF;

  // Frame ends, from quasi-static configuration
  reg [POS_W-1:0] period_early_reg;
  reg [POS_W-1:0] period_late_reg;
  reg period_fixed_reg;

  // Input taps, newest first
  reg in_valid_reg;
  reg [`ABD_PHY_W-1:0] tap0_reg;
  reg [`ABD_PHY_W-1:0] tap1_reg;
  reg [`ABD_PHY_W-1:0] tap2_reg;
  reg [LANES-1:0] match1_reg;
  reg [LANES-1:0] match2_reg;
  reg [TIME_W-1:0] stamp0_reg;
  reg [TIME_W-1:0] stamp1_reg;
  reg [TIME_W-1:0] stamp2_reg;

  // Lane trackers
  reg [LANES-1:0] lock_reg;
  reg [LANES*POS_W-1:0] pos_reg;
  reg [LANES*CNT_W-1:0] cnt_reg;
  reg [LANES*ID_W-1:0] id_reg;
  reg [LANES*RUN_W-1:0] miss_reg;
  reg [LANES-1:0] lock_next;
  reg [LANES*POS_W-1:0] pos_next;
  reg [LANES*CNT_W-1:0] cnt_next;
  reg [LANES*ID_W-1:0] id_next;
  reg [LANES*RUN_W-1:0] miss_next;
  reg [LANES-1:0] lane_mark;

  // Group alignment
  reg aligned_reg;
  reg started_reg;
  reg [LANES*DELAY_W-1:0] delay_reg;
  reg [DELAY_W-1:0] delay_max_reg;
  reg [POS_W-1:0] group_pos_reg;
  reg [CNT_W-1:0] group_cnt_reg;
  reg [LANES*RUN_W-1:0] run_reg;
  reg [LANES-1:0] failed_reg;
  reg [LANES-1:0] map_reg;
  reg reverse_reg;
  reg marker_err_reg;

  // Stamp tap
  reg [LANES*OFFSET_W-1:0] lane_offset_reg;
  reg [LANES-1:0] offset_valid_reg;
  reg [LANES-1:0] common_reg;
  reg common_any_reg;
  reg tap_load_reg;
  reg tap_set_reg;
  reg [DELAY_W-1:0] stamp_tap_reg;

  // Outputs
  reg dk_valid_reg;
  reg [LANES-1:0] dk_marker_reg;
  reg [`ABD_PHY_W-1:0] dk_data_reg;
  reg [TIME_W-1:0] dk_stamp_reg;

  reg [LANES-1:0] match0;
  reg [`ABD_PHY_W-1:0] group_word;
  reg [LANES-1:0] group_match;
  reg [LANES-1:0] group_good;
  reg [CNT_W-1:0] count_or;
  reg [CNT_W-1:0] count_and;
  reg lane_one;
  reg lane_two;
  reg lanes_ready;
  reg lane_zero;
  reg [LANES*DELAY_W-1:0] delay_new;
  reg [DELAY_W-1:0] delay_max_new;
  reg [POS_W-1:0] lane_pos_inc;
  reg [RUN_W-1:0] miss_inc;
  reg [RUN_W-1:0] run_inc;
  reg [LANES*RUN_W-1:0] run_next;
  reg [LANES-1:0] failed_new;
  reg [ID_W-1:0] expected_id;
  reg [LANE_W-1:0] lane_word;
  reg lane_due;
  reg [TIME_W-1:0] stamp_sel;
  reg [LANES-1:0] offset_valid_next;
  reg [LANES-1:0] common_next;
  reg common_found;
  reg [OFFSET_W-1:0] common_offset;
  reg [DELAY_W-1:0] common_delay;
  reg [OFFSET_W:0] tap_sum;
  reg [DELAY_W-1:0] tap_new;

  // Mode, frame length and limits
  wire mode_test = (ls_rx_mode == `ABD_LMODE_TEST);
  wire mode_align = (ls_rx_mode == `ABD_LMODE_ALIGN);
  wire mode_group = mode_align || (ls_rx_mode == `ABD_LMODE_DATA);
  wire mode_on = (ls_rx_mode != `ABD_LMODE_OFF);
  wire [POS_W-1:0] period_raw = cfg_marker_period & 16'hFFFC;
  wire [POS_W-1:0] period = (period_raw < MIN_LEN) ? MIN_LEN : period_raw;
  wire [RUN_W-1:0] limit = (cfg_lane_fail_limit == 4'd0) ? 4'd1 : cfg_lane_fail_limit;
  wire map_change = (ls_rx_map != map_reg) || (ls_rx_reverse != reverse_reg);

  // The marker period is registered to keep its compare off the alignment
  // path, so a new period takes effect one cycle after it is written.
  always @(posedge clk) begin
    if (!rst_n) begin
      period_early_reg <= SHORT_LEN;
      period_late_reg  <= SHORT_LEN;
      period_fixed_reg <= 1'b1;
    end else begin
      period_early_reg <= (period > SHORT_LEN) ? SHORT_LEN : period;
      period_late_reg  <= (period < SHORT_LEN) ? SHORT_LEN : period;
      period_fixed_reg <= (period == SHORT_LEN);
    end
  end

  wire [POS_W-1:0] end_early = mode_test ? SHORT_LEN : period_early_reg;
  wire [POS_W-1:0] end_late = mode_test ? SHORT_LEN : period_late_reg;
  wire end_fixed = mode_test || period_fixed_reg;

  // Input taps
  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= phy_rx_valid;
    end
    if (phy_rx_valid) begin
      tap0_reg   <= phy_rx_data;
      tap1_reg   <= tap0_reg;
      tap2_reg   <= tap1_reg;
      match1_reg <= match0;
      match2_reg <= match1_reg;
      stamp0_reg <= tm_mono;
      stamp1_reg <= stamp0_reg;
      stamp2_reg <= stamp1_reg;
    end
  end

  // Lane trackers
  always @(*) begin : lane_track
    integer l;

    match0    = {LANES{1'b0}};
    lane_mark = {LANES{1'b0}};
    lock_next = lock_reg;
    pos_next  = pos_reg;
    cnt_next  = cnt_reg;
    id_next   = id_reg;
    miss_next = miss_reg;
    for (l = 0; l < LANES; l = l + 1) begin
      lane_word = tap0_reg[l*LANE_W+:LANE_W];
      match0[l] = (lane_word[63:32] == `ABD_MK_MAGIC_HI) && (lane_word[23:21] == 3'b000) &&
          (lane_word[15:0] == `ABD_MK_MAGIC_LO);
      lane_pos_inc = pos_reg[l*POS_W+:POS_W] + 16'd1;
      lane_due = ((pos_reg[l*POS_W+:POS_W] == end_early) && (match0[l] || end_fixed)) ||
          (pos_reg[l*POS_W+:POS_W] == end_late);
      lane_mark[l] = match0[l] || (lock_reg[l] && lane_due);
      miss_inc = (miss_reg[l*RUN_W+:RUN_W] == RUN_SAT) ? RUN_SAT : miss_reg[l*RUN_W+:RUN_W] + 4'd1;
      if (lane_mark[l]) begin
        pos_next[l*POS_W+:POS_W] = {POS_W{1'b0}};
        if (match0[l]) begin
          lock_next[l]              = 1'b1;
          cnt_next[l*CNT_W+:CNT_W]  = lane_word[`ABD_MK_COUNT];
          id_next[l*ID_W+:ID_W]     = lane_word[`ABD_MK_LANE];
          miss_next[l*RUN_W+:RUN_W] = {RUN_W{1'b0}};
        end else begin
          cnt_next[l*CNT_W+:CNT_W]  = cnt_reg[l*CNT_W+:CNT_W] + 8'd1;
          miss_next[l*RUN_W+:RUN_W] = miss_inc;
          if (miss_inc >= limit) begin
            lock_next[l] = 1'b0;
          end
        end
      end else if (lock_reg[l]) begin
        pos_next[l*POS_W+:POS_W] = lane_pos_inc;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || !mode_on) begin
      lock_reg <= {LANES{1'b0}};
      pos_reg  <= {(LANES * POS_W) {1'b0}};
      cnt_reg  <= {(LANES * CNT_W) {1'b0}};
      id_reg   <= {(LANES * ID_W) {1'b0}};
      miss_reg <= {(LANES * RUN_W) {1'b0}};
    end else if (in_valid_reg) begin
      lock_reg <= lock_next;
      pos_reg  <= pos_next;
      cnt_reg  <= cnt_next;
      id_reg   <= id_next;
      miss_reg <= miss_next;
    end
  end

  // Alignment search: every mapped lane locked, its marker within the last
  // three words, the same count on all, and the latest marker arriving now.
  // The counts are equal exactly when their AND and OR agree, which avoids a
  // priority chain over the lanes.
  always @(*) begin : align_search
    integer l;

    count_or    = {CNT_W{1'b0}};
    count_and   = {CNT_W{1'b1}};
    lanes_ready = |ls_rx_map;
    lane_zero   = 1'b0;
    lane_one    = 1'b0;
    lane_two    = 1'b0;
    delay_new   = {(LANES * DELAY_W) {1'b0}};
    for (l = 0; l < LANES; l = l + 1) begin
      if (ls_rx_map[l]) begin
        count_or  = count_or | cnt_next[l*CNT_W+:CNT_W];
        count_and = count_and & cnt_next[l*CNT_W+:CNT_W];
        if (!lock_next[l] || (pos_next[l*POS_W+:POS_W] > SKEW_MAX)) begin
          lanes_ready = 1'b0;
        end
        lane_zero = lane_zero || (pos_next[l*POS_W+:POS_W] == {POS_W{1'b0}});
        lane_one = lane_one || (pos_next[l*POS_W+:DELAY_W] == 2'd1);
        lane_two = lane_two || (pos_next[l*POS_W+:DELAY_W] == 2'd2);
        delay_new[l*DELAY_W+:DELAY_W] = pos_next[l*POS_W+:DELAY_W];
      end
    end
    if (count_or != count_and) begin
      lanes_ready = 1'b0;
    end
    delay_max_new = lane_two ? 2'd2 : (lane_one ? 2'd1 : 2'd0);
  end

  wire align_event = in_valid_reg && mode_group && !aligned_reg && !map_change && lanes_ready &&
      lane_zero;

  // Aligned words and marker check
  always @(*) begin : group_select
    integer l;

    group_word  = tap0_reg;
    group_match = match0;
    group_good  = {LANES{1'b0}};
    for (l = 0; l < LANES; l = l + 1) begin
      case (delay_reg[l*DELAY_W+:DELAY_W])
        2'd1: begin
          group_word[l*LANE_W+:LANE_W] = tap1_reg[l*LANE_W+:LANE_W];
          group_match[l] = match1_reg[l];
        end
        2'd2: begin
          group_word[l*LANE_W+:LANE_W] = tap2_reg[l*LANE_W+:LANE_W];
          group_match[l] = match2_reg[l];
        end
        default: begin
        end
      endcase
      expected_id = ls_rx_reverse ? LANE_LAST - l[ID_W-1:0] : l[ID_W-1:0];
      group_good[l] = (group_word[l*LANE_W+:LANE_W] ==
          {`ABD_MK_MAGIC_HI, group_cnt_reg, 3'b000, expected_id, `ABD_MK_MAGIC_LO});
    end
  end

  wire [POS_W-1:0] group_pos_inc = group_pos_reg + 16'd1;
  wire group_mark = aligned_reg && (((group_pos_reg == end_early) &&
      ((|(group_match & ls_rx_map)) || end_fixed)) || (group_pos_reg == end_late));
  wire [LANES-1:0] group_bad = ~group_good & ls_rx_map;

  // Bad marker runs
  always @(*) begin : marker_runs
    integer l;

    run_next   = run_reg;
    failed_new = {LANES{1'b0}};
    for (l = 0; l < LANES; l = l + 1) begin
      run_inc = (run_reg[l*RUN_W+:RUN_W] == RUN_SAT) ? RUN_SAT : run_reg[l*RUN_W+:RUN_W] + 4'd1;
      if (group_bad[l]) begin
        run_next[l*RUN_W+:RUN_W] = run_inc;
        failed_new[l] = (run_inc >= limit);
      end else begin
        run_next[l*RUN_W+:RUN_W] = {RUN_W{1'b0}};
      end
    end
  end

  // In ALIGN mode we search again when the far transmitter has restarted its
  // frames: a marker position that is bad on every mapped lane, or a marker on
  // every mapped lane where none is due. A P-word frame never shows either.
  wire group_lost = in_valid_reg && aligned_reg && mode_align &&
      (group_mark ? (group_bad == ls_rx_map) : ((group_match & ls_rx_map) == ls_rx_map));

  // Group tracker and lane failure
  always @(posedge clk) begin
    if (!rst_n || !mode_group || map_change || group_lost) begin
      aligned_reg    <= 1'b0;
      started_reg    <= 1'b0;
      delay_reg      <= {(LANES * DELAY_W) {1'b0}};
      delay_max_reg  <= {DELAY_W{1'b0}};
      group_pos_reg  <= {POS_W{1'b0}};
      group_cnt_reg  <= {CNT_W{1'b0}};
      run_reg        <= {(LANES * RUN_W) {1'b0}};
      failed_reg     <= {LANES{1'b0}};
      marker_err_reg <= rst_n && group_lost;
    end else begin
      marker_err_reg <= 1'b0;
      if (align_event) begin
        aligned_reg   <= 1'b1;
        delay_reg     <= delay_new;
        delay_max_reg <= delay_max_new;
        group_pos_reg <= {POS_W{1'b0}};
        group_cnt_reg <= count_or + 8'd1;
      end else if (in_valid_reg && aligned_reg) begin
        group_pos_reg <= group_mark ? {POS_W{1'b0}} : group_pos_inc;
        if (group_mark) begin
          started_reg    <= 1'b1;
          group_cnt_reg  <= group_cnt_reg + 8'd1;
          marker_err_reg <= |group_bad;
          run_reg        <= run_next;
          failed_reg     <= failed_reg | failed_new;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      map_reg     <= {LANES{1'b0}};
      reverse_reg <= 1'b0;
    end else begin
      map_reg     <= ls_rx_map;
      reverse_reg <= ls_rx_reverse;
    end
  end

  // Stamp tap. At an alignment the tap is taken from the lowest mapped lane
  // that has an offset, or is the largest delay when none has. One cycle later
  // every mapped lane stores its offset from the new tap. The lane pick is
  // registered to keep its priority chain off the alignment path, and it is
  // formed from the next valid bits, so it is current whenever no map change
  // blocks the alignment.
  always @(*) begin : common_pick
    integer l;

    offset_valid_next = offset_valid_reg;
    if (mode_test) begin
      offset_valid_next = {LANES{1'b0}};
    end else if (tap_set_reg) begin
      offset_valid_next = offset_valid_reg | map_reg;
    end
    common_next  = {LANES{1'b0}};
    common_found = 1'b0;
    for (l = 0; l < LANES; l = l + 1) begin
      common_next[l] = ls_rx_map[l] && offset_valid_next[l] && !common_found;
      common_found   = common_found || (ls_rx_map[l] && offset_valid_next[l]);
    end
  end

  always @(*) begin : common_tap
    integer l;

    common_offset = {OFFSET_W{1'b0}};
    common_delay  = {DELAY_W{1'b0}};
    for (l = 0; l < LANES; l = l + 1) begin
      if (common_reg[l]) begin
        common_offset = common_offset | lane_offset_reg[l*OFFSET_W+:OFFSET_W];
        common_delay  = common_delay | delay_reg[l*DELAY_W+:DELAY_W];
      end
    end
    tap_sum = {common_offset[OFFSET_W-1], common_offset} + {2'b00, common_delay};
    if (!common_any_reg) begin
      tap_new = delay_max_reg;
    end else if (tap_sum[OFFSET_W]) begin
      tap_new = 2'd0;
    end else if (tap_sum[OFFSET_W-1:0] > 3'd2) begin
      tap_new = 2'd2;
    end else begin
      tap_new = tap_sum[DELAY_W-1:0];
    end
  end

  // An alignment dropped in the next cycle leaves the tap alone. The offsets
  // are written from map_reg, which holds the aligned map in that cycle.
  always @(posedge clk) begin
    if (!rst_n) begin
      common_reg     <= {LANES{1'b0}};
      common_any_reg <= 1'b0;
      tap_load_reg   <= 1'b0;
      tap_set_reg    <= 1'b0;
      stamp_tap_reg  <= {DELAY_W{1'b0}};
    end else begin
      common_reg     <= common_next;
      common_any_reg <= common_found;
      tap_load_reg   <= align_event;
      tap_set_reg    <= tap_load_reg && mode_group && !map_change && !group_lost;
      if (tap_load_reg && mode_group && !map_change && !group_lost) begin
        stamp_tap_reg <= tap_new;
      end
    end
  end

  always @(posedge clk) begin : offset_write
    integer l;

    if (!rst_n) begin
      offset_valid_reg <= {LANES{1'b0}};
    end else begin
      offset_valid_reg <= offset_valid_next;
    end
    for (l = 0; l < LANES; l = l + 1) begin
      if (tap_set_reg && map_reg[l]) begin
        lane_offset_reg[l*OFFSET_W+:OFFSET_W] <= {1'b0, stamp_tap_reg} -
            {1'b0, delay_reg[l*DELAY_W+:DELAY_W]};
      end
    end
  end

  // Output register
  always @(*) begin
    case (stamp_tap_reg)
      2'd1:    stamp_sel = stamp1_reg;
      2'd2:    stamp_sel = stamp2_reg;
      default: stamp_sel = stamp0_reg;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      dk_valid_reg  <= 1'b0;
      dk_marker_reg <= {LANES{1'b0}};
    end else begin
      dk_valid_reg  <= in_valid_reg && (mode_test ||
          (mode_group && !map_change && !group_lost && aligned_reg && (started_reg || group_mark)));
      dk_marker_reg <= mode_test ? lane_mark : (group_mark ? ls_rx_map : {LANES{1'b0}});
    end
    if (in_valid_reg) begin
      dk_data_reg  <= group_word;
      dk_stamp_reg <= stamp_sel;
    end
  end

  assign dk_valid       = rst_n && dk_valid_reg;
  assign dk_marker      = dk_marker_reg;
  assign dk_data        = dk_data_reg;
  assign dk_stamp       = dk_stamp_reg;
  assign dk_aligned     = started_reg;
  assign dk_lane_seen   = lock_reg;
  assign dk_lane_id     = id_reg;
  assign dk_lane_failed = failed_reg & ls_rx_map;
  assign ev_marker_err  = rst_n && marker_err_reg;

endmodule
