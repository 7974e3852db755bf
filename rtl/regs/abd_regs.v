// Registers: APB slave, configuration, status, statistics and interrupts
`include "abd_defines.vh"
module abd_regs (
    input  wire                         clk,
    input  wire                         rst_n,
    // APB4 slave
    input  wire                         s_apb_psel,
    input  wire                         s_apb_penable,
    input  wire                         s_apb_pwrite,
    input  wire [    `ABD_APB_AW-1:0]   s_apb_paddr,
    input  wire [    `ABD_APB_DW-1:0]   s_apb_pwdata,
    input  wire [                3:0]   s_apb_pstrb,
    input  wire [                2:0]   s_apb_pprot,
    output wire                         s_apb_pready,
    output wire [    `ABD_APB_DW-1:0]   s_apb_prdata,
    output wire                         s_apb_pslverr,
    output wire                         irq,
    // configuration
    output wire                         cfg_time_master,
    output wire                         cfg_retrain_req,
    output wire [                7:0]   cfg_det_l,
    output wire                         cfg_det_l_commit,
    output wire [               27:0]   cfg_arb_weight,
    output wire [               15:0]   cfg_marker_period,
    output wire [                7:0]   cfg_sb_bit_time,
    output wire [               15:0]   cfg_replay_timeout,
    output wire [                7:0]   cfg_replay_limit,
    output wire [               15:0]   cfg_sync_interval,
    output wire [                7:0]   cfg_servo_gain,
    output wire [               31:0]   cfg_servo_step,
    output wire [                3:0]   cfg_lane_fail_limit,
    output wire [               31:0]   cfg_time_inc,
    output wire                         cfg_time_set,
    output wire                         cfg_time_step,
    output wire [    `ABD_TIME_W-1:0]   cfg_time_value,
    output wire                         cfg_evt_wr,
    output wire [                2:0]   cfg_evt_idx,
    output wire [    `ABD_TIME_W-1:0]   cfg_evt_time,
    output wire                         cfg_evt_cancel,
    // status
    input  wire [                3:0]   ls_state,
    input  wire [     `ABD_LANES-1:0]   ls_tx_map,
    input  wire                         ls_tx_reverse,
    input  wire                         ls_tx_width8,
    input  wire [     `ABD_LANES-1:0]   ls_rx_map,
    input  wire                         ls_rx_reverse,
    input  wire                         ls_rx_width8,
    input  wire                         ls_link_up,
    input  wire                         ls_failed,
    input  wire [`ABD_LANES*16-1:0]     lr_test_err,
    input  wire                         tm_locked,
    input  wire [    `ABD_TIME_W-1:0]   tm_time,
    input  wire [               31:0]   tm_offset,
    input  wire [     `ABD_EVENTS-1:0]  st_evt_pending,
    input  wire [                7:0]   st_det_l_active,
    input  wire [               15:0]   st_det_slack_min,
    // event pulses for the statistics counters
    input  wire                         ev_crc_err,
    input  wire                         ev_nak_sent,
    input  wire                         ev_replay,
    input  wire                         ev_timeout,
    input  wire                         ev_retrain,
    input  wire                         ev_repair,
    input  wire                         ev_sb_err,
    input  wire                         ev_det_late,
    input  wire                         ev_flit_sent,
    input  wire [                3:0]   ev_payload_slots,
    input  wire                         ev_marker_err,
    input  wire                         ev_train_fail,
    // remote window to the far die
    output wire                         rg_rw_req_valid,
    input  wire                         sb_rw_req_ready,
    output wire                         rg_rw_req_write,
    output wire [    `ABD_APB_AW-1:0]   rg_rw_req_addr,
    output wire [    `ABD_APB_DW-1:0]   rg_rw_req_wdata,
    input  wire                         sb_rw_rsp_valid,
    input  wire [    `ABD_APB_DW-1:0]   sb_rw_rsp_rdata,
    input  wire                         sb_rw_rsp_err,
    // register access by the far die
    input  wire                         sb_ra_req_valid,
    input  wire                         sb_ra_req_write,
    input  wire [    `ABD_APB_AW-1:0]   sb_ra_req_addr,
    input  wire [    `ABD_APB_DW-1:0]   sb_ra_req_wdata,
    output wire                         rg_ra_rsp_valid,
    output wire [    `ABD_APB_DW-1:0]   rg_ra_rsp_rdata,
    output wire                         rg_ra_rsp_err
);

  assign s_apb_pready       = 1'b1;
  assign s_apb_prdata       = {`ABD_APB_DW{1'b0}};
  assign s_apb_pslverr      = 1'b0;
  assign irq                = 1'b0;
  assign cfg_time_master    = 1'b0;
  assign cfg_retrain_req    = 1'b0;
  assign cfg_det_l          = `ABD_DET_L_DEF;
  assign cfg_det_l_commit   = 1'b0;
  assign cfg_arb_weight     = {7{4'd1}};
  assign cfg_marker_period  = `ABD_MARKER_PERIOD_DEF;
  assign cfg_sb_bit_time    = 8'd4;
  assign cfg_replay_timeout = 16'd256;
  assign cfg_replay_limit   = 8'd8;
  assign cfg_sync_interval  = 16'd256;
  assign cfg_servo_gain     = 8'h42;
  assign cfg_servo_step     = 32'd0;
  assign cfg_lane_fail_limit = 4'd3;
  assign cfg_time_inc       = `ABD_TIME_INC_DEF;
  assign cfg_time_set       = 1'b0;
  assign cfg_time_step      = 1'b0;
  assign cfg_time_value     = {`ABD_TIME_W{1'b0}};
  assign cfg_evt_wr         = 1'b0;
  assign cfg_evt_idx        = 3'd0;
  assign cfg_evt_time       = {`ABD_TIME_W{1'b0}};
  assign cfg_evt_cancel     = 1'b0;
  assign rg_rw_req_valid    = 1'b0;
  assign rg_rw_req_write    = 1'b0;
  assign rg_rw_req_addr     = {`ABD_APB_AW{1'b0}};
  assign rg_rw_req_wdata    = {`ABD_APB_DW{1'b0}};
  assign rg_ra_rsp_valid    = 1'b0;
  assign rg_ra_rsp_rdata    = {`ABD_APB_DW{1'b0}};
  assign rg_ra_rsp_err      = 1'b0;

endmodule
