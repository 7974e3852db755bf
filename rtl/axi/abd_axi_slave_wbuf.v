// W store-and-forward buffer of the slave-side bridge.
// Each accepted AW becomes a job. The job's W beats are packed (active bytes
// only) into one of four 256-byte burst buffers held in a register file of
// 128-byte rows, and the packed strobes are analysed on the way. Once the
// burst is complete its AW message is offered with the strobe range, and after
// the packer has taken it the data slots (and strobe slots if needed) follow.
`include "abd_defines.vh"
module abd_axi_slave_wbuf (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       flush,
    // jobs from the AW acceptor
    input  wire                       job_valid,
    output wire                       job_ready,
    input  wire                       job_err,
    input  wire [     `ABD_TAG_W-1:0] job_tag,
    input  wire [    `ABD_SLOT_W-1:0] job_slot,
    input  wire [      `ABD_TAGS-1:0] kill,
    // AXI write data
    input  wire [`ABD_AXI_DATA_W-1:0] s_axi_wdata,
    input  wire [`ABD_AXI_STRB_W-1:0] s_axi_wstrb,
    input  wire                       s_axi_wvalid,
    output wire                       s_axi_wready,
    // burst data all accepted
    output wire                       wdone_valid,
    output wire [     `ABD_TAG_W-1:0] wdone_tag,
    // packer
    output wire                       as_aw_valid,
    output wire [    `ABD_SLOT_W-1:0] as_aw_slot,
    input  wire                       pk_aw_ready,
    output wire [                3:0] as_w_count,
    output wire [   `ABD_WORD8_W-1:0] as_w_slots,
    output wire [`ABD_WIDE_SLOTS-1:0] as_w_strobe,
    input  wire [                3:0] pk_w_take
);

  localparam integer BUFS = 4;
  localparam integer ROW_W = 1024;
  localparam integer ROW_BYTES = 128;
  localparam integer OUT_DEPTH = 16;
  localparam integer OUT_ROOM = OUT_DEPTH - 8;
  localparam integer JOB_DEPTH = 8;
  localparam integer JOB_W = 1 + `ABD_TAG_W + 12 + 8 + 3 + 2 + 2;
  localparam integer CS_ADDR_LSB = 18;
  localparam [1:0] PHASE_ROW0 = 2'd0;
  localparam [1:0] PHASE_ROW1 = 2'd1;
  localparam [1:0] PHASE_STRB = 2'd2;

  // Job queue and buffer ring
  reg  [      2:0] alloc_ptr_reg;
  reg  [      2:0] aw_ptr_reg;
  reg  [      2:0] free_ptr_reg;
  wire [      2:0] reserved = alloc_ptr_reg - free_ptr_reg;
  wire             buf_room = (reserved != 3'd4);
  wire             jq_ready;
  wire             jq_valid;
  wire [JOB_W-1:0] jq_data;
  wire             jq_pop;
  // The job queue is paced by its ready alone
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      3:0] jq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign job_ready = jq_ready && (job_err || buf_room);

  wire job_push = job_valid && job_ready;
  wire [JOB_W-1:0] job_word = {
    job_err,
    job_tag,
    job_slot[CS_ADDR_LSB+:12],
    job_slot[`ABD_CS_LEN],
    job_slot[`ABD_CS_SIZE],
    job_slot[`ABD_CS_BURST],
    alloc_ptr_reg[1:0]
  };

  abd_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(JOB_DEPTH),
      .AW   (3)
  ) u_jobs (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (1'b0),
      .s_valid(job_push),
      .s_ready(jq_ready),
      .s_data (job_word),
      .m_valid(jq_valid),
      .m_ready(jq_pop),
      .m_data (jq_data),
      .count  (jq_count)
  );

  // Per-buffer state
  reg  [       BUFS-1:0] buf_packed_reg;
  reg  [       BUFS-1:0] buf_discard_reg;
  reg  [`ABD_SLOT_W-1:0] buf_aw_reg                                 [0:BUFS-1];
  reg  [            7:0] buf_first_reg                              [0:BUFS-1];
  reg  [            7:0] buf_last_reg                               [0:BUFS-1];
  reg  [       BUFS-1:0] buf_sneed_reg;
  reg  [            4:0] buf_nd_reg                                 [0:BUFS-1];
  reg  [          255:0] buf_strb_reg                               [0:BUFS-1];

  // Current job
  reg                    active_reg;
  reg                    cur_err_reg;
  reg  [ `ABD_TAG_W-1:0] cur_tag_reg;
  reg  [           11:0] cur_addr_reg;
  reg  [            7:0] cur_len_reg;
  reg  [            2:0] cur_size_reg;
  reg  [            1:0] cur_burst_reg;
  reg  [            1:0] cur_buf_reg;
  reg  [            7:0] beat_reg;
  reg  [            8:0] pbytes_reg;
  reg  [            6:0] fill_reg;
  reg  [      ROW_W-1:0] acc_reg;
  reg                    row_reg;
  reg                    tail_pending_reg;
  reg  [            2:0] tail_addr_reg;
  reg  [          255:0] strb_acc_reg;
  reg                    sany_reg;
  reg  [            8:0] sfirst_reg;
  reg  [            8:0] slast_reg;
  reg                    sbroken_reg;

  wire                   beat_fire = s_axi_wvalid && s_axi_wready;
  wire                   last_beat = (beat_reg == cur_len_reg);
  wire                   discard = cur_err_reg || kill[cur_tag_reg];

  assign s_axi_wready = rst_n && active_reg;
  assign jq_pop       = jq_valid && (!active_reg || (beat_fire && last_beat));
  assign wdone_valid  = beat_fire && last_beat;
  assign wdone_tag    = cur_tag_reg;

  // Active bytes of this beat
  wire [6:0] size_bytes = 7'd1 << cur_size_reg;
  wire [5:0] lane_low = cur_addr_reg[5:0];
  wire [5:0] size_mask = size_bytes[5:0] - 6'd1;
  wire [6:0] active_bytes = size_bytes - {1'b0, lane_low & size_mask};
  wire [63:0] byte_mask = (active_bytes[6]) ? {64{1'b1}} : ((64'd1 << active_bytes[5:0]) - 64'd1);
  wire [`ABD_AXI_DATA_W-1:0] beat_shifted = s_axi_wdata >> {lane_low, 3'b000};
  wire [63:0] strb_shifted = s_axi_wstrb >> lane_low;
  wire [63:0] beat_strb = strb_shifted & byte_mask;
  reg [`ABD_AXI_DATA_W-1:0] beat_data;
  integer b;
  always @(*) begin
    for (b = 0; b < 64; b = b + 1) begin
      beat_data[8*b+:8] = byte_mask[b] ? beat_shifted[8*b+:8] : 8'h00;
    end
  end

  // Append to the row accumulator. Bytes at and above the fill level are
  // masked instead of cleared, because the tail of the previous burst may
  // still be waiting in the accumulator for its RAM write.
  wire [ROW_BYTES-1:0] keep_mask = (128'd1 << fill_reg) - 128'd1;
  reg  [    ROW_W-1:0] acc_kept;
  always @(*) begin
    for (b = 0; b < ROW_BYTES; b = b + 1) begin
      acc_kept[8*b+:8] = keep_mask[b] ? acc_reg[8*b+:8] : 8'h00;
    end
  end
  wire [ROW_W+511:0] combined = {512'd0, acc_kept} | ({{ROW_W{1'b0}}, beat_data} << {fill_reg, 3'b000});
  wire [7:0] fill_sum = {1'b0, fill_reg} + {1'b0, active_bytes};
  wire row_done = fill_sum[7];
  wire [ROW_W-1:0] acc_next = row_done ? {512'd0, combined[ROW_W+511:ROW_W]} : combined[ROW_W-1:0];
  wire [6:0] fill_next = fill_sum[6:0];
  wire [8:0] pbytes_next = pbytes_reg + {2'b00, active_bytes};

  // Strobe range tracking
  function automatic [5:0] lowest_set;
    input [63:0] vec;
    integer i;
    begin
      lowest_set = 6'd0;
      for (i = 63; i >= 0; i = i - 1) begin
        if (vec[i]) begin
          lowest_set = i[5:0];
        end
      end
    end
  endfunction

  function automatic [5:0] highest_set;
    input [63:0] vec;
    integer i;
    begin
      highest_set = 6'd0;
      for (i = 0; i < 64; i = i + 1) begin
        if (vec[i]) begin
          highest_set = i[5:0];
        end
      end
    end
  endfunction

  wire chunk_any = |beat_strb;
  wire [5:0] chunk_lo = lowest_set(beat_strb);
  wire [5:0] chunk_hi = highest_set(beat_strb);
  wire [63:0] chunk_run = beat_strb >> chunk_lo;
  wire chunk_contig = ((chunk_run & (chunk_run + 64'd1)) == 64'd0);
  wire [8:0] chunk_first = pbytes_reg + {3'b000, chunk_lo};
  wire [8:0] chunk_last = pbytes_reg + {3'b000, chunk_hi};
  wire joins = !sany_reg || (slast_reg + 9'd1 == chunk_first);
  wire sany_next = sany_reg || chunk_any;
  wire [8:0] sfirst_next = sany_reg ? sfirst_reg : chunk_first;
  wire [8:0] slast_next = chunk_any ? chunk_last : slast_reg;
  wire sbroken_next = sbroken_reg || (chunk_any && (!chunk_contig || !joins));
  wire [255:0] strb_acc_next = strb_acc_reg | ({192'd0, beat_strb} << pbytes_reg[7:0]);

  // Next beat address
  wire [11:0] size12 = {5'd0, size_bytes};
  wire [11:0] wrap12 = ({4'd0, cur_len_reg} + 12'd1) << cur_size_reg;
  wire [11:0] incr_addr = (cur_addr_reg & ~(size12 - 12'd1)) + size12;
  wire [ 11:0] wrap_addr = (cur_addr_reg & ~(wrap12 - 12'd1)) | ((cur_addr_reg + size12) & (wrap12 - 12'd1));
  wire [ 11:0] addr_next = (cur_burst_reg == `ABD_BURST_INCR) ? incr_addr :
                           (cur_burst_reg == `ABD_BURST_WRAP) ? wrap_addr : cur_addr_reg;

  // Row writes: a completed row goes straight to the RAM, the tail of a
  // burst one cycle later from the accumulator. The next burst's first beat
  // cannot complete a row, so the two never meet.
  wire pack_fire = beat_fire && !discard;
  wire row_write = pack_fire && row_done;
  wire tail_write = tail_pending_reg;
  wire ram_write = row_write || tail_write;
  wire [2:0] ram_waddr = row_write ? {cur_buf_reg, row_reg} : tail_addr_reg;
  wire [ROW_W-1:0] ram_wdata = row_write ? combined[ROW_W-1:0] : acc_reg;

  // Burst totals at the last beat
  wire [4:0] nd_next = pbytes_next[8:4] + {4'd0, |pbytes_next[3:0]};
  wire sneed_next = !sany_next || sbroken_next;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg       <= 1'b0;
      tail_pending_reg <= 1'b0;
    end else begin
      tail_pending_reg <= 1'b0;
      if (jq_pop) begin
        active_reg <= 1'b1;
      end else if (beat_fire && last_beat) begin
        active_reg <= 1'b0;
      end
      if (pack_fire && last_beat && (fill_next != 7'd0)) begin
        tail_pending_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (jq_pop) begin
      {cur_err_reg, cur_tag_reg, cur_addr_reg, cur_len_reg, cur_size_reg, cur_burst_reg,
       cur_buf_reg} <= jq_data;
      beat_reg <= 8'd0;
      pbytes_reg <= 9'd0;
      fill_reg <= 7'd0;
      row_reg <= 1'b0;
      strb_acc_reg <= 256'd0;
      sany_reg <= 1'b0;
      sfirst_reg <= 9'd0;
      slast_reg <= 9'd0;
      sbroken_reg <= 1'b0;
    end else if (beat_fire) begin
      beat_reg     <= beat_reg + 8'd1;
      cur_addr_reg <= addr_next;
      if (!discard) begin
        pbytes_reg   <= pbytes_next;
        fill_reg     <= fill_next;
        strb_acc_reg <= strb_acc_next;
        sany_reg     <= sany_next;
        sfirst_reg   <= sfirst_next;
        slast_reg    <= slast_next;
        sbroken_reg  <= sbroken_next;
        if (row_done) begin
          row_reg <= 1'b1;
        end
      end
    end
    if (pack_fire) begin
      acc_reg <= acc_next;
    end
    if (pack_fire && last_beat) begin
      tail_addr_reg <= {cur_buf_reg, row_reg | row_done};
    end
  end

  // AW and W senders
  wire [1:0] aw_buf = aw_ptr_reg[1:0];
  wire [1:0] w_buf = free_ptr_reg[1:0];
  wire       aw_ready_buf = (aw_ptr_reg != alloc_ptr_reg) && buf_packed_reg[aw_buf];
  wire       aw_skip = aw_ready_buf && buf_discard_reg[aw_buf];
  wire       aw_offer = aw_ready_buf && !buf_discard_reg[aw_buf];
  wire       aw_fire = aw_offer && pk_aw_ready;

  assign as_aw_valid = rst_n && aw_offer;
  assign as_aw_slot = buf_aw_reg[aw_buf] |
      ({{(`ABD_SLOT_W-1){1'b0}}, buf_sneed_reg[aw_buf]} << 127) |
      ({{(`ABD_SLOT_W-8){1'b0}}, buf_last_reg[aw_buf]} << 119) |
      ({{(`ABD_SLOT_W-8){1'b0}}, buf_first_reg[aw_buf]} << 111);

  reg [1:0] phase_reg;
  reg rd_inflight_reg;
  reg [3:0] rd_push_reg;
  reg [4:0] out_count_reg;
  reg [3:0] out_rd_reg;
  reg [3:0] out_wr_reg;
  reg [`ABD_SLOT_W-1:0] out_slot_reg[0:OUT_DEPTH-1];
  reg [OUT_DEPTH-1:0] out_strb_reg;

  wire w_started = (free_ptr_reg != aw_ptr_reg);
  wire w_skip = w_started && buf_discard_reg[w_buf];
  wire w_send = w_started && !buf_discard_reg[w_buf];
  wire [4:0] nd = buf_nd_reg[w_buf];
  wire two_rows = (nd > 5'd8);
  wire sneed = buf_sneed_reg[w_buf];
  wire [1:0] strobe_slots = two_rows ? 2'd2 : 2'd1;
  wire row_phase = (phase_reg == PHASE_ROW0) || (phase_reg == PHASE_ROW1);
  wire read_row = (phase_reg == PHASE_ROW1);

  // Room for a whole row behind what is queued and in flight
  wire [5:0] out_claimed = {1'b0, out_count_reg} + (rd_inflight_reg ? {2'd0, rd_push_reg} : 6'd0);
  wire out_room = (out_claimed <= OUT_ROOM[5:0]);

  wire ram_read = w_send && row_phase && out_room && !flush;
  wire row_last = (phase_reg == PHASE_ROW1) || !two_rows;
  wire [3:0] row_slots = (phase_reg == PHASE_ROW1) ? (nd[3:0] - 4'd8) : (two_rows ? 4'd8 : nd[3:0]);
  wire strb_push = w_send && (phase_reg == PHASE_STRB) && !rd_inflight_reg && out_room && !flush;
  wire buf_done = (ram_read && row_last && !sneed) || strb_push;
  wire buf_free = buf_done || w_skip;

  // Burst buffer rows, two per buffer. A row is only read once its burst
  // is packed, so a read never meets a write of the same row.
  wire [ROW_W-1:0] ram_rdata;

  abd_ram_1r1w #(
      .DEPTH(2 * BUFS),
      .WIDTH(ROW_W),
      .AW   (3)
  ) u_ram (
      .clk  (clk),
      .we   (ram_write),
      .waddr(ram_waddr),
      .wdata(ram_wdata),
      .re   (ram_read),
      .raddr({w_buf, read_row}),
      .rdata(ram_rdata)
  );

  // Queue push: a RAM row or the strobe slots, rotated to the write pointer
  wire [3:0] push_count = rd_inflight_reg ? rd_push_reg : (strb_push ? {2'd0, strobe_slots} : 4'd0);
  wire [ROW_W-1:0] push_src = rd_inflight_reg ? ram_rdata :
      {{(ROW_W - 256) {1'b0}}, buf_strb_reg[w_buf]};
  reg [ROW_W-1:0] push_rot;
  always @(*) begin
    push_rot = push_src;
    if (out_wr_reg[0]) push_rot = {push_rot[ROW_W-129:0], push_rot[ROW_W-1-:128]};
    if (out_wr_reg[1]) push_rot = {push_rot[ROW_W-257:0], push_rot[ROW_W-1-:256]};
    if (out_wr_reg[2]) push_rot = {push_rot[ROW_W-513:0], push_rot[ROW_W-1-:512]};
  end

  wire [3:0] take = pk_w_take;
  wire [3:0] push_index[0:OUT_DEPTH-1];
  genvar q;
  generate
    for (q = 0; q < OUT_DEPTH; q = q + 1) begin : g_push_index
      assign push_index[q] = q[3:0] - out_wr_reg;
    end
  endgenerate

  integer i;
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      out_count_reg   <= 5'd0;
      out_rd_reg      <= 4'd0;
      out_wr_reg      <= 4'd0;
      rd_inflight_reg <= 1'b0;
      phase_reg       <= PHASE_ROW0;
    end else begin
      out_count_reg   <= out_count_reg + {1'b0, push_count} - {1'b0, take};
      out_rd_reg      <= out_rd_reg + take;
      out_wr_reg      <= out_wr_reg + push_count;
      rd_inflight_reg <= ram_read;
      if (ram_read) begin
        if (!row_last) begin
          phase_reg <= PHASE_ROW1;
        end else if (sneed) begin
          phase_reg <= PHASE_STRB;
        end else begin
          phase_reg <= PHASE_ROW0;
        end
      end
      if (strb_push) begin
        phase_reg <= PHASE_ROW0;
      end
    end
  end

  always @(posedge clk) begin
    if (ram_read) begin
      rd_push_reg <= row_slots;
    end
  end

  // Slot k of a push lands at write pointer plus k
  always @(posedge clk) begin
    for (i = 0; i < OUT_DEPTH; i = i + 1) begin
      if (push_index[i] < push_count) begin
        out_slot_reg[i] <= push_rot[128*(i%8)+:128];
        out_strb_reg[i] <= !rd_inflight_reg;
      end
    end
  end

  // Offer: the queue rotated down to the read pointer
  reg [OUT_DEPTH*`ABD_SLOT_W-1:0] offer_rot;
  reg [OUT_DEPTH-1:0] offer_strb_rot;
  always @(*) begin
    for (i = 0; i < OUT_DEPTH; i = i + 1) begin
      offer_rot[128*i+:128] = out_slot_reg[i];
    end
    offer_strb_rot = out_strb_reg;
    if (out_rd_reg[3]) begin
      offer_rot      = {offer_rot[1023:0], offer_rot[2047:1024]};
      offer_strb_rot = {offer_strb_rot[7:0], offer_strb_rot[15:8]};
    end
    if (out_rd_reg[2]) begin
      offer_rot      = {offer_rot[511:0], offer_rot[2047:512]};
      offer_strb_rot = {offer_strb_rot[3:0], offer_strb_rot[15:4]};
    end
    if (out_rd_reg[1]) begin
      offer_rot      = {offer_rot[255:0], offer_rot[2047:256]};
      offer_strb_rot = {offer_strb_rot[1:0], offer_strb_rot[15:2]};
    end
    if (out_rd_reg[0]) begin
      offer_rot      = {offer_rot[127:0], offer_rot[2047:128]};
      offer_strb_rot = {offer_strb_rot[0], offer_strb_rot[15:1]};
    end
  end

  wire [3:0] offer = (out_count_reg > 5'd8) ? 4'd8 : out_count_reg[3:0];
  assign as_w_count  = rst_n ? offer : 4'd0;
  assign as_w_slots  = offer_rot[`ABD_WORD8_W-1:0];
  assign as_w_strobe = offer_strb_rot[`ABD_WIDE_SLOTS-1:0];

  // Ring pointers and buffer state
  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_ptr_reg   <= 3'd0;
      aw_ptr_reg      <= 3'd0;
      free_ptr_reg    <= 3'd0;
      buf_packed_reg  <= {BUFS{1'b0}};
      buf_discard_reg <= {BUFS{1'b0}};
    end else begin
      if (job_push && !job_err) begin
        alloc_ptr_reg                       <= alloc_ptr_reg + 3'd1;
        buf_packed_reg[alloc_ptr_reg[1:0]]  <= 1'b0;
        buf_discard_reg[alloc_ptr_reg[1:0]] <= 1'b0;
      end
      if (beat_fire && last_beat && !cur_err_reg) begin
        buf_packed_reg[cur_buf_reg] <= 1'b1;
        if (kill[cur_tag_reg]) begin
          buf_discard_reg[cur_buf_reg] <= 1'b1;
        end
      end
      if (aw_fire || aw_skip) begin
        aw_ptr_reg <= aw_ptr_reg + 3'd1;
      end
      if (buf_free) begin
        free_ptr_reg <= free_ptr_reg + 3'd1;
      end
      if (flush) begin
        buf_discard_reg <= {BUFS{1'b1}};
      end
    end
  end

  always @(posedge clk) begin
    if (job_push && !job_err) begin
      buf_aw_reg[alloc_ptr_reg[1:0]] <= job_slot;
    end
    if (pack_fire && last_beat) begin
      buf_first_reg[cur_buf_reg] <= sneed_next ? 8'd0 : sfirst_next[7:0];
      buf_last_reg[cur_buf_reg]  <= sneed_next ? 8'd0 : slast_next[7:0];
      buf_sneed_reg[cur_buf_reg] <= sneed_next;
      buf_nd_reg[cur_buf_reg]    <= nd_next;
      buf_strb_reg[cur_buf_reg]  <= strb_acc_next;
    end
  end

endmodule
