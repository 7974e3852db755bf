// Bound assertions for abd_axi_master_idq
module abd_axi_master_idq_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        alloc_valid,
    input logic        alloc_ready,
    input logic        retire_valid,
    input logic [ 5:0] retire_index,
    input logic        lookup_hit,
    input logic [ 5:0] lookup_index,
    input logic [63:0] valid_reg,
    input logic [63:0] head_reg,
    input logic [ 6:0] used_reg
);

  // Allocation waits for a free entry, retire only takes a live head
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> alloc_ready);
  a_retire_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    retire_valid |-> valid_reg[retire_index] && head_reg[retire_index]);
  a_retire_looked_up :
  assert property (@(posedge clk) disable iff (!rst_n)
    retire_valid |-> lookup_hit && lookup_index == retire_index);
  a_heads_live :
  assert property (@(posedge clk) disable iff (!rst_n) (head_reg & ~valid_reg) == 64'd0);
  a_used_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(used_reg) == $countones(valid_reg));

endmodule

bind abd_axi_master_idq abd_axi_master_idq_chk u_abd_axi_master_idq_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .alloc_valid (alloc_valid),
    .alloc_ready (alloc_ready),
    .retire_valid(retire_valid),
    .retire_index(retire_index),
    .lookup_hit  (lookup_hit),
    .lookup_index(lookup_index),
    .valid_reg   (valid_reg),
    .head_reg    (head_reg),
    .used_reg    (used_reg)
);
