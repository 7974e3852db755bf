// Packer: weighted arbitration and slot packing into flits
//
// Every slot source feeds a small input buffer. When the plan register is free,
// the planner picks up to three runs from the buffered slots and the waiting
// deterministic message, and the next stage copies the chosen slots into the
// output flit register. Credit units, run map and header are settled at the
// plan, the credit return field is filled in as the flit is handed over.
`include "abd_defines.vh"
module abd_packer (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 ls_active,
    input  wire                                 ls_link_init,
    input  wire                                 ls_flush,
    input  wire [                         27:0] cfg_arb_weight,
    // AW and AR messages from the slave-side bridge
    input  wire                                 as_aw_valid,
    input  wire [              `ABD_SLOT_W-1:0] as_aw_slot,
    output wire                                 pk_aw_ready,
    input  wire                                 as_ar_valid,
    input  wire [              `ABD_SLOT_W-1:0] as_ar_slot,
    output wire                                 pk_ar_ready,
    // W data and strobe slots
    input  wire [                          3:0] as_w_count,
    input  wire [             `ABD_WORD8_W-1:0] as_w_slots,
    input  wire [      `ABD_WIDE_SLOTS-1:0] as_w_strobe,
    output wire [                          3:0] pk_w_take,
    // response stream from the master-side bridge
    input  wire [                          3:0] am_rsp_count,
    input  wire [             `ABD_WORD8_W-1:0] am_rsp_slots,
    input  wire [      `ABD_WIDE_SLOTS-1:0] am_rsp_rdata,
    output wire [                          3:0] pk_rsp_take,
    // stream classes
    input  wire [           `ABD_STREAMS*3-1:0] st_tx_count,
    input  wire [`ABD_STREAMS*`ABD_WORD4_W-1:0] st_tx_slots,
    output wire [           `ABD_STREAMS*3-1:0] pk_st_take,
    // deterministic message for slot 14
    input  wire                                 dt_valid,
    input  wire [               `ABD_DET_W-1:0] dt_msg,
    input  wire [            `ABD_RELEASE_W-1:0] dt_release,
    input  wire [          `ABD_DEADLINE_W-1:0] dt_deadline,
    output wire                                 pk_dt_ready,
    // time flit request
    input  wire                                 tm_tx_req,
    input  wire [      `ABD_TIME_PAYLOAD_W-1:0] tm_tx_payload,
    output wire                                 pk_tm_ack,
    // send credits
    input  wire [    `ABD_CC_NUM*`ABD_CR_W-1:0] cr_avail,
    output wire                                 pk_cr_use_valid,
    output wire [`ABD_CC_NUM*`ABD_CR_USE_W-1:0] pk_cr_use,
    // credit return for the header
    input  wire                                 cr_ret_valid,
    input  wire [                          2:0] cr_ret_class,
    input  wire [                          4:0] cr_ret_count,
    output wire                                 pk_cr_ret_take,
    // flits to replay
    output wire                                 pk_flit_valid,
    output wire [                          1:0] pk_flit_kind,
    output wire [           `ABD_CONTENT_W-1:0] pk_flit_data,
    output wire [          `ABD_DEADLINE_W-1:0] pk_flit_deadline,
    input  wire                                 rp_flit_ready,
    input  wire                                 rp_full,
    // payload slots in each flit handed over
    output wire [                          3:0] ev_payload_slots
);

  // Buffers, numbered like the credit classes
  localparam integer BUFFERS = 8;
  localparam [2:0] BUF_AW = 3'd0;
  localparam [2:0] BUF_AR = 3'd1;
  localparam [2:0] BUF_W = 3'd2;
  localparam [2:0] BUF_RSP = 3'd3;
  localparam integer BUF_ST0 = 4;
  localparam integer DEPTH = 16;
  localparam integer CTRL_DEPTH = 4;

  // Arbitration sources
  localparam integer SOURCES = 7;
  localparam [2:0] SRC_CTRL = 3'd0;
  localparam [2:0] SRC_W = 3'd1;
  localparam [2:0] SRC_RSP = 3'd2;
  localparam integer SRC_ST0 = 3;

  localparam [4:0] CTRL_PER_FLIT = 5'd2;
  localparam integer SW = `ABD_SLOT_W;
  localparam integer UW = `ABD_CR_USE_W;
  localparam integer RW = `ABD_CR_W;

  wire                     enable = rst_n && ls_active;

  // Input buffers; read pointers of the W, response and stream buffers in rd_ptr
  wire [              2:0] aw_take;
  wire [              2:0] ar_take;
  wire [    BUFFERS*5-1:0] consume;
  wire [    BUFFERS*5-1:0] release_count;
  wire [(BUFFERS-2)*4-1:0] rd_ptr;
  wire [    BUFFERS*5-1:0] data_count;
  wire [CTRL_DEPTH*SW-1:0] aw_entries;
  wire [CTRL_DEPTH*SW-1:0] ar_entries;
  wire [     DEPTH*SW-1:0] w_entries;
  wire [     DEPTH*SW-1:0] rsp_entries;
  wire [   4*DEPTH*SW-1:0] st_entries;
  wire [        DEPTH-1:0] w_flags;
  wire [        DEPTH-1:0] rsp_flags;
  wire [   CTRL_DEPTH-1:0] aw_flags_unused;
  wire [   CTRL_DEPTH-1:0] ar_flags_unused;
  wire [      4*DEPTH-1:0] st_flags_unused;
  wire [              1:0] aw_rd_ptr;
  wire [              1:0] ar_rd_ptr;
  wire [              2:0] aw_data_count;
  wire [              2:0] ar_data_count;

  abd_packer_buf #(
      .DEPTH(CTRL_DEPTH),
      .AW   (2)
  ) u_aw_buf (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (ls_flush),
      .enable       (enable),
      .s_count      ({2'b00, as_aw_valid}),
      .s_slots      ({{(3 * SW) {1'b0}}, as_aw_slot}),
      .s_flags      (4'd0),
      .m_take       (aw_take),
      .consume      (consume[5*BUF_AW+:5]),
      .release_count(release_count[5*BUF_AW+:5]),
      .rd_ptr       (aw_rd_ptr),
      .data_count   (aw_data_count),
      .entries      (aw_entries),
      .flags        (aw_flags_unused)
  );

  abd_packer_buf #(
      .DEPTH(CTRL_DEPTH),
      .AW   (2)
  ) u_ar_buf (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (ls_flush),
      .enable       (enable),
      .s_count      ({2'b00, as_ar_valid}),
      .s_slots      ({{(3 * SW) {1'b0}}, as_ar_slot}),
      .s_flags      (4'd0),
      .m_take       (ar_take),
      .consume      (consume[5*BUF_AR+:5]),
      .release_count(release_count[5*BUF_AR+:5]),
      .rd_ptr       (ar_rd_ptr),
      .data_count   (ar_data_count),
      .entries      (ar_entries),
      .flags        (ar_flags_unused)
  );

  assign data_count[5*BUF_AW+:5] = {2'b00, aw_data_count};
  assign data_count[5*BUF_AR+:5] = {2'b00, ar_data_count};

  // Wide offers, four slots a cycle taken
  wire [2:0] w_count4 = (as_w_count > 4'd4) ? 3'd4 : as_w_count[2:0];
  wire [2:0] rsp_count4 = (am_rsp_count > 4'd4) ? 3'd4 : am_rsp_count[2:0];
  wire [2:0] w_take4;
  wire [2:0] rsp_take4;
  wire unused_wide = &{1'b0, as_w_slots[`ABD_WORD8_W-1:`ABD_WORD4_W], as_w_strobe[`ABD_WIDE_SLOTS-1:4],
                       am_rsp_slots[`ABD_WORD8_W-1:`ABD_WORD4_W], am_rsp_rdata[`ABD_WIDE_SLOTS-1:4]};
  assign pk_w_take   = {1'b0, w_take4};
  assign pk_rsp_take = {1'b0, rsp_take4};

  abd_packer_buf #(
      .DEPTH(DEPTH),
      .AW   (4)
  ) u_w_buf (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (ls_flush),
      .enable       (enable),
      .s_count      (w_count4),
      .s_slots      (as_w_slots[`ABD_WORD4_W-1:0]),
      .s_flags      (as_w_strobe[3:0]),
      .m_take       (w_take4),
      .consume      (consume[5*BUF_W+:5]),
      .release_count(release_count[5*BUF_W+:5]),
      .rd_ptr       (rd_ptr[0+:4]),
      .data_count   (data_count[5*BUF_W+:5]),
      .entries      (w_entries),
      .flags        (w_flags)
  );

  abd_packer_buf #(
      .DEPTH(DEPTH),
      .AW   (4)
  ) u_rsp_buf (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (ls_flush),
      .enable       (enable),
      .s_count      (rsp_count4),
      .s_slots      (am_rsp_slots[`ABD_WORD4_W-1:0]),
      .s_flags      (am_rsp_rdata[3:0]),
      .m_take       (rsp_take4),
      .consume      (consume[5*BUF_RSP+:5]),
      .release_count(release_count[5*BUF_RSP+:5]),
      .rd_ptr       (rd_ptr[4+:4]),
      .data_count   (data_count[5*BUF_RSP+:5]),
      .entries      (rsp_entries),
      .flags        (rsp_flags)
  );

  genvar g;
  generate
    for (g = 0; g < `ABD_STREAMS; g = g + 1) begin : g_st_buf
      abd_packer_buf #(
          .DEPTH(DEPTH),
          .AW   (4)
      ) u_st_buf (
          .clk          (clk),
          .rst_n        (rst_n),
          .flush        (ls_flush),
          .enable       (enable),
          .s_count      (st_tx_count[3*g+:3]),
          .s_slots      (st_tx_slots[`ABD_WORD4_W*g+:`ABD_WORD4_W]),
          .s_flags      (4'd0),
          .m_take       (pk_st_take[3*g+:3]),
          .consume      (consume[5*(BUF_ST0+g)+:5]),
          .release_count(release_count[5*(BUF_ST0+g)+:5]),
          .rd_ptr       (rd_ptr[4*(2+g)+:4]),
          .data_count   (data_count[5*(BUF_ST0+g)+:5]),
          .entries      (st_entries[DEPTH*SW*g+:DEPTH*SW]),
          .flags        (st_flags_unused[DEPTH*g+:DEPTH])
      );
    end
  endgenerate

  assign pk_aw_ready = (aw_take != 3'd0);
  assign pk_ar_ready = (ar_take != 3'd0);

  // Pipeline registers
  reg                        det_valid_reg;
  reg  [     `ABD_DET_W-1:0] det_msg_reg;
  reg  [  `ABD_RELEASE_W-1:0] det_launch_reg;
  reg  [`ABD_DEADLINE_W-1:0] det_deadline_reg;

  reg                        plan_valid_reg;
  reg  [                1:0] plan_run_count_reg;
  reg  [            3*3-1:0] plan_run_source_reg;
  reg  [            3*3-1:0] plan_run_type_reg;
  reg  [            2*4-1:0] plan_run_start_reg;
  reg  [                3:0] plan_fill_reg;
  reg  [                3:0] plan_room_reg;
  reg  [      SOURCES*4-1:0] plan_source_start_reg;
  reg  [                2:0] plan_aw_count_reg;
  reg  [                1:0] plan_aw_rd_ptr_reg;
  reg  [                1:0] plan_ar_rd_ptr_reg;
  reg  [  (BUFFERS-2)*4-1:0] plan_rd_ptr_reg;
  reg  [      BUFFERS*5-1:0] plan_consume_reg;
  reg  [     BUFFERS*UW-1:0] plan_use_reg;
  reg                        plan_det_reg;
  reg  [     `ABD_DET_W-1:0] plan_det_msg_reg;
  reg  [  `ABD_RELEASE_W-1:0] plan_launch_reg;
  reg  [`ABD_DEADLINE_W-1:0] plan_deadline_reg;

  reg                        out_valid_reg;
  reg                        out_time_reg;
  reg  [     `ABD_HDR_W-1:0] out_header_reg;
  reg  [   `ABD_SLOTS_W-1:0] out_slots_reg;
  reg  [`ABD_DEADLINE_W-1:0] out_deadline_reg;
  reg  [     BUFFERS*UW-1:0] out_use_reg;
  reg  [                3:0] out_payload_reg;

  // Arbitration and sequence state
  reg                        grant_valid_reg;
  reg  [                2:0] grant_source_reg;
  reg  [                7:0] grant_deficit_reg;
  reg  [                2:0] last_source_reg;
  reg  [      SOURCES*8-1:0] carry_reg;
  reg  [                1:0] plan_seq_reg;
  reg  [ 2*`ABD_STREAMS-1:0] st_index_reg;
  reg                        wait_reg;

  // Handshakes
  wire                       handover;
  wire                       has_space;
  wire                       time_queued;
  wire                       load_time;
  wire                       copy_go;
  wire                       push;
  wire                       queue_empty_next;
  wire                       plan_free;
  wire                       plan_go;
  wire                       busy;
  wire                       plan_full;

  // Output register; a time flit goes ahead of the plan register
  assign handover = pk_flit_valid && rp_flit_ready;
  assign has_space = !out_valid_reg || handover;
  assign time_queued = out_valid_reg && out_time_reg;
  assign load_time = enable && tm_tx_req && has_space && !time_queued;
  assign copy_go = enable && plan_valid_reg && has_space && !load_time && !rp_full;
  assign push = load_time || copy_go;
  assign queue_empty_next = !push && has_space;
  assign plan_free = !plan_valid_reg || copy_go;
  assign pk_dt_ready = enable && !det_valid_reg;

  // Credit headroom after the flits not yet handed over. The units held are
  // summed first so that cr_avail passes a single subtractor.
  reg     [`ABD_CC_NUM*4-1:0] headroom;
  reg     [           RW-1:0] room_wide;
  reg     [           RW-1:0] held;
  reg     [  `ABD_CC_NUM-1:0] credit_open;
  integer                     c;
  always @* begin
    for (c = 0; c < `ABD_CC_NUM; c = c + 1) begin
      held = {RW{1'b0}};
      if (plan_valid_reg) begin
        held = held + {{(RW - UW) {1'b0}}, plan_use_reg[UW*c+:UW]};
      end
      if (out_valid_reg && !out_time_reg) begin
        held = held + {{(RW - UW) {1'b0}}, out_use_reg[UW*c+:UW]};
      end
      room_wide = cr_avail[RW*c+:RW] - held;
      credit_open[c] = (cr_avail[RW*c+:RW] != held);
      headroom[4*c+:4] = (room_wide > 10'd15) ? 4'd15 : room_wide[3:0];
    end
  end

  // Slots each source can place in the next flit
  reg     [    2:0] aw_avail;
  reg     [    2:0] ar_avail;
  reg     [7*5-1:0] source_avail;
  reg     [7*3-1:0] source_type;
  reg     [    4:0] count_value;
  reg     [    4:0] credit_value;
  reg     [    4:0] stream_limit;
  reg     [    1:0] stream_head;
  integer           s;
  always @* begin
    aw_avail = (data_count[5*BUF_AW+:5] > CTRL_PER_FLIT) ? CTRL_PER_FLIT[2:0] : data_count[5*BUF_AW+:3];
    if ({1'b0, headroom[4*BUF_AW+:4]} < {2'b00, aw_avail}) begin
      aw_avail = headroom[4*BUF_AW+:3];
    end
    ar_avail = (data_count[5*BUF_AR+:5] > CTRL_PER_FLIT) ? CTRL_PER_FLIT[2:0] : data_count[5*BUF_AR+:3];
    if ({1'b0, headroom[4*BUF_AR+:4]} < {2'b00, ar_avail}) begin
      ar_avail = headroom[4*BUF_AR+:3];
    end
    source_avail = 35'd0;
    source_type = 21'd0;
    source_avail[5*SRC_CTRL+:5] = {2'b00, aw_avail} + {2'b00, ar_avail};
    source_type[3*SRC_CTRL+:3] = `ABD_RUN_CTRL;

    count_value = (data_count[5*BUF_W+:5] > 5'd15) ? 5'd15 : data_count[5*BUF_W+:5];
    credit_value = {1'b0, headroom[4*BUF_W+:4]};
    source_avail[5*SRC_W+:5] = (count_value < credit_value) ? count_value : credit_value;
    source_type[3*SRC_W+:3] = `ABD_RUN_WRITE;

    count_value = (data_count[5*BUF_RSP+:5] > 5'd15) ? 5'd15 : data_count[5*BUF_RSP+:5];
    credit_value = {1'b0, headroom[4*BUF_RSP+:4]};
    source_avail[5*SRC_RSP+:5] = (count_value < credit_value) ? count_value : credit_value;
    source_type[3*SRC_RSP+:3] = `ABD_RUN_RSP;

    // A stream message is charged at its first slot, so credit bounds message starts
    for (s = 0; s < `ABD_STREAMS; s = s + 1) begin
      stream_head = 2'd0 - st_index_reg[2*s+:2];
      credit_value = (headroom[4*(BUF_ST0+s)+:4] > 4'd3) ? 5'd4 : {1'b0, headroom[4*(BUF_ST0+s)+:4]};
      stream_limit = {3'b000, stream_head} + {credit_value[2:0], 2'b00};
      count_value = (data_count[5*(BUF_ST0+s)+:5] > 5'd15) ? 5'd15 : data_count[5*(BUF_ST0+s)+:5];
      source_avail[5*(SRC_ST0+s)+:5] = (count_value < stream_limit) ? count_value : stream_limit;
      source_type[3*(SRC_ST0+s)+:3] = `ABD_RUN_ST0 + s[2:0];
    end
  end

  // Sources with anything to place, without the full availability sums. The
  // candidate order needs only these, so it starts before the sums settle.
  reg     [SOURCES-1:0] source_eligible;
  integer               e;
  always @* begin
    source_eligible[SRC_CTRL] = (data_count[5*BUF_AW+:5] != 5'd0 && credit_open[BUF_AW]) ||
        (data_count[5*BUF_AR+:5] != 5'd0 && credit_open[BUF_AR]);
    source_eligible[SRC_W] = (data_count[5*BUF_W+:5] != 5'd0) && credit_open[BUF_W];
    source_eligible[SRC_RSP] = (data_count[5*BUF_RSP+:5] != 5'd0) && credit_open[BUF_RSP];
    for (e = 0; e < `ABD_STREAMS; e = e + 1) begin
      source_eligible[SRC_ST0+e] = (data_count[5*(BUF_ST0+e)+:5] != 5'd0) &&
          (st_index_reg[2*e+:2] != 2'd0 || credit_open[BUF_ST0+e]);
    end
  end

  // A source keeps its grant across flits while it has more to send
  wire [SOURCES-1:0] source_more;
  wire [`ABD_STREAMS-1:0] stream_more;
  assign source_more[SRC_CTRL] = as_aw_valid || as_ar_valid ||
      (data_count[5*BUF_AW+:5] > {2'b00, aw_avail}) || (data_count[5*BUF_AR+:5] > {2'b00, ar_avail});
  assign source_more[SRC_W] = (as_w_count != 4'd0) || (data_count[5*BUF_W+:5] > source_avail[5*SRC_W+:5]);
  assign source_more[SRC_RSP] = (am_rsp_count != 4'd0) ||
      (data_count[5*BUF_RSP+:5] > source_avail[5*SRC_RSP+:5]);
  generate
    for (g = 0; g < `ABD_STREAMS; g = g + 1) begin : g_stream_more
      assign stream_more[g] = (st_tx_count[3*g+:3] != 3'd0) ||
          (data_count[5*(BUF_ST0+g)+:5] > source_avail[5*(SRC_ST0+g)+:5]);
    end
  endgenerate
  assign source_more[SOURCES-1:SRC_ST0] = stream_more;

  // Response slot groups, from the buffer head. The type changes are found
  // from the flags alone and then cut at the availability, which arrives late.
  reg     [DEPTH-1:0] rsp_head_flags;
  reg     [  3*5-1:0] rsp_group_len;
  reg     [  3*3-1:0] rsp_group_type;
  reg     [      4:0] change_at      [0:2];
  reg     [      4:0] group_end      [0:2];
  reg     [      1:0] change_count;
  reg     [      4:0] rsp_avail;
  reg     [      3:0] head_index;
  integer             f;
  always @* begin
    rsp_avail = source_avail[5*SRC_RSP+:5];
    for (f = 0; f < DEPTH; f = f + 1) begin
      head_index = rd_ptr[4+:4] + f[3:0];
      rsp_head_flags[f] = rsp_flags[head_index];
    end
    change_at[0] = 5'd15;
    change_at[1] = 5'd15;
    change_at[2] = 5'd15;
    change_count = 2'd0;
    for (f = 1; f < 15; f = f + 1) begin
      if (rsp_head_flags[f] != rsp_head_flags[f-1] && change_count != 2'd3) begin
        change_at[change_count] = f[4:0];
        change_count = change_count + 2'd1;
      end
    end
    for (f = 0; f < 3; f = f + 1) begin
      group_end[f] = (change_at[f] < rsp_avail) ? change_at[f] : rsp_avail;
    end
    rsp_group_len[0+:5]  = group_end[0];
    rsp_group_len[5+:5]  = group_end[1] - group_end[0];
    rsp_group_len[10+:5] = group_end[2] - group_end[1];
    rsp_group_type[0+:3] = rsp_head_flags[0] ? `ABD_RUN_RSP : `ABD_RUN_CTRL;
    rsp_group_type[3+:3] = rsp_head_flags[0] ? `ABD_RUN_CTRL : `ABD_RUN_RSP;
    rsp_group_type[6+:3] = rsp_group_type[0+:3];
  end

  // Availability register. Plans are never made in two consecutive cycles, and
  // between plans the slots and credits of a source only grow, so a plan can
  // work from last cycle's figures. The first run is planned from them before
  // they are registered, and the later runs read the register.
  reg [          2:0] aw_avail_reg;
  reg [SOURCES*5-1:0] source_avail_reg;
  reg [  SOURCES-1:0] source_more_reg;
  reg [      3*5-1:0] rsp_group_len_reg;
  reg [      3*3-1:0] rsp_group_type_reg;
  always @(posedge clk) begin
    if (!rst_n || ls_flush || ls_link_init) begin
      aw_avail_reg       <= 3'd0;
      source_avail_reg   <= {(SOURCES * 5) {1'b0}};
      source_more_reg    <= {SOURCES{1'b0}};
      rsp_group_len_reg  <= 15'd0;
      rsp_group_type_reg <= 9'd0;
    end else begin
      aw_avail_reg       <= aw_avail;
      source_avail_reg   <= source_avail;
      source_more_reg    <= source_more;
      rsp_group_len_reg  <= rsp_group_len;
      rsp_group_type_reg <= rsp_group_type;
    end
  end

  // Grant start values from the weights and carries. The first run uses them
  // as they are computed, a cycle ahead of the plan, and the later runs use the
  // registered copy so that every run of a plan sees the same values.
  reg     [SOURCES*8-1:0] quantum_reg;
  reg     [SOURCES*8-1:0] start_deficit_reg;
  reg     [SOURCES*8-1:0] start_debt_reg;
  reg     [SOURCES*8-1:0] quantum_next;
  reg     [SOURCES*8-1:0] start_deficit_next;
  reg     [SOURCES*8-1:0] start_debt_next;
  reg     [  SOURCES-1:0] in_debt_next;
  reg     [  SOURCES-1:0] weighted_next;
  reg     [          3:0] weight;
  reg     [          7:0] quantum;
  reg     [          8:0] start_sum;
  reg     [          7:0] start;
  integer                 w;
  always @* begin
    for (w = 0; w < SOURCES; w = w + 1) begin
      weight = cfg_arb_weight[4*w+:4];
      quantum = (weight == 4'd0) ? 8'd4 : {2'b00, weight, 2'b00};
      start_sum = {1'b0, quantum} + {carry_reg[8*w+7], carry_reg[8*w+:8]};
      start = ($signed(start_sum) > 9'sd127) ? 8'd127 : start_sum[7:0];
      quantum_next[8*w+:8] = quantum;
      weighted_next[w] = (weight != 4'd0);
      in_debt_next[w] = $signed(start) < 8'sd1;
      start_deficit_next[8*w+:8] = in_debt_next[w] ? 8'd1 : start;
      start_debt_next[8*w+:8] = in_debt_next[w] ? start - 8'd1 : 8'd0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || ls_flush) begin
      quantum_reg       <= {(SOURCES * 8) {1'b0}};
      start_deficit_reg <= {(SOURCES * 8) {1'b0}};
      start_debt_reg    <= {(SOURCES * 8) {1'b0}};
    end else begin
      quantum_reg       <= quantum_next;
      start_deficit_reg <= start_deficit_next;
      start_debt_reg    <= start_debt_next;
    end
  end

  // Run plan
  wire                 reserved = (plan_seq_reg == 2'd0);
  wire [          3:0] room_total = (reserved || det_valid_reg) ? 4'd14 : 4'd15;

  // The first run is planned a cycle ahead from the figures and the room that
  // the registers will hold next cycle. Plans are never made in two consecutive
  // cycles, so the grant state and the sequence count do not move in between.
  wire                 det_next = det_valid_reg || (dt_valid && pk_dt_ready);
  wire [          3:0] head_room = (reserved || det_next) ? 4'd14 : 4'd15;
  wire [          1:0] run_count;
  wire [      3*3-1:0] run_source;
  wire [      3*3-1:0] run_type;
  wire [      2*4-1:0] run_start;
  wire [          3:0] fill;
  wire [SOURCES*5-1:0] source_used;
  wire [SOURCES*4-1:0] source_start;
  wire                 grant_valid_next;
  wire [          2:0] grant_source_next;
  wire [          7:0] grant_deficit_next;
  wire [          2:0] last_source_next;
  wire [SOURCES*8-1:0] carry_next;

  abd_packer_plan u_plan (
      .clk                (clk),
      .rst_n              (rst_n),
      .flush              (ls_flush),
      .link_init          (ls_link_init),
      .head_avail         (source_avail),
      .head_eligible      (source_eligible),
      .head_group_len     (rsp_group_len),
      .head_group_type    (rsp_group_type),
      .head_start_deficit (start_deficit_next),
      .head_start_debt    (start_debt_next),
      .head_in_debt       (in_debt_next),
      .head_weighted      (weighted_next),
      .head_room          (head_room),
      .source_avail       (source_avail_reg),
      .source_type        (source_type),
      .source_more        (source_more_reg),
      .rsp_group_len      (rsp_group_len_reg),
      .rsp_group_type     (rsp_group_type_reg),
      .quantum_table      (quantum_reg),
      .start_deficit_table(start_deficit_reg),
      .start_debt_table   (start_debt_reg),
      .grant_valid        (grant_valid_reg),
      .grant_source       (grant_source_reg),
      .grant_deficit      (grant_deficit_reg),
      .last_source        (last_source_reg),
      .carry              (carry_reg),
      .run_count          (run_count),
      .run_source         (run_source),
      .run_type           (run_type),
      .run_start          (run_start),
      .fill               (fill),
      .source_used        (source_used),
      .source_start       (source_start),
      .grant_valid_next   (grant_valid_next),
      .grant_source_next  (grant_source_next),
      .grant_deficit_next (grant_deficit_next),
      .last_source_next   (last_source_next),
      .carry_next         (carry_next)
  );

  assign busy = (source_avail_reg != 35'd0) || det_valid_reg || cr_ret_valid;
  assign plan_full = (fill == room_total);
  // Plan only when the output register will be empty next cycle. Planned slots
  // then hold their buffer entries for one cycle, and a deterministic message
  // never waits behind more than the flit on the wire. No plan is made in the
  // ls_link_init cycle, because the flit count restarts there and the replay
  // unit numbers the first flit after it 0.
  assign plan_go   = enable && !ls_link_init && !rp_full && plan_free && queue_empty_next &&
      busy && (plan_full || wait_reg || det_valid_reg);

  // Buffer slots and credit units of the plan
  reg [           2:0] plan_aw_count;
  reg [           2:0] plan_ar_count;
  reg [ BUFFERS*5-1:0] plan_consume;
  reg [BUFFERS*UW-1:0] plan_use;
  reg [           4:0] used;
  reg [           4:0] first_start;
  reg [           4:0] starts;
  always @* begin
    used = source_used[5*SRC_CTRL+:5];
    plan_aw_count = (used > {2'b00, aw_avail_reg}) ? aw_avail_reg : used[2:0];
    plan_ar_count = used[2:0] - plan_aw_count;
    plan_consume = {(BUFFERS * 5) {1'b0}};
    plan_use = {(BUFFERS * UW) {1'b0}};
    plan_consume[5*BUF_AW+:5] = {2'b00, plan_aw_count};
    plan_consume[5*BUF_AR+:5] = {2'b00, plan_ar_count};
    plan_consume[5*BUF_W+:5] = source_used[5*SRC_W+:5];
    plan_consume[5*BUF_RSP+:5] = source_used[5*SRC_RSP+:5];
    plan_use[UW*BUF_AW+:UW] = {2'b00, plan_aw_count};
    plan_use[UW*BUF_AR+:UW] = {2'b00, plan_ar_count};
    plan_use[UW*BUF_W+:UW] = source_used[5*SRC_W+:5];
    plan_use[UW*BUF_RSP+:UW] = source_used[5*SRC_RSP+:5];
    for (s = 0; s < `ABD_STREAMS; s = s + 1) begin
      used = source_used[5*(SRC_ST0+s)+:5];
      first_start = {3'b000, 2'd0 - st_index_reg[2*s+:2]};
      starts = (used > first_start) ? ((used - first_start - 5'd1) >> 2) + 5'd1 : 5'd0;
      plan_consume[5*(BUF_ST0+s)+:5] = used;
      plan_use[UW*(BUF_ST0+s)+:UW] = starts;
    end
  end

  assign consume       = plan_go ? plan_consume : {(BUFFERS * 5) {1'b0}};
  assign release_count = copy_go ? plan_consume_reg : {(BUFFERS * 5) {1'b0}};

  // Deterministic message waiting for slot 14
  always @(posedge clk) begin
    if (!rst_n || ls_flush) begin
      det_valid_reg <= 1'b0;
    end else if (dt_valid && pk_dt_ready) begin
      det_valid_reg <= 1'b1;
    end else if (plan_go) begin
      det_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (dt_valid && pk_dt_ready) begin
      det_msg_reg      <= dt_msg;
      det_launch_reg   <= dt_release;
      det_deadline_reg <= dt_deadline;
    end
  end

  // Arbitration state
  integer t;
  always @(posedge clk) begin
    if (!rst_n || ls_flush) begin
      grant_valid_reg   <= 1'b0;
      grant_source_reg  <= 3'd0;
      grant_deficit_reg <= 8'd0;
      last_source_reg   <= 3'd0;
      carry_reg         <= {(SOURCES * 8) {1'b0}};
      st_index_reg      <= {(2 * `ABD_STREAMS) {1'b0}};
      wait_reg          <= 1'b0;
    end else begin
      wait_reg <= busy && !plan_go;
      if (plan_go) begin
        grant_valid_reg   <= grant_valid_next;
        grant_source_reg  <= grant_source_next;
        grant_deficit_reg <= grant_deficit_next;
        last_source_reg   <= last_source_next;
        carry_reg         <= carry_next;
        for (t = 0; t < `ABD_STREAMS; t = t + 1) begin
          st_index_reg[2*t+:2] <= st_index_reg[2*t+:2] + source_used[5*(SRC_ST0+t)+:2];
        end
      end
    end
  end

  // Sequence count for the reserved slot
  always @(posedge clk) begin
    if (!rst_n || ls_flush || ls_link_init) begin
      plan_seq_reg <= 2'd0;
    end else if (plan_go) begin
      plan_seq_reg <= plan_seq_reg + 2'd1;
    end
  end

  // Plan register
  always @(posedge clk) begin
    if (!rst_n || ls_flush) begin
      plan_valid_reg <= 1'b0;
    end else if (plan_go) begin
      plan_valid_reg <= 1'b1;
    end else if (copy_go) begin
      plan_valid_reg <= 1'b0;
    end
  end

  // The plan fields load in every cycle the register is empty, which covers
  // every plan_go, so the end of the planner path does not also drive the
  // enable of some 350 flops.
  always @(posedge clk) begin
    if (!plan_valid_reg) begin
      plan_run_count_reg    <= run_count;
      plan_run_source_reg   <= run_source;
      plan_run_type_reg     <= run_type;
      plan_run_start_reg    <= run_start;
      plan_fill_reg         <= fill;
      plan_room_reg         <= room_total;
      plan_source_start_reg <= source_start;
      plan_aw_count_reg     <= plan_aw_count;
      plan_aw_rd_ptr_reg    <= aw_rd_ptr;
      plan_ar_rd_ptr_reg    <= ar_rd_ptr;
      plan_rd_ptr_reg       <= rd_ptr;
      plan_consume_reg      <= plan_consume;
      plan_use_reg          <= plan_use;
      plan_det_reg          <= det_valid_reg;
      plan_det_msg_reg      <= det_msg_reg;
      plan_launch_reg       <= det_launch_reg;
      plan_deadline_reg     <= det_valid_reg ? det_deadline_reg : {`ABD_DEADLINE_W{1'b0}};
    end
  end

  // Slot copy from the buffers
  wire [`ABD_SLOTS_W-1:0] copy_slots;
  wire [  `ABD_HDR_W-1:0] copy_header;
  wire [             3:0] payload_count;

  abd_packer_copy u_copy (
      .run_count    (plan_run_count_reg),
      .run_source   (plan_run_source_reg),
      .run_type     (plan_run_type_reg),
      .run_start    (plan_run_start_reg),
      .fill         (plan_fill_reg),
      .room         (plan_room_reg),
      .source_start (plan_source_start_reg),
      .aw_count     (plan_aw_count_reg),
      .aw_rd_ptr    (plan_aw_rd_ptr_reg),
      .ar_rd_ptr    (plan_ar_rd_ptr_reg),
      .rd_ptr       (plan_rd_ptr_reg),
      .det          (plan_det_reg),
      .det_msg      (plan_det_msg_reg),
      .launch       (plan_launch_reg),
      .aw_entries   (aw_entries),
      .ar_entries   (ar_entries),
      .w_entries    (w_entries),
      .w_strobe     (w_flags),
      .rsp_entries  (rsp_entries),
      .rsp_rdata    (rsp_flags),
      .st_entries   (st_entries),
      .slots        (copy_slots),
      .header       (copy_header),
      .payload_count(payload_count)
  );

  // Output register
  reg [     `ABD_HDR_W-1:0] push_header;
  reg [   `ABD_SLOTS_W-1:0] push_slots;
  reg [`ABD_DEADLINE_W-1:0] push_deadline;
  reg [     BUFFERS*UW-1:0] push_use;
  reg [                3:0] push_payload;
  always @* begin
    if (load_time) begin
      push_header   = {{(`ABD_HDR_W - 2) {1'b0}}, `ABD_KIND_TIME};
      push_slots    = {{(`ABD_SLOTS_W - `ABD_TIME_PAYLOAD_W) {1'b0}}, tm_tx_payload};
      push_deadline = {`ABD_DEADLINE_W{1'b0}};
      push_use      = {(BUFFERS * UW) {1'b0}};
      push_payload  = 4'd0;
    end else begin
      push_header   = copy_header;
      push_slots    = copy_slots;
      push_deadline = plan_deadline_reg;
      push_use      = plan_use_reg;
      push_payload  = payload_count;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || ls_flush) begin
      out_valid_reg <= 1'b0;
      out_time_reg  <= 1'b0;
    end else if (push) begin
      out_valid_reg <= 1'b1;
      out_time_reg  <= load_time;
    end else if (handover) begin
      out_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (push) begin
      out_header_reg   <= push_header;
      out_slots_reg    <= push_slots;
      out_deadline_reg <= push_deadline;
      out_use_reg      <= push_use;
      out_payload_reg  <= push_payload;
    end
  end

  // Hand-over, with the credit return filled in on the way out
  reg [`ABD_HDR_W-1:0] out_header;
  always @* begin
    out_header = out_header_reg;
    if (!out_time_reg && cr_ret_valid) begin
      out_header[`ABD_H_CRCLS] = cr_ret_class;
      out_header[`ABD_H_CRCNT] = cr_ret_count;
    end
  end

  assign pk_flit_valid    = enable && out_valid_reg && (out_time_reg || !rp_full);
  assign pk_flit_kind     = out_time_reg ? `ABD_KIND_TIME : `ABD_KIND_SEQ;
  assign pk_flit_data     = {out_slots_reg, out_header};
  assign pk_flit_deadline = out_deadline_reg;
  assign pk_tm_ack        = handover && out_time_reg;
  assign pk_cr_use_valid  = handover && !out_time_reg;
  assign pk_cr_use        = pk_cr_use_valid ? out_use_reg : {(BUFFERS * UW) {1'b0}};
  assign pk_cr_ret_take   = handover && !out_time_reg && cr_ret_valid;
  assign ev_payload_slots = (handover && !out_time_reg) ? out_payload_reg : 4'd0;

endmodule
