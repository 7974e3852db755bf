// Deterministic release buffer assertions
`include "abd_defines.vh"
module abd_det_release_chk (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       rx_det_valid,
    input logic                       m_det_valid,
    input logic                       m_det_late,
    input logic                       ev_det_late,
    input logic                       ev_det_overflow,
    input logic                       tm_mono_step,
    input logic [               15:0] st_det_slack_min,
    input logic [`ABD_DEADLINE_W-1:0] now,
    input logic [`ABD_DEADLINE_W-1:0] head_deadline,
    input logic                       head_valid,
    input logic                       next_valid,
    input logic                       entry_valid,
    input logic                       bypass,
    input logic                       ram_full,
    input logic                       ram_wr,
    input logic                       ram_rd,
    input logic                       rd_inflight
);

  logic [`ABD_DEADLINE_W-1:0] now_q;
  logic                       head_valid_q;
  logic                       pop_q;

  always_ff @(posedge clk) begin
    now_q        <= now;
    head_valid_q <= head_valid;
    pop_q        <= m_det_valid;
  end

  // Reset empties the buffer
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !m_det_valid && !m_det_late && !ev_det_late && !ev_det_overflow);

  // Never early, and on time unless flagged
  a_never_early :
  assert property (@(posedge clk) disable iff (!rst_n) m_det_valid |-> $signed(
      now - head_deadline
  ) >= 0);
  a_due_released :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid && $signed(
      now - head_deadline
  ) >= 0 |-> m_det_valid);
  a_held_head_not_late :
  assert property (@(posedge clk) disable iff (!rst_n)
                   head_valid_q && !pop_q && m_det_valid && !m_det_late |->
                   $signed(
      now_q - head_deadline
  ) < 0);
  a_step_late :
  assert property (@(posedge clk) disable iff (!rst_n) m_det_valid && tm_mono_step |-> m_det_late);
  a_late_event :
  assert property (@(posedge clk) disable iff (!rst_n) ev_det_late == (m_det_valid && m_det_late));

  // RAM port and head pair
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) entry_valid && !bypass |-> !ram_full);
  a_overflow_event :
  assert property (@(posedge clk) disable iff (!rst_n) ev_det_overflow == (entry_valid && !bypass && ram_full));
  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(ram_wr && ram_rd));
  a_head_first :
  assert property (@(posedge clk) disable iff (!rst_n) next_valid |-> head_valid);
  a_refill_room :
  assert property (@(posedge clk) disable iff (!rst_n) rd_inflight |-> !next_valid);

  // Arrivals at most every other cycle
  a_arrival_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) rx_det_valid |=> !rx_det_valid);

  // Slack statistic
  a_slack_falls :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> st_det_slack_min <= $past(
      st_det_slack_min
  ));

endmodule

bind abd_det_release abd_det_release_chk u_abd_det_release_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rx_det_valid(rx_det_valid),
    .m_det_valid(m_det_valid),
    .m_det_late(m_det_late),
    .ev_det_late(ev_det_late),
    .ev_det_overflow(ev_det_overflow),
    .tm_mono_step(tm_mono_step),
    .st_det_slack_min(st_det_slack_min),
    .now(now),
    .head_deadline(head_deadline),
    .head_valid(head_valid_reg),
    .next_valid(next_valid_reg),
    .entry_valid(c_valid_reg),
    .bypass(bypass),
    .ram_full(ram_full),
    .ram_wr(wr),
    .ram_rd(rd),
    .rd_inflight(rd_inflight_reg)
);
