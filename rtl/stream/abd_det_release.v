// Deterministic release buffer
//
// We turn the 16-bit release field of each arriving message into a full release time on
// tm_mono, keep the messages in arrival order in a single-port RAM, and release the head in the
// first cycle whose time is at or after its release time. The sender has already added its own
// L, so this side needs none. The two oldest entries sit in flops, so a release never waits on
// the RAM. A message released after its time, in a cycle where the servo stepped tm_mono, or
// flagged late by the sender, goes out with m_det_late set. A link loss leaves the buffer alone,
// so what has arrived is still released on its cycle.
`include "abd_defines.vh"
module abd_det_release #(
    parameter integer DEPTH = `ABD_REL_DEPTH,
    parameter integer AW    = 5
) (
    input  wire                      clk,
    input  wire                      rst_n,
    // from rxcheck
    input  wire                      rx_det_valid,
    input  wire [    `ABD_DET_W-1:0] rx_det_msg,
    input  wire [`ABD_RELEASE_W-1:0] rx_det_release,
    input  wire                      rx_det_late,
    // time
    input  wire [   `ABD_TIME_W-1:0] tm_mono,
    input  wire                      tm_mono_step,
    // deterministic master port, no ready
    output wire                      m_det_valid,
    output wire [    `ABD_DET_W-1:0] m_det_data,
    output wire                      m_det_late,
    // status and events
    output wire [              15:0] st_det_slack_min,
    output wire                      ev_det_late,
    output wire                      ev_det_overflow
);

  localparam integer MW = `ABD_DET_W;
  localparam integer LW = `ABD_RELEASE_W;
  localparam integer DW = `ABD_DEADLINE_W;
  localparam integer EW = MW + DW + 1;
  localparam integer SLACK_W = 17;
  localparam integer CYC_W = 12;
  // floor(x / 3) is (x * 2731) >> 13 for every x below 4,096
  localparam [13:0] THIRD = 14'd2731;

  // Time in 1/16 ns
  wire [DW-1:0] now = tm_mono[DW+11:12];
  wire [19:0] unused_time_high = tm_mono[`ABD_TIME_W-1:DW+12];
  wire [11:0] unused_time_low = tm_mono[11:0];
  reg [DW-1:0] now_prev_reg;

  // Release time pipeline
  reg a_valid_reg;
  reg [MW-1:0] a_msg_reg;
  reg a_late_reg;
  reg [LW-1:0] a_delta_reg;
  reg [DW-1:0] a_now_reg;

  reg b_valid_reg;
  reg [MW-1:0] b_msg_reg;
  reg b_late_reg;
  reg [LW-1:0] b_delta_reg;
  reg [DW-1:0] b_release_reg;

  reg c_valid_reg;
  reg [MW-1:0] c_msg_reg;
  reg c_late_reg;
  reg [DW-1:0] c_deadline_reg;
  reg [CYC_W-1:0] c_slack_ns_reg;

  wire [DW-1:0] a_delta_wide = {{(DW - LW) {a_delta_reg[LW-1]}}, a_delta_reg};
  // Slack at arrival is the release time less now, which is minus the delta
  wire [SLACK_W-1:0] b_slack = {SLACK_W{1'b0}} - {{(SLACK_W - LW) {b_delta_reg[LW-1]}}, b_delta_reg};

  // Slack statistic
  reg d_valid_reg;
  reg [CYC_W-1:0] d_slack_ns_reg;
  reg e_valid_reg;
  reg [15:0] e_cycles_reg;
  reg [15:0] slack_min_reg;
  wire [CYC_W+13:0] d_product = d_slack_ns_reg * THIRD;
  wire [15:0] d_cycles = {{(16 - CYC_W) {1'b0}}, d_product[CYC_W+12:13]};
  wire unused_product = d_product[CYC_W+13];

  // Buffer
  reg [AW-1:0] wr_ptr_reg;
  reg [AW-1:0] rd_ptr_reg;
  reg [AW:0] ram_count_reg;
  reg rd_inflight_reg;
  wire [EW-1:0] ram_rdata;
  wire [EW-1:0] c_entry = {c_late_reg, c_deadline_reg, c_msg_reg};
  wire ram_empty = (ram_count_reg == {(AW + 1) {1'b0}});
  wire ram_full = (ram_count_reg == DEPTH[AW:0]);

  reg head_valid_reg;
  reg [EW-1:0] head_reg;
  reg next_valid_reg;
  reg [EW-1:0] next_reg;

  wire bypass;
  wire wr;
  wire rd;
  wire push;
  wire [EW-1:0] push_entry;

  // Release
  wire [DW-1:0] head_deadline = head_reg[MW+:DW];
  wire [DW-1:0] head_wait = now - head_deadline;
  wire [DW-1:0] head_past = now_prev_reg - head_deadline;
  wire pop = head_valid_reg && !head_wait[DW-1];
  wire overdue = !head_past[DW-1];

  always @(posedge clk) begin
    now_prev_reg <= now;
  end

  // Pipeline valids
  always @(posedge clk) begin
    if (!rst_n) begin
      a_valid_reg <= 1'b0;
      b_valid_reg <= 1'b0;
      c_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= rx_det_valid;
      b_valid_reg <= a_valid_reg;
      c_valid_reg <= b_valid_reg;
    end
  end

  // Release time recovery
  // The message arrives within 2,048 ns of its release time, so the signed 16-bit distance from
  // now gives the full value.
  always @(posedge clk) begin
    a_msg_reg   <= rx_det_msg;
    a_late_reg  <= rx_det_late;
    a_delta_reg <= now[LW-1:0] - rx_det_release;
    a_now_reg   <= now;
  end

  // A message that arrives flagged late gets the arrival time as its release time, because its
  // field may have wrapped.
  always @(posedge clk) begin
    b_msg_reg   <= a_msg_reg;
    b_late_reg  <= a_late_reg;
    b_delta_reg <= a_delta_reg;
    if (a_late_reg) begin
      b_release_reg <= a_now_reg;
    end else begin
      b_release_reg <= a_now_reg - a_delta_wide;
    end
  end

  // Slack in ns
  always @(posedge clk) begin
    c_msg_reg      <= b_msg_reg;
    c_late_reg     <= b_late_reg;
    c_deadline_reg <= b_release_reg;
    if (b_late_reg || b_slack[SLACK_W-1]) begin
      c_slack_ns_reg <= {CYC_W{1'b0}};
    end else begin
      c_slack_ns_reg <= b_slack[CYC_W+3:4];
    end
  end

  // Slack statistic
  always @(posedge clk) begin
    if (!rst_n) begin
      d_valid_reg   <= 1'b0;
      e_valid_reg   <= 1'b0;
      slack_min_reg <= 16'hFFFF;
    end else begin
      d_valid_reg <= c_valid_reg;
      e_valid_reg <= d_valid_reg;
      if (e_valid_reg && e_cycles_reg < slack_min_reg) begin
        slack_min_reg <= e_cycles_reg;
      end
    end
  end

  always @(posedge clk) begin
    d_slack_ns_reg <= c_slack_ns_reg;
    e_cycles_reg   <= d_cycles;
  end

  // RAM port
  // The head pair is refilled only when the RAM is not written, and an entry goes straight to
  // the flops when nothing older is in the RAM.
  assign bypass = c_valid_reg && ram_empty && !rd_inflight_reg && !next_valid_reg;
  assign wr = c_valid_reg && !bypass && !ram_full;
  assign rd = !wr && !ram_empty && !next_valid_reg &&
      !(head_valid_reg && rd_inflight_reg);
  assign push = bypass || rd_inflight_reg;
  assign push_entry = rd_inflight_reg ? ram_rdata : c_entry;

  abd_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(EW),
      .AW   (AW)
  ) u_ram (
      .clk  (clk),
      .ce   (wr || rd),
      .we   (wr),
      .addr (wr ? wr_ptr_reg : rd_ptr_reg),
      .wdata(c_entry),
      .rdata(ram_rdata)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg      <= {AW{1'b0}};
      rd_ptr_reg      <= {AW{1'b0}};
      ram_count_reg   <= {(AW + 1) {1'b0}};
      rd_inflight_reg <= 1'b0;
    end else begin
      if (wr) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (rd) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      ram_count_reg   <= ram_count_reg + {{AW{1'b0}}, wr} - {{AW{1'b0}}, rd};
      rd_inflight_reg <= rd;
    end
  end

  // Head pair
  always @(posedge clk) begin
    if (!rst_n) begin
      head_valid_reg <= 1'b0;
      next_valid_reg <= 1'b0;
    end else begin
      if (pop) begin
        head_valid_reg <= next_valid_reg || push;
        next_valid_reg <= next_valid_reg && push;
      end else if (push) begin
        head_valid_reg <= 1'b1;
        next_valid_reg <= head_valid_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (pop) begin
      head_reg <= next_valid_reg ? next_reg : push_entry;
      next_reg <= push_entry;
    end else if (push) begin
      if (head_valid_reg) begin
        next_reg <= push_entry;
      end else begin
        head_reg <= push_entry;
      end
    end
  end

  // Outputs
  assign m_det_valid      = rst_n && pop;
  assign m_det_data       = head_reg[MW-1:0];
  // A forward step skips release times, so the step cycle is never on time
  assign m_det_late       = m_det_valid && (head_reg[EW-1] || overdue || tm_mono_step);
  assign ev_det_late      = m_det_late;
  assign ev_det_overflow  = rst_n && c_valid_reg && !bypass && ram_full;
  assign st_det_slack_min = slack_min_reg;

endmodule
