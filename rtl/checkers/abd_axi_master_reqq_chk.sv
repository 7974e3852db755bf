// Bound assertions for abd_axi_master_reqq
module abd_axi_master_reqq_chk #(
    parameter int DEPTH = 32
) (
    input logic       clk,
    input logic       rst_n,
    input logic       push0,
    input logic       push1,
    input logic       pop,
    input logic [5:0] count_reg,
    input logic [5:0] complete_count,
    input logic       truncate,
    input logic [5:0] truncate_keep,
    input logic       head_valid,
    input logic [1:0] held_count_reg,
    input logic       landing_reg,
    input logic [1:0] bypass
);

  a_push_order :
  assert property (@(posedge clk) disable iff (!rst_n) push1 |-> push0);
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    !truncate |-> 32'(count_reg) + 32'(push0) + 32'(push1) - 32'(pop && count_reg != 0) <= DEPTH);
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count_reg != 6'd0 && head_valid);
  a_complete_bound :
  assert property (@(posedge clk) disable iff (!rst_n) complete_count <= count_reg);
  a_truncate_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    truncate |-> !push0 && !pop && truncate_keep <= count_reg);

  // Read ahead holds at most two entries, all of them queued
  a_ahead_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(held_count_reg) + 32'(landing_reg) <= 2 &&
    32'(held_count_reg) + 32'(landing_reg) <= 32'(count_reg));
  a_head_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
    count_reg != 6'd0 && !truncate && !head_valid |=> head_valid);
  a_bypass_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    bypass != 2'd0 |-> 32'(held_count_reg) + 32'(landing_reg) == 32'(count_reg));
  c_bypass_two :
  cover property (@(posedge clk) disable iff (!rst_n) bypass == 2'd2);
  c_bypass_behind_landing :
  cover property (@(posedge clk) disable iff (!rst_n) bypass != 2'd0 && landing_reg);
  c_two_held :
  cover property (@(posedge clk) disable iff (!rst_n) held_count_reg == 2'd2);
  c_refetch :
  cover property (@(posedge clk) disable iff (!rst_n)
    truncate && 32'(held_count_reg) + 32'(landing_reg) > 32'(truncate_keep));

endmodule

bind abd_axi_master_reqq abd_axi_master_reqq_chk #(
    .DEPTH(DEPTH)
) u_abd_axi_master_reqq_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .push0         (push0),
    .push1         (push1),
    .pop           (pop),
    .count_reg     (count_reg),
    .complete_count(complete_count),
    .truncate      (truncate),
    .truncate_keep (truncate_keep),
    .head_valid    (head_valid),
    .held_count_reg(held_count_reg),
    .landing_reg   (landing_reg),
    .bypass        (bypass)
);
