// Packer: weighted arbitration and slot packing into flits
`include "abd_defines.vh"
module abd_packer (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire                                  ls_active,
    input  wire                                  ls_link_init,
    input  wire                                  ls_flush,
    input  wire [                          27:0] cfg_arb_weight,
    // AW and AR messages from the slave-side bridge
    input  wire                                  as_aw_valid,
    input  wire [               `ABD_SLOT_W-1:0] as_aw_slot,
    output wire                                  pk_aw_ready,
    input  wire                                  as_ar_valid,
    input  wire [               `ABD_SLOT_W-1:0] as_ar_slot,
    output wire                                  pk_ar_ready,
    // W data and strobe slots
    input  wire [                           2:0] as_w_count,
    input  wire [             `ABD_WORD4_W-1:0]  as_w_slots,
    input  wire [                           3:0] as_w_strobe,
    output wire [                           2:0] pk_w_take,
    // response stream from the master-side bridge
    input  wire [                           2:0] am_rsp_count,
    input  wire [             `ABD_WORD4_W-1:0]  am_rsp_slots,
    input  wire [                           3:0] am_rsp_rdata,
    output wire [                           2:0] pk_rsp_take,
    // stream classes
    input  wire [        `ABD_STREAMS*3-1:0]     st_tx_count,
    input  wire [`ABD_STREAMS*`ABD_WORD4_W-1:0]  st_tx_slots,
    output wire [        `ABD_STREAMS*3-1:0]     pk_st_take,
    // deterministic message for slot 14
    input  wire                                  dt_valid,
    input  wire [                `ABD_DET_W-1:0] dt_msg,
    input  wire [             `ABD_LAUNCH_W-1:0] dt_launch,
    input  wire [           `ABD_DEADLINE_W-1:0] dt_deadline,
    output wire                                  pk_dt_ready,
    // time flit request
    input  wire                                  tm_tx_req,
    input  wire [       `ABD_TIME_PAYLOAD_W-1:0] tm_tx_payload,
    output wire                                  pk_tm_ack,
    // send credits
    input  wire [  `ABD_CC_NUM*`ABD_CR_W-1:0]    cr_avail,
    output wire                                  pk_cr_use_valid,
    output wire [`ABD_CC_NUM*`ABD_CR_USE_W-1:0]  pk_cr_use,
    // credit return for the header
    input  wire                                  cr_ret_valid,
    input  wire [                           2:0] cr_ret_class,
    input  wire [                           4:0] cr_ret_count,
    output wire                                  pk_cr_ret_take,
    // flits to replay
    output wire                                  pk_flit_valid,
    output wire [                           1:0] pk_flit_kind,
    output wire [            `ABD_CONTENT_W-1:0] pk_flit_data,
    output wire [           `ABD_DEADLINE_W-1:0] pk_flit_deadline,
    input  wire                                  rp_flit_ready,
    input  wire                                  rp_full,
    // payload slots in each flit handed over
    output wire [                           3:0] ev_payload_slots
);

  assign pk_aw_ready      = 1'b0;
  assign pk_ar_ready      = 1'b0;
  assign pk_w_take        = 3'd0;
  assign pk_rsp_take      = 3'd0;
  assign pk_st_take       = {(`ABD_STREAMS * 3) {1'b0}};
  assign pk_dt_ready      = 1'b0;
  assign pk_tm_ack        = 1'b0;
  assign pk_cr_use_valid  = 1'b0;
  assign pk_cr_use        = {(`ABD_CC_NUM * `ABD_CR_USE_W) {1'b0}};
  assign pk_cr_ret_take   = 1'b0;
  assign pk_flit_valid    = 1'b0;
  assign pk_flit_kind     = `ABD_KIND_NULL;
  assign pk_flit_data     = {`ABD_CONTENT_W{1'b0}};
  assign pk_flit_deadline = {`ABD_DEADLINE_W{1'b0}};
  assign ev_payload_slots = 4'd0;

endmodule
