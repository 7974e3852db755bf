// Read reorder engine of the slave-side bridge.
// Read tags are allocated here and kept in per-ID issue order. R descriptor
// slots are unpacked one entry a cycle, and each entry advances the tag's
// packed byte count and queues the R data slots it announces. R data slots are
// then written at their tag and packed slot index into an 8-bank reorder RAM
// with a read and a write port per bank. When a tag has all its data and is
// the oldest of its ID, its beats are read back one a cycle, byte lanes are
// rebuilt and sent on AXI R. A descriptor whose follow count does not match
// its entries stops the response stream: the reads behind it end with SLVERR
// and every later response slot is dropped until the flush.
`include "abd_defines.vh"
module abd_axi_slave_reorder (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       flush,
    // allocation
    output wire                       free_any,
    output wire [     `ABD_TAG_W-1:0] alloc_tag,
    input  wire                       alloc_valid,
    input  wire [  `ABD_AXI_ID_W-1:0] alloc_id,
    input  wire [               11:0] alloc_addr,
    input  wire [                7:0] alloc_len,
    input  wire [                2:0] alloc_size,
    input  wire [                1:0] alloc_burst,
    input  wire                       alloc_err,
    // R descriptor slots
    input  wire                       desc_valid,
    input  wire [    `ABD_SLOT_W-1:0] desc_slot,
    output wire                       desc_ready,
    output wire                       desc_err,
    // response error state
    input  wire                       b_pending,
    output wire                       rsp_fail,
    output wire                       rsp_drop,
    output wire                       rsp_enter,
    // R data slots
    input  wire [                3:0] data_count,
    input  wire [   `ABD_WORD8_W-1:0] data_slots,
    output wire [                3:0] data_take,
    // AXI read data
    output wire [  `ABD_AXI_ID_W-1:0] s_axi_rid,
    output wire [`ABD_AXI_DATA_W-1:0] s_axi_rdata,
    output wire [                1:0] s_axi_rresp,
    output wire                       s_axi_rlast,
    output wire                       s_axi_rvalid,
    input  wire                       s_axi_rready
);

  localparam integer TAGS = `ABD_TAGS;
  localparam integer TAG_W = `ABD_TAG_W;
  localparam integer BANKS = 8;
  localparam integer BANK_AW = TAG_W + 1;
  localparam integer FOLLOW_W = `ABD_RD_FOLLOW_W;
  localparam integer EXP_W = TAG_W + 4 + 3 + 1;
  localparam integer EXP_DEPTH = 16;
  localparam integer RESP_BEATS = 32;
  localparam integer RESP_W = 2 * RESP_BEATS;
  localparam integer RESP_AW = TAG_W + 3;
  localparam integer RQ_W = `ABD_AXI_ID_W + `ABD_AXI_DATA_W + 2 + 1;
  localparam integer RQ_DEPTH = 4;

  integer                     i;
  integer                     t;

  // Tag table. The tag being served is hidden from the pick.
  wire    [         TAGS-1:0] serving;
  wire    [         TAGS-1:0] busy;
  reg     [         TAGS-1:0] complete_reg;
  wire                        pick_valid;
  wire    [        TAG_W-1:0] pick_tag;
  wire    [`ABD_AXI_ID_W-1:0] pick_id;
  wire                        release_valid;
  wire    [        TAG_W-1:0] release_tag;
  reg                         out_active_reg;
  reg     [        TAG_W-1:0] out_tag_reg;

  abd_axi_slave_tags #(
      .TAGS (TAGS),
      .TAG_W(TAG_W),
      .ID_W (`ABD_AXI_ID_W)
  ) u_tags (
      .clk          (clk),
      .rst_n        (rst_n),
      .free_any     (free_any),
      .alloc_tag    (alloc_tag),
      .alloc_valid  (alloc_valid),
      .alloc_id     (alloc_id),
      .done         (complete_reg & ~serving),
      .pick_valid   (pick_valid),
      .pick_tag     (pick_tag),
      .pick_id      (pick_id),
      .release_valid(release_valid),
      .release_tag  (release_tag),
      .busy         (busy),
      .serve_valid  (out_active_reg),
      .serve_tag    (out_tag_reg)
  );

  // Per-tag burst state
  reg [TAGS-1:0] err_reg;
  reg [11:0] addr_reg[0:TAGS-1];
  reg [7:0] len_reg[0:TAGS-1];
  reg [2:0] size_reg[0:TAGS-1];
  reg [1:0] burst_reg[0:TAGS-1];
  reg [7:0] beats_reg[0:TAGS-1];
  reg [8:0] pbytes_reg[0:TAGS-1];
  reg [RESP_W-1:0] racc_reg[0:TAGS-1];

  // Response error state. A malformed descriptor arms it and holds the
  // descriptor at the head of its queue, so that B descriptors behind it stay
  // blocked. It is entered once everything ahead of the descriptor has been
  // applied, and from then on every response slot is dropped.
  reg armed_reg;
  reg drop_reg;

  assign rsp_fail = armed_reg || drop_reg;
  assign rsp_drop = drop_reg;

  // Descriptor entries
  reg [3:0] entry_reg;
  reg [FOLLOW_W-1:0] owed_reg;
  reg bad_reg;
  wire [3:0] entry_count = desc_slot[`ABD_DS_COUNT];
  wire [FOLLOW_W-1:0] follow = desc_slot[`ABD_RD_FOLLOW];
  wire [`ABD_RD_ENTRY_W-1:0] r_entry = desc_slot[8+`ABD_RD_ENTRY_W*entry_reg+:`ABD_RD_ENTRY_W];
  wire [TAG_W-1:0] r_tag = r_entry[5:0];
  wire [1:0] r_resp = r_entry[7:6];
  wire r_last = r_entry[8];
  wire no_entry = (entry_count == 4'd0);
  wire exp_ready;
  wire entry_step = desc_valid && !rsp_fail && (exp_ready || no_entry);
  wire entry_final = no_entry || (entry_reg == entry_count - 4'd1);
  wire r_step = entry_step && !no_entry;
  wire desc_done = entry_step && entry_final;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      entry_reg <= 4'd0;
    end else if (entry_step) begin
      entry_reg <= entry_final ? 4'd0 : entry_reg + 4'd1;
    end
  end

  // Bytes of this beat and the slots it completes
  wire [6:0] r_size_bytes = 7'd1 << size_reg[r_tag];
  wire [5:0] r_size_mask = r_size_bytes[5:0] - 6'd1;
  wire [7:0] r_beat = beats_reg[r_tag];
  wire [8:0] r_pbytes = pbytes_reg[r_tag];
  wire r_full = (burst_reg[r_tag] == `ABD_BURST_INCR) && (r_beat != 8'd0);
  wire [6:0] r_bytes = r_full ? r_size_bytes : r_size_bytes - {1'b0, addr_reg[r_tag][5:0] & r_size_mask};
  wire [8:0] r_pbytes_next = r_pbytes + {2'b00, r_bytes};
  wire [4:0] r_slots = r_pbytes_next[8:4] - r_pbytes[8:4] +
                       {4'd0, r_last && (r_pbytes_next[3:0] != 4'd0)};

  // Follow count check. An entry is given at most the slots that its
  // descriptor still owes, so the records of a malformed descriptor never
  // reach past its own R data.
  wire [FOLLOW_W-1:0] r_owed = (entry_reg == 4'd0) ? follow : owed_reg;
  wire r_short = !no_entry && ({1'b0, r_slots} > r_owed);
  wire [2:0] r_grant = no_entry ? 3'd0 : (r_short ? r_owed[2:0] : r_slots[2:0]);
  wire [FOLLOW_W-1:0] r_left = r_owed - {3'd0, r_grant};
  wire r_surplus = entry_final && (r_left != {FOLLOW_W{1'b0}});
  wire r_bad = r_short || r_surplus;
  wire desc_bad = bad_reg || r_bad;
  wire exp_push = r_step && ((r_grant != 3'd0) || r_last);
  wire [EXP_W-1:0] exp_word = {r_tag, r_pbytes[7:4], r_grant, r_last};

  // The verdict on a descriptor comes with its last entry. A malformed one
  // stays in its queue until the error state is entered.
  wire verdict_good = desc_done && !desc_bad;

  assign desc_err   = desc_done && desc_bad && !flush;
  assign desc_ready = drop_reg ? desc_valid : verdict_good;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      owed_reg <= {FOLLOW_W{1'b0}};
      bad_reg  <= 1'b0;
    end else if (entry_step) begin
      owed_reg <= r_left;
      bad_reg  <= !entry_final && desc_bad;
    end
  end

  // Per-beat RRESP, 32 beats to a row of the response RAM so that the
  // register file is used at its full width
  reg [RESP_W-1:0] racc_next;
  always @(*) begin
    racc_next = racc_reg[r_tag];
    racc_next[2*r_beat[4:0]+:2] = r_resp;
  end
  wire resp_we = r_step && ((r_beat[4:0] == 5'd31) || r_last);

  always @(posedge clk) begin
    if (r_step) begin
      beats_reg[r_tag]  <= r_beat + 8'd1;
      pbytes_reg[r_tag] <= r_pbytes_next;
      racc_reg[r_tag]   <= racc_next;
    end
    if (alloc_valid) begin
      addr_reg[alloc_tag]   <= alloc_addr;
      len_reg[alloc_tag]    <= alloc_len;
      size_reg[alloc_tag]   <= alloc_size;
      burst_reg[alloc_tag]  <= alloc_burst;
      beats_reg[alloc_tag]  <= 8'd0;
      pbytes_reg[alloc_tag] <= 9'd0;
    end
  end

  // Announced R data slots. Data follows its descriptor in the response
  // stream, so the queue only has to cover one descriptor. The head is held
  // in flops so that the data writes do not wait on the queue read.
  wire exp_pop;
  wire exp_fifo_valid;
  wire exp_fifo_pop;
  wire [EXP_W-1:0] exp_fifo_head;
  reg exp_valid_reg;
  reg [EXP_W-1:0] exp_head_reg;
  wire [4:0] exp_count;

  abd_fifo #(
      .WIDTH(EXP_W),
      .DEPTH(EXP_DEPTH),
      .AW   (4)
  ) u_expect (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush || rsp_enter),
      .s_valid(exp_push),
      .s_ready(exp_ready),
      .s_data (exp_word),
      .m_valid(exp_fifo_valid),
      .m_ready(exp_fifo_pop),
      .m_data (exp_fifo_head),
      .count  (exp_count)
  );

  assign exp_fifo_pop = exp_fifo_valid && (!exp_valid_reg || exp_pop);

  always @(posedge clk) begin
    if (!rst_n || flush || rsp_enter) begin
      exp_valid_reg <= 1'b0;
    end else if (exp_fifo_pop) begin
      exp_valid_reg <= 1'b1;
    end else if (exp_pop) begin
      exp_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (exp_fifo_pop) begin
      exp_head_reg <= exp_fifo_head;
    end
  end

  // Data writes into the reorder RAM
  wire [TAG_W-1:0] w_tag = exp_head_reg[EXP_W-1-:TAG_W];
  wire [3:0] w_start = exp_head_reg[7:4];
  wire [2:0] w_slots = exp_head_reg[3:1];
  wire w_last = exp_head_reg[0];
  reg [2:0] w_done_reg;
  wire [2:0] w_left = w_slots - w_done_reg;
  wire [3:0] w_try = ({1'b0, w_left} < data_count) ? {1'b0, w_left} : data_count;
  wire [3:0] w_first = w_start + {1'b0, w_done_reg};
  reg [BANKS-1:0] w_mask;
  reg [BANKS-1:0] rd_need;
  wire [BANKS-1:0] rd_mask;
  always @(*) begin
    w_mask = {BANKS{1'b0}};
    for (i = 0; i < 5; i = i + 1) begin
      if (i < w_try) begin
        w_mask[w_first[2:0]+i[2:0]] = 1'b1;
      end
    end
  end
  wire w_fire = exp_valid_reg && (w_try != 4'd0) && !flush;
  wire w_end = exp_valid_reg && !flush && (w_try == {1'b0, w_left});
  wire w_complete = w_end && w_last;

  // In the error state every offered slot is taken and dropped
  assign data_take = drop_reg ? data_count : (w_fire ? w_try : 4'd0);
  assign exp_pop   = w_end;

  always @(posedge clk) begin
    if (!rst_n || flush || rsp_enter || w_end) begin
      w_done_reg <= 3'd0;
    end else if (w_fire) begin
      w_done_reg <= w_done_reg + w_try[2:0];
    end
  end

  // Records of the descriptor still being checked are the youngest in the
  // expect queue and its head, so the head is one of them exactly when all
  // records in flight are. A read completed by such a record is held until
  // the verdict, because a read must not leave before its descriptor is
  // known to be well formed.
  reg [4:0] unchecked_reg;
  reg [TAGS-1:0] held_reg;
  wire [4:0] in_flight = exp_count + {4'd0, exp_valid_reg};
  wire head_unchecked = (unchecked_reg == in_flight);
  wire hold = w_complete && head_unchecked && !verdict_good;

  always @(posedge clk) begin
    if (!rst_n || flush || rsp_enter || verdict_good) begin
      unchecked_reg <= 5'd0;
    end else begin
      unchecked_reg <= unchecked_reg + {4'd0, exp_push} - {4'd0, w_end && head_unchecked};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush || rsp_enter || verdict_good) begin
      held_reg <= {TAGS{1'b0}};
    end else if (hold) begin
      held_reg[w_tag] <= 1'b1;
    end
  end

  // Error state entry: the last record and B descriptor ahead of the
  // malformed descriptor have been applied
  assign rsp_enter = armed_reg && !flush && (unchecked_reg == in_flight) && !b_pending;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      armed_reg <= 1'b0;
      drop_reg  <= 1'b0;
    end else begin
      if (desc_err) begin
        armed_reg <= 1'b1;
      end
      if (rsp_enter) begin
        armed_reg <= 1'b0;
        drop_reg  <= 1'b1;
      end
    end
  end

  // Output engine
  reg [`ABD_AXI_ID_W-1:0] out_id_reg;
  reg [11:0] out_addr_reg;
  reg [7:0] out_len_reg;
  reg [2:0] out_size_reg;
  reg [1:0] out_burst_reg;
  reg out_err_reg;
  reg [7:0] out_beat_reg;
  reg [8:0] out_pbytes_reg;
  reg s1_valid_reg;
  reg s2_valid_reg;
  wire [2:0] rq_count;
  wire rq_space = ({1'b0, rq_count} + {3'd0, s1_valid_reg} + {3'd0, s2_valid_reg}) < RQ_DEPTH[3:0];
  wire issue = out_active_reg && rq_space;
  wire issue_last = issue && (out_beat_reg == out_len_reg);
  // The next tag is picked while the last beat of the current one issues
  wire out_start = pick_valid && (!out_active_reg || issue_last);

  assign serving = out_active_reg ? ({{(TAGS - 1) {1'b0}}, 1'b1} << out_tag_reg) : {TAGS{1'b0}};
  assign release_valid = issue_last;
  assign release_tag = out_tag_reg;

  wire [6:0] o_size_bytes = 7'd1 << out_size_reg;
  wire [5:0] o_size_mask = o_size_bytes[5:0] - 6'd1;
  wire [5:0] o_lane = out_addr_reg[5:0];
  wire [6:0] o_bytes = o_size_bytes - {1'b0, o_lane & o_size_mask};
  wire [3:0] o_offset = out_pbytes_reg[3:0];
  wire [3:0] o_slot = out_pbytes_reg[7:4];
  // Slots touched by the beat, one to five
  /* verilator lint_off UNUSEDSIGNAL */
  wire [6:0] o_span = {3'd0, o_offset} + o_bytes + 7'd15;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2:0] o_touch = o_span[6:4];
  always @(*) begin
    rd_need = {BANKS{1'b0}};
    for (i = 0; i < 5; i = i + 1) begin
      if (!out_err_reg && (i < o_touch)) begin
        rd_need[o_slot[2:0]+i[2:0]] = 1'b1;
      end
    end
  end
  assign rd_mask = issue ? rd_need : {BANKS{1'b0}};

  wire [11:0] o_size12 = {5'd0, o_size_bytes};
  wire [11:0] o_wrap12 = ({4'd0, out_len_reg} + 12'd1) << out_size_reg;
  wire [11:0] o_incr = (out_addr_reg & ~(o_size12 - 12'd1)) + o_size12;
  wire [11:0] o_wrap = (out_addr_reg & ~(o_wrap12 - 12'd1)) |
                       ((out_addr_reg + o_size12) & (o_wrap12 - 12'd1));
  wire [11:0] o_addr_next = (out_burst_reg == `ABD_BURST_INCR) ? o_incr :
                            (out_burst_reg == `ABD_BURST_WRAP) ? o_wrap : out_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_active_reg <= 1'b0;
    end else if (out_start) begin
      out_active_reg <= 1'b1;
    end else if (issue_last) begin
      out_active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (out_start) begin
      out_tag_reg    <= pick_tag;
      out_id_reg     <= pick_id;
      out_addr_reg   <= addr_reg[pick_tag];
      out_len_reg    <= len_reg[pick_tag];
      out_size_reg   <= size_reg[pick_tag];
      out_burst_reg  <= burst_reg[pick_tag];
      out_err_reg    <= err_reg[pick_tag];
      out_beat_reg   <= 8'd0;
      out_pbytes_reg <= 9'd0;
    end else if (issue) begin
      out_beat_reg   <= out_beat_reg + 8'd1;
      out_pbytes_reg <= out_pbytes_reg + {2'b00, o_bytes};
      out_addr_reg   <= o_addr_next;
    end
  end

  // Completion and error state
  always @(posedge clk) begin
    if (!rst_n) begin
      complete_reg <= {TAGS{1'b0}};
      err_reg      <= {TAGS{1'b0}};
    end else begin
      if (verdict_good) begin
        complete_reg <= complete_reg | held_reg;
      end
      if (w_complete && !hold) begin
        complete_reg[w_tag] <= 1'b1;
      end
      if (release_valid) begin
        complete_reg[release_tag] <= 1'b0;
      end
      if (alloc_valid) begin
        complete_reg[alloc_tag] <= alloc_err;
        err_reg[alloc_tag]      <= alloc_err;
      end
      if (flush || rsp_enter) begin
        for (t = 0; t < TAGS; t = t + 1) begin
          if (busy[t] && !complete_reg[t]) begin
            complete_reg[t] <= 1'b1;
            err_reg[t]      <= 1'b1;
          end
        end
      end
    end
  end

  // Reorder RAM, bank = packed slot index mod 8
  function automatic row_of;
    input [2:0] bank;
    input [3:0] base;
    begin
      row_of = base[3] ^ (bank < base[2:0]);
    end
  endfunction

  // Data slot k goes to bank w_first + k
  reg [`ABD_WORD8_W-1:0] w_rot;
  always @(*) begin
    w_rot = data_slots;
    if (w_first[0]) w_rot = {w_rot[895:0], w_rot[1023:896]};
    if (w_first[1]) w_rot = {w_rot[767:0], w_rot[1023:768]};
    if (w_first[2]) w_rot = {w_rot[511:0], w_rot[1023:512]};
  end

  wire [`ABD_SLOT_W-1:0] bank_rdata[0:BANKS-1];
  genvar g;
  generate
    for (g = 0; g < BANKS; g = g + 1) begin : g_bank
      abd_ram_1r1w #(
          .DEPTH(TAGS * 2),
          .WIDTH(`ABD_SLOT_W),
          .AW   (BANK_AW)
      ) u_bank (
          .clk  (clk),
          .we   (w_fire && w_mask[g]),
          .waddr({w_tag, row_of(g[2:0], w_first)}),
          .wdata(w_rot[128*g+:128]),
          .re   (rd_mask[g]),
          .raddr({out_tag_reg, row_of(g[2:0], o_slot)}),
          .rdata(bank_rdata[g])
      );
    end
  endgenerate

  // Response RAM
  wire resp_re = issue && !out_err_reg && (out_beat_reg[4:0] == 5'd0);
  wire [RESP_W-1:0] resp_rdata;

  abd_ram_1r1w #(
      .DEPTH(TAGS * 8),
      .WIDTH(RESP_W),
      .AW   (RESP_AW)
  ) u_resp (
      .clk  (clk),
      .we   (resp_we),
      .waddr({r_tag, r_beat[7:5]}),
      .wdata(racc_next),
      .re   (resp_re),
      .raddr({out_tag_reg, out_beat_reg[7:5]}),
      .rdata(resp_rdata)
  );

  // Beat pipeline: RAM read and lane placement, then the lane mask
  reg [`ABD_AXI_ID_W-1:0] s1_id_reg;
  reg s1_last_reg;
  reg s1_err_reg;
  reg [5:0] s1_lane_reg;
  reg [6:0] s1_bytes_reg;
  reg [6:0] s1_rotate_reg;
  reg [4:0] s1_beat_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= issue;
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    s1_id_reg     <= out_id_reg;
    s1_last_reg   <= (out_beat_reg == out_len_reg);
    s1_err_reg    <= out_err_reg;
    s1_lane_reg   <= o_lane;
    s1_bytes_reg  <= o_bytes;
    s1_rotate_reg <= {o_slot[2:0], o_offset} - {1'b0, o_lane};
    s1_beat_reg   <= out_beat_reg[4:0];
  end

  // The eight banks read as one 128-byte ring, in which the beat starts at
  // byte 16 * slot + offset. One rotation by that start less the first lane
  // puts every byte of the beat on its lane, and the mask below clears the
  // rest. The large steps go first so that the late steps are only as wide as
  // the beat.
  reg [BANKS*`ABD_SLOT_W-1:0] ring;
  always @(*) begin
    for (i = 0; i < BANKS; i = i + 1) begin
      ring[128*i+:128] = bank_rdata[i];
    end
    for (i = 6; i >= 0; i = i - 1) begin
      if (s1_rotate_reg[i]) begin
        ring = (ring >> (8 << i)) | (ring << (BANKS * `ABD_SLOT_W - (8 << i)));
      end
    end
  end

  reg [`ABD_AXI_ID_W-1:0] s2_id_reg;
  reg s2_last_reg;
  reg s2_err_reg;
  reg [5:0] s2_lane_reg;
  reg [6:0] s2_bytes_reg;
  reg [1:0] s2_resp_reg;
  reg [`ABD_AXI_DATA_W-1:0] s2_data_reg;

  always @(posedge clk) begin
    s2_id_reg    <= s1_id_reg;
    s2_last_reg  <= s1_last_reg;
    s2_err_reg   <= s1_err_reg;
    s2_lane_reg  <= s1_lane_reg;
    s2_bytes_reg <= s1_bytes_reg;
    s2_resp_reg  <= s1_err_reg ? `ABD_RESP_SLVERR : resp_rdata[2*s1_beat_reg+:2];
    s2_data_reg  <= ring[`ABD_AXI_DATA_W-1:0];
  end

  wire [63:0] lane_count = s2_bytes_reg[6] ? {64{1'b1}} : ((64'd1 << s2_bytes_reg[5:0]) - 64'd1);
  wire [63:0] lane_mask = s2_err_reg ? 64'd0 : (lane_count << s2_lane_reg);
  reg [`ABD_AXI_DATA_W-1:0] beat_data;
  always @(*) begin
    for (i = 0; i < 64; i = i + 1) begin
      beat_data[8*i+:8] = lane_mask[i] ? s2_data_reg[8*i+:8] : 8'h00;
    end
  end

  // Read data queue
  wire rq_valid;
  wire [RQ_W-1:0] rq_head;
  // Space is reserved at issue, so the queue never refuses a beat
  /* verilator lint_off UNUSEDSIGNAL */
  wire rq_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  abd_fifo #(
      .WIDTH(RQ_W),
      .DEPTH(RQ_DEPTH),
      .AW   (2)
  ) u_rq (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (1'b0),
      .s_valid(s2_valid_reg),
      .s_ready(rq_ready),
      .s_data ({s2_id_reg, beat_data, s2_resp_reg, s2_last_reg}),
      .m_valid(rq_valid),
      .m_ready(s_axi_rready),
      .m_data (rq_head),
      .count  (rq_count)
  );

  assign s_axi_rvalid = rst_n && rq_valid;
  assign {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast} = rq_head;

endmodule
