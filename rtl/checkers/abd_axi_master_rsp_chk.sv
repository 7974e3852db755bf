// Bound assertions for abd_axi_master_rsp
module abd_axi_master_rsp_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       flush,
    input logic [5:0] used_reg,
    input logic [5:0] pushes,
    input logic [2:0] pk_rsp_take,
    input logic [2:0] am_rsp_count,
    input logic       ropen_reg,
    input logic [3:0] rcount_reg,
    input logic [3:0] bcount_reg,
    input logic       b_ready
);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    32'(used_reg) + 32'(pushes) - 32'(pk_rsp_take) <= 32);
  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n) pk_rsp_take <= am_rsp_count);
  a_rdesc_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ropen_reg |-> rcount_reg inside {[1 : 13]});
  // B responses are only held off by a full descriptor
  a_b_room :
  assert property (@(posedge clk) disable iff (!rst_n) bcount_reg != 4'd15 |-> b_ready);

endmodule

bind abd_axi_master_rsp abd_axi_master_rsp_chk u_abd_axi_master_rsp_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush       (flush),
    .used_reg    (used_reg),
    .pushes      (pushes),
    .pk_rsp_take (pk_rsp_take),
    .am_rsp_count(am_rsp_count),
    .ropen_reg   (ropen_reg),
    .rcount_reg  (rcount_reg),
    .bcount_reg  (bcount_reg),
    .b_ready     (b_ready)
);
