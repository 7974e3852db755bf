// Link management: ltsm and sideband channel
`include "abd_defines.vh"
module abd_link (
    input  wire                          clk,
    input  wire                          rst_n,
    // sideband pins
    output wire                          sb_tx,
    input  wire                          sb_rx,
    // configuration
    input  wire [                   7:0] cfg_sb_bit_time,
    input  wire                          cfg_retrain_req,
    // lane transmit control
    output wire [                   1:0] ls_tx_mode,
    output wire [      `ABD_LANES-1:0]   ls_tx_map,
    output wire                          ls_tx_reverse,
    output wire                          ls_tx_width8,
    // lane receive control
    output wire [                   1:0] ls_rx_mode,
    output wire [      `ABD_LANES-1:0]   ls_rx_map,
    output wire                          ls_rx_reverse,
    output wire                          ls_rx_width8,
    output wire                          ls_test_clear,
    // lane status
    input  wire [ `ABD_LANES*16-1:0]     lr_test_err,
    input  wire                          dk_aligned,
    input  wire [      `ABD_LANES-1:0]   dk_lane_seen,
    input  wire [  `ABD_LANES*5-1:0]     dk_lane_id,
    input  wire [      `ABD_LANES-1:0]   dk_lane_failed,
    // flit layer control
    output wire                          ls_active,
    output wire                          ls_link_up,
    output wire                          ls_link_init,
    output wire                          ls_flush,
    output wire                          ls_failed,
    output wire                          ls_retrain,
    input  wire                          rp_retrain_req,
    // remote register window, local requests to the far die
    input  wire                          rg_rw_req_valid,
    output wire                          sb_rw_req_ready,
    input  wire                          rg_rw_req_write,
    input  wire [     `ABD_APB_AW-1:0]   rg_rw_req_addr,
    input  wire [     `ABD_APB_DW-1:0]   rg_rw_req_wdata,
    output wire                          sb_rw_rsp_valid,
    output wire [     `ABD_APB_DW-1:0]   sb_rw_rsp_rdata,
    output wire                          sb_rw_rsp_err,
    // register access requested by the far die
    output wire                          sb_ra_req_valid,
    output wire                          sb_ra_req_write,
    output wire [     `ABD_APB_AW-1:0]   sb_ra_req_addr,
    output wire [     `ABD_APB_DW-1:0]   sb_ra_req_wdata,
    input  wire                          rg_ra_rsp_valid,
    input  wire [     `ABD_APB_DW-1:0]   rg_ra_rsp_rdata,
    input  wire                          rg_ra_rsp_err,
    // status and events
    output wire [                   3:0] ls_state,
    output wire                          ev_retrain,
    output wire                          ev_repair,
    output wire                          ev_train_fail,
    output wire                          ev_sb_err
);

  assign sb_tx           = 1'b1;
  assign ls_tx_mode      = `ABD_LMODE_OFF;
  assign ls_tx_map       = {`ABD_LANES{1'b0}};
  assign ls_tx_reverse   = 1'b0;
  assign ls_tx_width8    = 1'b0;
  assign ls_rx_mode      = `ABD_LMODE_OFF;
  assign ls_rx_map       = {`ABD_LANES{1'b0}};
  assign ls_rx_reverse   = 1'b0;
  assign ls_rx_width8    = 1'b0;
  assign ls_test_clear   = 1'b0;
  assign ls_active       = 1'b0;
  assign ls_link_up      = 1'b0;
  assign ls_link_init    = 1'b0;
  assign ls_flush        = 1'b0;
  assign ls_failed       = 1'b0;
  assign ls_retrain      = 1'b0;
  assign sb_rw_req_ready = 1'b0;
  assign sb_rw_rsp_valid = 1'b0;
  assign sb_rw_rsp_rdata = {`ABD_APB_DW{1'b0}};
  assign sb_rw_rsp_err   = 1'b0;
  assign sb_ra_req_valid = 1'b0;
  assign sb_ra_req_write = 1'b0;
  assign sb_ra_req_addr  = {`ABD_APB_AW{1'b0}};
  assign sb_ra_req_wdata = {`ABD_APB_DW{1'b0}};
  assign ls_state        = `ABD_LS_RESET;
  assign ev_retrain      = 1'b0;
  assign ev_repair       = 1'b0;
  assign ev_train_fail   = 1'b0;
  assign ev_sb_err       = 1'b0;

endmodule
