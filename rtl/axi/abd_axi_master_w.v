// Master-side W issue: rebuilds write beats from the packed W data slots
// The W buffer is read in order into a 32-slot prefetch queue, up to 16 slots
// in each cycle without a buffer write. Issued bursts queue as jobs. A
// sequencer starts a burst once all its slots are in the prefetch queue and
// then takes a five-slot window per beat, one beat a cycle, and two stages
// shift the packed bytes down to the window start and then up to the beat's
// byte lanes. Beats of bursts issued before a link flush leave with all
// strobes low.
`include "abd_defines.vh"
module abd_axi_master_w #(
    parameter integer BUF_SLOTS = 320,
    parameter integer CNT_W     = 11
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       flush,
    // job of an issued AW
    input  wire                       job_valid,
    output wire                       job_ready,
    input  wire [               11:0] job_addr,
    input  wire [                7:0] job_len,
    input  wire [                2:0] job_size,
    input  wire [                1:0] job_burst,
    input  wire [                4:0] job_data_slots,
    input  wire                       job_strobe,
    input  wire [                7:0] job_first,
    input  wire [                7:0] job_last,
    // W buffer read port, free in cycles without a write
    input  wire [          CNT_W-1:0] written,
    input  wire                       buf_busy,
    output wire                       buf_rd_en,
    output wire [                8:0] buf_rd_base,
    output wire [                4:0] buf_rd_count,
    input  wire [ 16*`ABD_SLOT_W-1:0] buf_rd_slots,
    output wire [                4:0] buf_free,
    // flush: no reads, then the slots past cut_end are dropped
    input  wire                       flushing,
    input  wire                       cut,
    input  wire [          CNT_W-1:0] cut_end,
    // AXI write data
    output wire [`ABD_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`ABD_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire                       m_axi_wlast,
    output wire                       m_axi_wvalid,
    input  wire                       m_axi_wready
);

  localparam integer JOB_W = 12 + 8 + 3 + 2 + 5 + 1 + 8 + 8;
  localparam integer OUT_W = 1 + `ABD_AXI_STRB_W + `ABD_AXI_DATA_W;
  localparam [2:0] OUT_DEPTH = 3'd4;
  localparam [8:0] LAST_SLOT = BUF_SLOTS[8:0] - 1'b1;

  // Job queue
  wire             job_out_valid;
  wire [JOB_W-1:0] job_out;
  wire             job_take;
  wire [      2:0] unused_job_count;

  abd_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(4),
      .AW   (2)
  ) u_jobs (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .s_valid(job_valid),
      .s_ready(job_ready),
      .s_data({
        job_addr, job_len, job_size, job_burst, job_data_slots, job_strobe, job_first, job_last
      }),
      .m_valid(job_out_valid),
      .m_ready(job_take),
      .m_data(job_out),
      .count(unused_job_count)
  );

  // Prefetch queue: slot count c sits in entry c mod 32, which is also its
  // buffer position mod 32 because 320 is a multiple of 32
  localparam integer PQ_DEPTH = 32;
  localparam [5:0] PQ_COUNT = 6'd32;
  localparam [4:0] READ_MAX = 5'd16;

  reg [`ABD_SLOT_W-1:0] pq_reg[0:PQ_DEPTH-1];
  reg [CNT_W-1:0] fetched_reg;
  reg [CNT_W-1:0] landed_reg;
  reg [CNT_W-1:0] consumed_reg;
  reg [8:0] fetch_pos_reg;
  reg land_valid_reg;
  reg [4:0] land_start_reg;
  reg [4:0] land_count_reg;

  wire [CNT_W-1:0] unread = written - fetched_reg;
  wire [5:0] queued = fetched_reg[5:0] - consumed_reg[5:0];
  wire [5:0] pq_room = PQ_COUNT - queued;
  wire [5:0] read_room = (pq_room < {1'b0, READ_MAX}) ? pq_room : {1'b0, READ_MAX};
  wire unread_many = (unread >= {{(CNT_W - 6) {1'b0}}, read_room});
  wire [4:0] read_count = unread_many ? read_room[4:0] : unread[4:0];
  wire read_now = !flushing && !buf_busy && (read_count != 5'd0);

  function [8:0] ring_add;
    input [8:0] base;
    input [4:0] step;
    reg [9:0] sum;
    begin
      sum = {1'b0, base} + {5'd0, step};
      ring_add = (sum > {1'b0, LAST_SLOT}) ? sum[8:0] - BUF_SLOTS[8:0] : sum[8:0];
    end
  endfunction

  // Slots past the cut were read ahead and belong to requests the flush removed
  wire [CNT_W-1:0] cut_back = fetched_reg - cut_end;
  wire cut_some = cut && !cut_back[CNT_W-1] && (cut_back != {CNT_W{1'b0}});
  wire [9:0] cut_pos = {1'b0, fetch_pos_reg} - cut_back[9:0];
  wire [8:0] cut_fetch_pos = cut_pos[9] ? cut_pos[8:0] + BUF_SLOTS[8:0] : cut_pos[8:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      fetched_reg    <= {CNT_W{1'b0}};
      landed_reg     <= {CNT_W{1'b0}};
      fetch_pos_reg  <= 9'd0;
      land_valid_reg <= 1'b0;
    end else if (cut_some) begin
      fetched_reg    <= cut_end;
      landed_reg     <= cut_end;
      fetch_pos_reg  <= cut_fetch_pos;
      land_valid_reg <= 1'b0;
    end else begin
      land_valid_reg <= read_now;
      if (read_now) begin
        fetched_reg   <= fetched_reg + {{(CNT_W - 5) {1'b0}}, read_count};
        fetch_pos_reg <= ring_add(fetch_pos_reg, read_count);
      end
      if (land_valid_reg) begin
        landed_reg <= landed_reg + {{(CNT_W - 5) {1'b0}}, land_count_reg};
      end
    end
  end

  always @(posedge clk) begin
    if (read_now) begin
      land_start_reg <= fetched_reg[4:0];
      land_count_reg <= read_count;
    end
  end

  genvar q;
  generate
    for (q = 0; q < PQ_DEPTH; q = q + 1) begin : gen_pq
      wire [4:0] offset = q[4:0] - land_start_reg;

      always @(posedge clk) begin
        if (land_valid_reg && (offset < land_count_reg)) begin
          pq_reg[q] <= buf_rd_slots[`ABD_SLOT_W*(q%16)+:`ABD_SLOT_W];
        end
      end
    end
  endgenerate

  assign buf_rd_en    = read_now;
  assign buf_rd_base  = fetch_pos_reg;
  assign buf_rd_count = read_count;

  // Sequencer
  reg         act_reg;
  reg         first_reg;
  reg  [11:0] addr_reg;
  reg  [ 7:0] len_reg;
  reg  [ 2:0] size_reg;
  reg  [ 1:0] burst_reg;
  reg  [ 4:0] data_slots_reg;
  reg         strobe_reg;
  reg  [ 7:0] first_byte_reg;
  reg  [ 7:0] last_reg;
  reg  [ 7:0] beat_reg;
  reg  [ 8:0] packed_reg;

  wire [ 6:0] beat_size = 7'd1 << size_reg;
  wire [ 6:0] size_mask = beat_size - 1'b1;
  wire [ 6:0] lane_off = {1'b0, addr_reg[5:0]} & size_mask;
  wire [ 6:0] beat_bytes = beat_size - lane_off;
  wire [11:0] wrap_bytes = ({4'd0, len_reg} + 12'd1) << size_reg;
  wire [11:0] wrap_mask = wrap_bytes - 1'b1;
  wire [11:0] aligned = addr_reg & ~{5'd0, size_mask};
  wire [11:0] incr_next = aligned + {5'd0, beat_size};
  reg  [11:0] addr_next;

  always @(*) begin
    case (burst_reg)
      `ABD_BURST_FIXED: addr_next = addr_reg;
      `ABD_BURST_WRAP:  addr_next = (addr_reg & ~wrap_mask) | (incr_next & wrap_mask);
      default:          addr_next = incr_next;
    endcase
  end

  // Output space: FIFO entries plus beats in the two stages
  wire [      2:0] out_count;
  reg              s1_valid_reg;
  reg              s2_valid_reg;
  wire [      2:0] in_flight = out_count + {2'd0, s1_valid_reg} + {2'd0, s2_valid_reg};
  wire             space = (in_flight < OUT_DEPTH);

  // A burst starts when all its slots, strobe slots too, are in the queue
  wire [      4:0] strobe_slots = !strobe_reg ? 5'd0 : (data_slots_reg > 5'd8) ? 5'd2 : 5'd1;
  wire [      4:0] job_slots = data_slots_reg + strobe_slots;
  wire [CNT_W-1:0] landed_ahead = landed_reg - consumed_reg;
  wire             all_landed = (landed_ahead >= {{(CNT_W - 5) {1'b0}}, job_slots});
  wire             issue = act_reg && space && (!first_reg || all_landed);
  wire             issue_last = issue && (beat_reg == len_reg);
  wire [      6:0] beat_end = {3'd0, packed_reg[3:0]} + beat_bytes;
  wire [      4:0] pop = issue_last ? job_slots - packed_reg[8:4] : {2'd0, beat_end[6:4]};
  wire             unused_beat_end = ^beat_end[3:0];

  // The next burst is loaded in the cycle of the last beat, so bursts follow
  // each other without a gap
  assign job_take = job_out_valid && (!act_reg || issue_last);

  always @(posedge clk) begin
    if (!rst_n) begin
      act_reg      <= 1'b0;
      first_reg    <= 1'b0;
      beat_reg     <= 8'd0;
      packed_reg   <= 9'd0;
      consumed_reg <= {CNT_W{1'b0}};
    end else begin
      if (issue) begin
        first_reg    <= 1'b0;
        beat_reg     <= beat_reg + 1'b1;
        packed_reg   <= packed_reg + {2'd0, beat_bytes};
        consumed_reg <= consumed_reg + {{(CNT_W - 5) {1'b0}}, pop};
      end
      if (issue_last) begin
        act_reg <= 1'b0;
      end
      if (job_take) begin
        act_reg    <= 1'b1;
        first_reg  <= 1'b1;
        beat_reg   <= 8'd0;
        packed_reg <= 9'd0;
      end
    end
  end

  always @(posedge clk) begin
    if (job_take) begin
      {addr_reg, len_reg, size_reg, burst_reg, data_slots_reg, strobe_reg, first_byte_reg,
       last_reg} <= job_out;
    end else if (issue) begin
      addr_reg <= addr_next;
    end
  end

  assign buf_free = issue_last ? job_slots : 5'd0;

  // Window of the beat and, at the first beat, the strobe slots. Each of the
  // 16 lanes offers its oldest slot and a rotation by the head puts them in
  // stream order.
  wire [4:0] head = consumed_reg[4:0];
  wire [4:0] strobe_at = head + data_slots_reg;
  wire [16*`ABD_SLOT_W-1:0] lane_heads;
  wire [32*`ABD_SLOT_W-1:0] lanes_twice = {lane_heads, lane_heads};
  wire [32*`ABD_SLOT_W-1:0] lanes_rotated = lanes_twice >> {head[3:0], 7'd0};
  wire [5*`ABD_SLOT_W-1:0] window = lanes_rotated[5*`ABD_SLOT_W-1:0];
  wire [27*`ABD_SLOT_W-1:0] unused_rotated = lanes_rotated[32*`ABD_SLOT_W-1:5*`ABD_SLOT_W];

  genvar lane;
  generate
    for (lane = 0; lane < 16; lane = lane + 1) begin : gen_lane
      wire [4:0] gap = {1'b0, lane[3:0]} - {1'b0, head[3:0]};
      wire [3:0] unused_gap = gap[3:0];
      wire read_row = head[4] ^ gap[4];

      assign lane_heads[`ABD_SLOT_W*lane+:`ABD_SLOT_W] = pq_reg[{read_row, lane[3:0]}];
    end
  endgenerate

  // Stage 1: window to packed bytes
  reg [              3:0] s1_shift_reg;
  reg [              6:0] s1_bytes_reg;
  reg [              5:0] s1_lane_reg;
  reg [              8:0] s1_packed_reg;
  reg                     s1_last_reg;
  reg                     s1_range_reg;
  reg [              7:0] s1_first_reg;
  reg [              7:0] s1_lastb_reg;
  reg [5*`ABD_SLOT_W-1:0] s1_window_reg;
  reg [            255:0] strobe_bits_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= issue;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      s1_shift_reg  <= packed_reg[3:0];
      s1_bytes_reg  <= beat_bytes;
      s1_lane_reg   <= addr_reg[5:0];
      s1_packed_reg <= packed_reg;
      s1_last_reg   <= issue_last;
      s1_range_reg  <= !strobe_reg;
      s1_first_reg  <= first_byte_reg;
      s1_lastb_reg  <= last_reg;
      s1_window_reg <= window;
    end
    if (issue && first_reg && strobe_reg) begin
      strobe_bits_reg <= {pq_reg[strobe_at+5'd1], pq_reg[strobe_at]};
    end
  end

  wire [5*`ABD_SLOT_W-1:0] window_all = s1_window_reg >> {s1_shift_reg, 3'd0};
  wire [`ABD_AXI_DATA_W-1:0] window_shift = window_all[`ABD_AXI_DATA_W-1:0];
  wire [5*`ABD_SLOT_W-`ABD_AXI_DATA_W-1:0] unused_window = window_all[5*`ABD_SLOT_W-1:`ABD_AXI_DATA_W];
  wire [255:0] strobe_shift = strobe_bits_reg >> s1_packed_reg[7:0];
  reg [`ABD_AXI_DATA_W-1:0] packed_data;
  reg [`ABD_AXI_STRB_W-1:0] packed_strb;
  reg [8:0] index;
  integer k;

  always @(*) begin
    packed_data = window_shift;
    packed_strb = {`ABD_AXI_STRB_W{1'b0}};
    for (k = 0; k < `ABD_AXI_STRB_W; k = k + 1) begin
      index = s1_packed_reg + k[8:0];
      if (k[6:0] < s1_bytes_reg) begin
        packed_strb[k] = s1_range_reg ? ({1'b0, s1_first_reg} <= index) && (index <= {1'b0, s1_lastb_reg}) :
            strobe_shift[k];
      end else begin
        packed_data[8*k+:8] = 8'd0;
      end
    end
  end

  // Stage 2: packed bytes to byte lanes
  reg [`ABD_AXI_DATA_W-1:0] s2_data_reg;
  reg [`ABD_AXI_STRB_W-1:0] s2_strb_reg;
  reg [                5:0] s2_lane_reg;
  reg                       s2_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_data_reg <= packed_data;
      s2_strb_reg <= packed_strb;
      s2_lane_reg <= s1_lane_reg;
      s2_last_reg <= s1_last_reg;
    end
  end

  wire [`ABD_AXI_DATA_W-1:0] lane_data = s2_data_reg << {s2_lane_reg, 3'd0};
  wire [`ABD_AXI_STRB_W-1:0] lane_strb = s2_strb_reg << s2_lane_reg;

  // Output FIFO
  wire                       out_valid;
  wire [          OUT_W-1:0] out_data;
  wire                       out_take = out_valid && m_axi_wready;
  wire                       unused_out_ready;

  abd_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(4),
      .AW   (2)
  ) u_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (1'b0),
      .s_valid(s2_valid_reg),
      .s_ready(unused_out_ready),
      .s_data ({s2_last_reg, lane_strb, lane_data}),
      .m_valid(out_valid),
      .m_ready(m_axi_wready),
      .m_data (out_data),
      .count  (out_count)
  );

  // Beats owed by issued bursts, and those owed from before a flush. A beat
  // already presented when the flush comes keeps its strobes, because AXI
  // does not allow a payload to change while it waits for WREADY.
  reg [11:0] owed_reg;
  reg [11:0] stale_reg;
  reg stale_wait_reg;
  wire presented = out_valid && !m_axi_wready;
  wire [11:0] owed_next = owed_reg + ((job_valid && job_ready) ? {4'd0, job_len} + 12'd1 : 12'd0) -
      {11'd0, out_take};
  wire masking = (stale_reg != 12'd0) && !stale_wait_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      owed_reg       <= 12'd0;
      stale_reg      <= 12'd0;
      stale_wait_reg <= 1'b0;
    end else begin
      owed_reg <= owed_next;
      if (flush) begin
        stale_reg      <= owed_next - {11'd0, presented && !masking};
        stale_wait_reg <= presented && !masking;
      end else if (out_take) begin
        stale_wait_reg <= 1'b0;
        if (masking) begin
          stale_reg <= stale_reg - 1'b1;
        end
      end
    end
  end

  assign m_axi_wvalid = out_valid && rst_n;
  assign m_axi_wdata = out_data[`ABD_AXI_DATA_W-1:0];
  assign m_axi_wstrb  = masking ? {`ABD_AXI_STRB_W{1'b0}} :
      out_data[`ABD_AXI_DATA_W+:`ABD_AXI_STRB_W];
  assign m_axi_wlast = out_data[OUT_W-1];

endmodule
