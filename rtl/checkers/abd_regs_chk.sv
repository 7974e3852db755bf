// Bound assertions for abd_regs
module abd_regs_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        s_apb_psel,
    input logic        s_apb_penable,
    input logic        s_apb_pready,
    input logic        s_apb_pslverr,
    input logic        cfg_det_l_commit,
    input logic        cfg_time_set,
    input logic        cfg_time_step,
    input logic        cfg_evt_wr,
    input logic        cfg_evt_cancel,
    input logic [ 7:0] cfg_det_l,
    input logic        rg_rw_req_valid,
    input logic        sb_rw_req_ready,
    input logic        rg_rw_req_write,
    input logic [11:0] rg_rw_req_addr,
    input logic [31:0] rg_rw_req_wdata,
    input logic        sb_ra_req_valid,
    input logic        rg_ra_rsp_valid
);

  logic [1:0] far_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      far_open <= 2'd0;
    end else begin
      far_open <= far_open + {1'b0, sb_ra_req_valid} - {1'b0, rg_ra_rsp_valid};
    end
  end

  // Reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready && !rg_rw_req_valid && !rg_ra_rsp_valid);

  // APB
  a_slverr_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_apb_pslverr |-> s_apb_psel && s_apb_penable && s_apb_pready);

  // Remote window request holds until taken
  a_remote_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rg_rw_req_valid && !sb_rw_req_ready |=> rg_rw_req_valid &&
      $stable(
      rg_rw_req_write
  ) && $stable(
      rg_rw_req_addr
  ) && $stable(
      rg_rw_req_wdata
  ));

  // Far-die requests: one open at a time, answered once within four cycles
  a_far_one_open :
  assert property (@(posedge clk) disable iff (!rst_n) sb_ra_req_valid |-> far_open == 2'd0);
  a_far_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rg_ra_rsp_valid |-> far_open == 2'd1);
  a_far_answered :
  assert property (@(posedge clk) disable iff (!rst_n) sb_ra_req_valid |-> ##[2:3] rg_ra_rsp_valid);

  // Command outputs are single pulses
  a_commit_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_det_l_commit |=> !cfg_det_l_commit);
  a_time_cmd_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(cfg_time_set && cfg_time_step));
  a_evt_cmd_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(cfg_evt_wr && cfg_evt_cancel));
  a_det_l_range :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_det_l >= 8'd32);

endmodule

bind abd_regs abd_regs_chk u_abd_regs_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_apb_psel      (s_apb_psel),
    .s_apb_penable   (s_apb_penable),
    .s_apb_pready    (s_apb_pready),
    .s_apb_pslverr   (s_apb_pslverr),
    .cfg_det_l_commit(cfg_det_l_commit),
    .cfg_time_set    (cfg_time_set),
    .cfg_time_step   (cfg_time_step),
    .cfg_evt_wr      (cfg_evt_wr),
    .cfg_evt_cancel  (cfg_evt_cancel),
    .cfg_det_l       (cfg_det_l),
    .rg_rw_req_valid (rg_rw_req_valid),
    .sb_rw_req_ready (sb_rw_req_ready),
    .rg_rw_req_write (rg_rw_req_write),
    .rg_rw_req_addr  (rg_rw_req_addr),
    .rg_rw_req_wdata (rg_rw_req_wdata),
    .sb_ra_req_valid (sb_ra_req_valid),
    .rg_ra_rsp_valid (rg_ra_rsp_valid)
);
