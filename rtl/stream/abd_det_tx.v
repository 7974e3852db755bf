// Deterministic-class send queue with launch stamp and deadline
`include "abd_defines.vh"
module abd_det_tx (
    input  wire                       clk,
    input  wire                       rst_n,
    // deterministic slave port
    input  wire                       s_det_valid,
    output wire                       s_det_ready,
    input  wire [     `ABD_DET_W-1:0] s_det_data,
    // link, time and L
    input  wire                       ls_active,
    input  wire                       ls_width8,
    input  wire                       ls_flush,
    input  wire                       tm_locked,
    input  wire [    `ABD_TIME_W-1:0] tm_mono,
    input  wire [                7:0] cfg_det_l,
    input  wire                       cfg_det_l_commit,
    // message to packer
    output wire                       dt_valid,
    output wire [     `ABD_DET_W-1:0] dt_msg,
    output wire [  `ABD_RELEASE_W-1:0] dt_release,
    output wire [`ABD_DEADLINE_W-1:0] dt_deadline,
    input  wire                       pk_dt_ready
);

  localparam integer MW = `ABD_DET_W;
  localparam integer LW = `ABD_RELEASE_W;
  localparam integer DW = `ABD_DEADLINE_W;
  localparam integer QW = MW + LW + DW;
  localparam integer QDEPTH = 4;
  localparam integer QAW = 2;
  localparam integer SPAN_W = 14;
  localparam integer GAP_W = 4;
  localparam [GAP_W-1:0] GAP16 = 4'd7;
  localparam [GAP_W-1:0] GAP8 = 4'd15;

  wire [       7:0] l_active;
  wire              unused_apply;
  wire              unused_queue_ready;
  wire [      19:0] unused_time_high = tm_mono[`ABD_TIME_W-1:DW+12];

  reg  [SPAN_W-1:0] span_reg;
  reg  [ GAP_W-1:0] gap_reg;
  reg               stage_valid_reg;
  reg  [    MW-1:0] stage_msg_reg;
  reg  [    DW-1:0] stage_launch_reg;

  wire [    QW-1:0] queue_out;
  wire [     QAW:0] queue_count;
  wire [     QAW:0] queue_used;
  wire              queue_room;
  wire              accept;
  wire [    DW-1:0] launch;
  wire [    DW-1:0] deadline;

  // Committed L
  abd_det_commit u_commit (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_det_l       (cfg_det_l),
      .cfg_det_l_commit(cfg_det_l_commit),
      .l_active        (l_active),
      .l_apply         (unused_apply)
  );

  // Slave port
  assign queue_used = queue_count + {{QAW{1'b0}}, stage_valid_reg};
  assign queue_room = (queue_used < QDEPTH[QAW:0]);
  assign s_det_ready = rst_n && ls_active && tm_locked && !ls_flush && queue_room &&
      (gap_reg == {GAP_W{1'b0}});
  assign accept = s_det_valid && s_det_ready;

  // Round the launch up so that truncation can never make a release early
  assign launch = tm_mono[DW+11:12] + {{(DW - 1) {1'b0}}, |tm_mono[11:0]};
  assign deadline = stage_launch_reg + {{(DW - SPAN_W) {1'b0}}, span_reg};

  always @(posedge clk) begin
    span_reg <= {l_active, 5'd0} + {1'b0, l_active, 4'd0};
  end

  // Rate limit and stamp stage
  always @(posedge clk) begin
    if (!rst_n) begin
      gap_reg         <= {GAP_W{1'b0}};
      stage_valid_reg <= 1'b0;
    end else begin
      if (accept) begin
        gap_reg <= ls_width8 ? GAP8 : GAP16;
      end else if (gap_reg != {GAP_W{1'b0}}) begin
        gap_reg <= gap_reg - 1'b1;
      end
      stage_valid_reg <= accept;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      stage_msg_reg    <= s_det_data;
      stage_launch_reg <= launch;
    end
  end

  // Queue to packer
  abd_fifo #(
      .WIDTH(QW),
      .DEPTH(QDEPTH),
      .AW   (QAW)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (ls_flush),
      .s_valid(stage_valid_reg && !ls_flush),
      .s_ready(unused_queue_ready),
      .s_data ({stage_msg_reg, stage_launch_reg[LW-1:0], deadline}),
      .m_valid(dt_valid),
      .m_ready(pk_dt_ready),
      .m_data (queue_out),
      .count  (queue_count)
  );

  assign dt_msg      = queue_out[QW-1-:MW];
  assign dt_release   = queue_out[DW+:LW];
  assign dt_deadline = queue_out[DW-1:0];

endmodule
