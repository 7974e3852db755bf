// Deterministic send queue assertions
`include "abd_defines.vh"
module abd_det_tx_chk (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       s_det_valid,
    input logic                       s_det_ready,
    input logic                       ls_active,
    input logic                       ls_width8,
    input logic                       ls_flush,
    input logic                       tm_locked,
    input logic                       dt_valid,
    input logic [     `ABD_DET_W-1:0] dt_msg,
    input logic [  `ABD_RELEASE_W-1:0] dt_release,
    input logic [`ABD_DEADLINE_W-1:0] dt_deadline,
    input logic                       pk_dt_ready,
    input logic                       stage_valid,
    input logic                       queue_ready
);

  localparam logic [15:0] SPAN_MIN = 16'd1536;
  localparam logic [15:0] SPAN_MAX = 16'd12240;

  wire accept = s_det_valid && s_det_ready;
  wire [15:0] span = dt_deadline[15:0] - dt_release;

  // Reset keeps the ports quiet
  a_reset_ready :
  assert property (@(posedge clk) !rst_n |-> !s_det_ready);
  a_reset_offer :
  assert property (@(posedge clk) !rst_n |=> !dt_valid);

  // Port open only while active and locked
  a_ready_open :
  assert property (@(posedge clk) s_det_ready |-> ls_active && tm_locked && !ls_flush);

  // One message per four flit times
  a_rate16 :
  assert property (@(posedge clk) disable iff (!rst_n) accept && !ls_width8 |=> !accept [* 7]);
  a_rate8 :
  assert property (@(posedge clk) disable iff (!rst_n) accept && ls_width8 |=> !accept [* 15]);

  // Offer held until taken
  a_offer_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dt_valid && !pk_dt_ready && !ls_flush |=> dt_valid && $stable(
      {dt_msg, dt_release, dt_deadline}
  ));

  // Deadline is launch plus L x 48 with L from 32 to 255
  a_span :
  assert property (@(posedge clk) disable iff (!rst_n) dt_valid |-> span >= SPAN_MIN && span <= SPAN_MAX);

  // Queue never overflows
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid && !ls_flush |-> queue_ready);

  // Flush empties the queue
  a_flush :
  assert property (@(posedge clk) disable iff (!rst_n) ls_flush |=> !dt_valid);

endmodule

bind abd_det_tx abd_det_tx_chk u_abd_det_tx_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_det_valid(s_det_valid),
    .s_det_ready(s_det_ready),
    .ls_active(ls_active),
    .ls_width8(ls_width8),
    .ls_flush(ls_flush),
    .tm_locked(tm_locked),
    .dt_valid(dt_valid),
    .dt_msg(dt_msg),
    .dt_release(dt_release),
    .dt_deadline(dt_deadline),
    .pk_dt_ready(pk_dt_ready),
    .stage_valid(stage_valid_reg),
    .queue_ready(unused_queue_ready)
);
