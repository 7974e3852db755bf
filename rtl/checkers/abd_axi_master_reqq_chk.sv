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
    input logic [5:0] truncate_keep
);

  a_push_order :
  assert property (@(posedge clk) disable iff (!rst_n) push1 |-> push0);
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    !truncate |-> 32'(count_reg) + 32'(push0) + 32'(push1) - 32'(pop && count_reg != 0) <= DEPTH);
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count_reg != 6'd0);
  a_complete_bound :
  assert property (@(posedge clk) disable iff (!rst_n) complete_count <= count_reg);
  a_truncate_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    truncate |-> !push0 && !pop && truncate_keep <= count_reg);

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
    .truncate_keep (truncate_keep)
);
