// AXI slave-side bridge: tags, ID remap, W store-and-forward, read reorder and error responses
`include "abd_defines.vh"
module abd_axi_slave (
    input  wire                           clk,
    input  wire                           rst_n,
    // AXI4 slave, write address
    input  wire [    `ABD_AXI_ID_W-1:0]   s_axi_awid,
    input  wire [  `ABD_AXI_ADDR_W-1:0]   s_axi_awaddr,
    input  wire [                  7:0]   s_axi_awlen,
    input  wire [                  2:0]   s_axi_awsize,
    input  wire [                  1:0]   s_axi_awburst,
    input  wire                           s_axi_awlock,
    input  wire [                  3:0]   s_axi_awcache,
    input  wire [                  2:0]   s_axi_awprot,
    input  wire [                  3:0]   s_axi_awqos,
    input  wire [                  3:0]   s_axi_awregion,
    input  wire                           s_axi_awvalid,
    output wire                           s_axi_awready,
    // write data
    input  wire [  `ABD_AXI_DATA_W-1:0]   s_axi_wdata,
    input  wire [  `ABD_AXI_STRB_W-1:0]   s_axi_wstrb,
    input  wire                           s_axi_wlast,
    input  wire                           s_axi_wvalid,
    output wire                           s_axi_wready,
    // write response
    output wire [    `ABD_AXI_ID_W-1:0]   s_axi_bid,
    output wire [                  1:0]   s_axi_bresp,
    output wire                           s_axi_bvalid,
    input  wire                           s_axi_bready,
    // read address
    input  wire [    `ABD_AXI_ID_W-1:0]   s_axi_arid,
    input  wire [  `ABD_AXI_ADDR_W-1:0]   s_axi_araddr,
    input  wire [                  7:0]   s_axi_arlen,
    input  wire [                  2:0]   s_axi_arsize,
    input  wire [                  1:0]   s_axi_arburst,
    input  wire                           s_axi_arlock,
    input  wire [                  3:0]   s_axi_arcache,
    input  wire [                  2:0]   s_axi_arprot,
    input  wire [                  3:0]   s_axi_arqos,
    input  wire [                  3:0]   s_axi_arregion,
    input  wire                           s_axi_arvalid,
    output wire                           s_axi_arready,
    // read data
    output wire [    `ABD_AXI_ID_W-1:0]   s_axi_rid,
    output wire [  `ABD_AXI_DATA_W-1:0]   s_axi_rdata,
    output wire [                  1:0]   s_axi_rresp,
    output wire                           s_axi_rlast,
    output wire                           s_axi_rvalid,
    input  wire                           s_axi_rready,
    // link state
    input  wire                           ls_link_up,
    input  wire                           ls_failed,
    input  wire                           ls_retrain,
    input  wire                           ls_flush,
    // requests to packer
    output wire                           as_aw_valid,
    output wire [      `ABD_SLOT_W-1:0]   as_aw_slot,
    input  wire                           pk_aw_ready,
    output wire                           as_ar_valid,
    output wire [      `ABD_SLOT_W-1:0]   as_ar_slot,
    input  wire                           pk_ar_ready,
    output wire [                  2:0]   as_w_count,
    output wire [     `ABD_WORD4_W-1:0]   as_w_slots,
    output wire [                  3:0]   as_w_strobe,
    input  wire [                  2:0]   pk_w_take,
    // responses from rxcheck
    input  wire                           rx_flit_valid,
    input  wire [     `ABD_SLOTS_W-1:0]   rx_flit_slots,
    input  wire [     `ABD_SLOTS*4-1:0]   rx_flit_types,
    // response staging credits
    output wire [ `ABD_CR_FREE_W-1:0]     as_rcv_free,
    output wire [      `ABD_CR_W-1:0]     as_rcv_used
);

  assign s_axi_awready = 1'b0;
  assign s_axi_wready  = 1'b0;
  assign s_axi_bid     = {`ABD_AXI_ID_W{1'b0}};
  assign s_axi_bresp   = 2'b00;
  assign s_axi_bvalid  = 1'b0;
  assign s_axi_arready = 1'b0;
  assign s_axi_rid     = {`ABD_AXI_ID_W{1'b0}};
  assign s_axi_rdata   = {`ABD_AXI_DATA_W{1'b0}};
  assign s_axi_rresp   = 2'b00;
  assign s_axi_rlast   = 1'b0;
  assign s_axi_rvalid  = 1'b0;
  assign as_aw_valid   = 1'b0;
  assign as_aw_slot    = {`ABD_SLOT_W{1'b0}};
  assign as_ar_valid   = 1'b0;
  assign as_ar_slot    = {`ABD_SLOT_W{1'b0}};
  assign as_w_count    = 3'd0;
  assign as_w_slots    = {`ABD_WORD4_W{1'b0}};
  assign as_w_strobe   = 4'd0;
  assign as_rcv_free   = {`ABD_CR_FREE_W{1'b0}};
  assign as_rcv_used   = {`ABD_CR_W{1'b0}};

endmodule
