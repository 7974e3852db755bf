// Master-side W issue: rebuilds write beats from the packed W data slots
// Issued bursts queue as jobs. A sequencer walks the beats of the head job
// and reads a five-slot window for each, and two stages shift the packed
// bytes down to the window start and then up to the beat's byte lanes. Beats
// of bursts issued before a link flush leave with all strobes low.
`include "abd_defines.vh"
module abd_axi_master_w #(
    parameter integer BUF_SLOTS = 320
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
    // W buffer read port
    output wire                       buf_rd_en,
    output wire [                8:0] buf_rd_base,
    input  wire [  5*`ABD_SLOT_W-1:0] buf_rd_slots,
    output wire [                4:0] buf_free,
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

  // Sequencer
  reg         act_reg;
  reg  [11:0] addr_reg;
  reg  [ 7:0] len_reg;
  reg  [ 2:0] size_reg;
  reg  [ 1:0] burst_reg;
  reg  [ 4:0] data_slots_reg;
  reg         strobe_reg;
  reg  [ 7:0] first_reg;
  reg  [ 7:0] last_reg;
  reg         strobe_done_reg;
  reg  [ 7:0] beat_reg;
  reg  [ 8:0] packed_reg;
  reg  [ 8:0] base_reg;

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
  wire [2:0] out_count;
  reg        s1_valid_reg;
  reg        s1_beat_reg;
  reg        s2_valid_reg;
  wire [2:0] in_flight = out_count + {2'd0, s1_valid_reg && s1_beat_reg} + {2'd0, s2_valid_reg};
  wire       space = (in_flight < OUT_DEPTH);

  wire       need_strobe = strobe_reg && !strobe_done_reg;
  wire       issue = act_reg && space;
  wire       issue_beat = issue && !need_strobe;
  wire       issue_last = issue_beat && (beat_reg == len_reg);
  wire [4:0] strobe_slots = !strobe_reg ? 5'd0 : (data_slots_reg > 5'd8) ? 5'd2 : 5'd1;
  wire [4:0] job_slots = data_slots_reg + strobe_slots;

  function [8:0] ring_add;
    input [8:0] base;
    input [4:0] step;
    reg [9:0] sum;
    begin
      sum = {1'b0, base} + {5'd0, step};
      ring_add = (sum > {1'b0, LAST_SLOT}) ? sum[8:0] - BUF_SLOTS[8:0] : sum[8:0];
    end
  endfunction

  // The next burst is loaded in the cycle of the last beat, so bursts follow
  // each other without a gap
  assign job_take = job_out_valid && (!act_reg || issue_last);

  always @(posedge clk) begin
    if (!rst_n) begin
      act_reg         <= 1'b0;
      strobe_done_reg <= 1'b0;
      beat_reg        <= 8'd0;
      packed_reg      <= 9'd0;
      base_reg        <= 9'd0;
    end else begin
      if (issue && need_strobe) begin
        strobe_done_reg <= 1'b1;
      end
      if (issue_beat) begin
        beat_reg   <= beat_reg + 1'b1;
        packed_reg <= packed_reg + {2'd0, beat_bytes};
      end
      if (issue_last) begin
        act_reg  <= 1'b0;
        base_reg <= ring_add(base_reg, job_slots);
      end
      if (job_take) begin
        act_reg         <= 1'b1;
        strobe_done_reg <= 1'b0;
        beat_reg        <= 8'd0;
        packed_reg      <= 9'd0;
      end
    end
  end

  always @(posedge clk) begin
    if (job_take) begin
      {addr_reg, len_reg, size_reg, burst_reg, data_slots_reg, strobe_reg, first_reg, last_reg} <=
          job_out;
    end else if (issue_beat) begin
      addr_reg <= addr_next;
    end
  end

  assign buf_rd_en = issue;
  assign buf_rd_base = need_strobe ? ring_add(
      base_reg, data_slots_reg
  ) : ring_add(
      base_reg, packed_reg[8:4]
  );
  assign buf_free = issue_last ? job_slots : 5'd0;

  // Stage 1: window to packed bytes
  reg [  3:0] s1_shift_reg;
  reg [  6:0] s1_bytes_reg;
  reg [  5:0] s1_lane_reg;
  reg [  8:0] s1_packed_reg;
  reg         s1_last_reg;
  reg         s1_range_reg;
  reg [  7:0] s1_first_reg;
  reg [  7:0] s1_lastb_reg;
  reg [255:0] strobe_bits_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s1_beat_reg  <= 1'b0;
    end else begin
      s1_valid_reg <= issue;
      s1_beat_reg  <= issue_beat;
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
      s1_first_reg  <= first_reg;
      s1_lastb_reg  <= last_reg;
    end
  end

  wire [5*`ABD_SLOT_W-1:0] window_all = buf_rd_slots >> {s1_shift_reg, 3'd0};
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

  always @(posedge clk) begin
    if (s1_valid_reg && !s1_beat_reg) begin
      strobe_bits_reg <= buf_rd_slots[255:0];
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
      s2_valid_reg <= s1_valid_reg && s1_beat_reg;
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg && s1_beat_reg) begin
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
