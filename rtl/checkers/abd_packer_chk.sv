// Packer assertions
`include "abd_defines.vh"
module abd_packer_chk (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 ls_active,
    input logic                                 ls_flush,
    input logic                                 as_aw_valid,
    input logic                                 pk_aw_ready,
    input logic                                 as_ar_valid,
    input logic                                 pk_ar_ready,
    input logic [                          3:0] as_w_count,
    input logic [                          3:0] pk_w_take,
    input logic [                          3:0] am_rsp_count,
    input logic [                          3:0] pk_rsp_take,
    input logic [           `ABD_STREAMS*3-1:0] st_tx_count,
    input logic [           `ABD_STREAMS*3-1:0] pk_st_take,
    input logic                                 dt_valid,
    input logic                                 pk_dt_ready,
    input logic                                 tm_tx_req,
    input logic                                 pk_tm_ack,
    input logic [    `ABD_CC_NUM*`ABD_CR_W-1:0] cr_avail,
    input logic                                 pk_cr_use_valid,
    input logic [`ABD_CC_NUM*`ABD_CR_USE_W-1:0] pk_cr_use,
    input logic                                 cr_ret_valid,
    input logic                                 pk_cr_ret_take,
    input logic                                 pk_flit_valid,
    input logic [                          1:0] pk_flit_kind,
    input logic                                 rp_flit_ready,
    input logic                                 rp_full,
    // internal state
    input logic                                 plan_go,
    input logic [                          3:0] fill,
    input logic [                          3:0] room_total,
    input logic [                          1:0] run_count,
    input logic [                          2:0] run2_type,
    input logic [                          2:0] plan_aw_count,
    input logic [                          2:0] plan_ar_count,
    input logic                                 det_valid_reg,
    input logic                                 plan_valid_reg,
    input logic [`ABD_CC_NUM*`ABD_CR_USE_W-1:0] plan_use_reg,
    input logic                                 out_valid_reg,
    input logic                                 out_time_reg,
    input logic [`ABD_CC_NUM*`ABD_CR_USE_W-1:0] out_use_reg,
    input logic [               `ABD_HDR_W-1:0] out_header_reg,
    input logic [             `ABD_SLOTS_W-1:0] out_slots_reg
);

  localparam int RW = `ABD_CR_W;
  localparam int UW = `ABD_CR_USE_W;

  wire handover = pk_flit_valid && rp_flit_ready;

  // Quiet in reset and while the link is not active
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !pk_flit_valid && !pk_aw_ready && !pk_ar_ready &&
                   pk_w_take == 0 && pk_rsp_take == 0 && pk_st_take == 0 && !pk_dt_ready);
  a_inactive_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !ls_active |-> !pk_flit_valid &&
                   !pk_aw_ready && !pk_ar_ready && pk_w_take == 0 && pk_rsp_take == 0 &&
                   pk_st_take == 0 && !pk_dt_ready);

  // Takes never exceed the offer
  a_w_take :
  assert property (@(posedge clk) disable iff (!rst_n) pk_w_take <= as_w_count);
  a_rsp_take :
  assert property (@(posedge clk) disable iff (!rst_n) pk_rsp_take <= am_rsp_count);
  a_aw_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pk_aw_ready |-> as_aw_valid);
  a_ar_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pk_ar_ready |-> as_ar_valid);
  genvar s;
  generate
    for (s = 0; s < `ABD_STREAMS; s = s + 1) begin : g_stream
      a_st_take :
      assert property (@(posedge clk) disable iff (!rst_n) pk_st_take[3*s+:3] <= st_tx_count[3*s+:3]);
    end
  endgenerate

  // No sequenced flit offered while the replay RAM is full
  a_rp_full :
  assert property (@(posedge clk) disable iff (!rst_n) pk_flit_valid && rp_full |->
                   pk_flit_kind == `ABD_KIND_TIME);

  // A held flit does not change
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid_reg && !handover && !ls_flush |=>
                   out_valid_reg && $stable(
      out_header_reg
  ) && $stable(
      out_slots_reg
  ));

  // Hand-over side signals
  a_tm_ack :
  assert property (@(posedge clk) disable iff (!rst_n) pk_tm_ack |-> handover && tm_tx_req);
  a_use_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pk_cr_use_valid |-> handover &&
                   pk_flit_kind == `ABD_KIND_SEQ);
  a_ret_take :
  assert property (@(posedge clk) disable iff (!rst_n) pk_cr_ret_take |-> cr_ret_valid && handover);

  // Plan rules
  a_fill :
  assert property (@(posedge clk) disable iff (!rst_n) plan_go |-> fill <= room_total);
  a_det_room :
  assert property (@(posedge clk) disable iff (!rst_n) det_valid_reg |-> room_total == 4'd14);
  a_ctrl_limit :
  assert property (@(posedge clk) disable iff (!rst_n) plan_go |-> plan_aw_count <= 3'd2 &&
                   plan_ar_count <= 3'd2);
  a_third_run :
  assert property (@(posedge clk) disable iff (!rst_n) plan_go && run_count == 2'd3 &&
                   fill != room_total |-> run2_type == `ABD_RUN_CTRL);
  a_plan_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) plan_go |=> !plan_go);
  a_det_taken :
  assert property (@(posedge clk) disable iff (!rst_n) dt_valid && pk_dt_ready |=> det_valid_reg);

  // Credits: the flits not yet handed over never hold more than cr_avail
  genvar c;
  generate
    for (c = 0; c < `ABD_CC_NUM; c = c + 1) begin : g_class
      wire [RW:0] held = (plan_valid_reg ? (RW + 1)'(plan_use_reg[UW*c+:UW]) : '0) +
          ((out_valid_reg && !out_time_reg) ? (RW + 1)'(out_use_reg[UW*c+:UW]) : '0);
      a_headroom :
      assert property (@(posedge clk) disable iff (!rst_n || ls_flush) held <= {1'b0, cr_avail[RW*c+:RW]});
      a_use :
      assert property (@(posedge clk) disable iff (!rst_n) pk_cr_use_valid |->
                       RW'(pk_cr_use[UW*c+:UW]) <= cr_avail[RW*c+:RW]);
    end
  endgenerate

  c_full_flit :
  cover property (@(posedge clk) plan_go && fill == room_total && run_count == 2'd3);

endmodule

bind abd_packer abd_packer_chk u_abd_packer_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ls_active      (ls_active),
    .ls_flush       (ls_flush),
    .as_aw_valid    (as_aw_valid),
    .pk_aw_ready    (pk_aw_ready),
    .as_ar_valid    (as_ar_valid),
    .pk_ar_ready    (pk_ar_ready),
    .as_w_count     (as_w_count),
    .pk_w_take      (pk_w_take),
    .am_rsp_count   (am_rsp_count),
    .pk_rsp_take    (pk_rsp_take),
    .st_tx_count    (st_tx_count),
    .pk_st_take     (pk_st_take),
    .dt_valid       (dt_valid),
    .pk_dt_ready    (pk_dt_ready),
    .tm_tx_req      (tm_tx_req),
    .pk_tm_ack      (pk_tm_ack),
    .cr_avail       (cr_avail),
    .pk_cr_use_valid(pk_cr_use_valid),
    .pk_cr_use      (pk_cr_use),
    .cr_ret_valid   (cr_ret_valid),
    .pk_cr_ret_take (pk_cr_ret_take),
    .pk_flit_valid  (pk_flit_valid),
    .pk_flit_kind   (pk_flit_kind),
    .rp_flit_ready  (rp_flit_ready),
    .rp_full        (rp_full),
    .plan_go        (plan_go),
    .fill           (fill),
    .room_total     (room_total),
    .run_count      (run_count),
    .run2_type      (run_type[6+:3]),
    .plan_aw_count  (plan_aw_count),
    .plan_ar_count  (plan_ar_count),
    .det_valid_reg  (det_valid_reg),
    .plan_valid_reg (plan_valid_reg),
    .plan_use_reg   (plan_use_reg),
    .out_valid_reg  (out_valid_reg),
    .out_time_reg   (out_time_reg),
    .out_use_reg    (out_use_reg),
    .out_header_reg (out_header_reg),
    .out_slots_reg  (out_slots_reg)
);
