// AXI master-side bridge: issue with original ID, byte-lane rebuild and response return
`include "abd_defines.vh"
module abd_axi_master (
    input  wire                           clk,
    input  wire                           rst_n,
    // AXI4 master, write address
    output wire [    `ABD_AXI_ID_W-1:0]   m_axi_awid,
    output wire [  `ABD_AXI_ADDR_W-1:0]   m_axi_awaddr,
    output wire [                  7:0]   m_axi_awlen,
    output wire [                  2:0]   m_axi_awsize,
    output wire [                  1:0]   m_axi_awburst,
    output wire                           m_axi_awlock,
    output wire [                  3:0]   m_axi_awcache,
    output wire [                  2:0]   m_axi_awprot,
    output wire [                  3:0]   m_axi_awqos,
    output wire [                  3:0]   m_axi_awregion,
    output wire                           m_axi_awvalid,
    input  wire                           m_axi_awready,
    // write data
    output wire [  `ABD_AXI_DATA_W-1:0]   m_axi_wdata,
    output wire [  `ABD_AXI_STRB_W-1:0]   m_axi_wstrb,
    output wire                           m_axi_wlast,
    output wire                           m_axi_wvalid,
    input  wire                           m_axi_wready,
    // write response
    input  wire [    `ABD_AXI_ID_W-1:0]   m_axi_bid,
    input  wire [                  1:0]   m_axi_bresp,
    input  wire                           m_axi_bvalid,
    output wire                           m_axi_bready,
    // read address
    output wire [    `ABD_AXI_ID_W-1:0]   m_axi_arid,
    output wire [  `ABD_AXI_ADDR_W-1:0]   m_axi_araddr,
    output wire [                  7:0]   m_axi_arlen,
    output wire [                  2:0]   m_axi_arsize,
    output wire [                  1:0]   m_axi_arburst,
    output wire                           m_axi_arlock,
    output wire [                  3:0]   m_axi_arcache,
    output wire [                  2:0]   m_axi_arprot,
    output wire [                  3:0]   m_axi_arqos,
    output wire [                  3:0]   m_axi_arregion,
    output wire                           m_axi_arvalid,
    input  wire                           m_axi_arready,
    // read data
    input  wire [    `ABD_AXI_ID_W-1:0]   m_axi_rid,
    input  wire [  `ABD_AXI_DATA_W-1:0]   m_axi_rdata,
    input  wire [                  1:0]   m_axi_rresp,
    input  wire                           m_axi_rlast,
    input  wire                           m_axi_rvalid,
    output wire                           m_axi_rready,
    // link state
    input  wire                           ls_link_up,
    input  wire                           ls_flush,
    // requests and write data from rxcheck
    input  wire                           rx_flit_valid,
    input  wire [     `ABD_SLOTS_W-1:0]   rx_flit_slots,
    input  wire [     `ABD_SLOTS*4-1:0]   rx_flit_types,
    // response stream to packer
    output wire [                  2:0]   am_rsp_count,
    output wire [     `ABD_WORD4_W-1:0]   am_rsp_slots,
    output wire [                  3:0]   am_rsp_rdata,
    input  wire [                  2:0]   pk_rsp_take,
    // AW queue, AR queue and W buffer credits
    output wire [3*`ABD_CR_FREE_W-1:0]    am_rcv_free,
    output wire [     3*`ABD_CR_W-1:0]    am_rcv_used
);

  assign m_axi_awid     = {`ABD_AXI_ID_W{1'b0}};
  assign m_axi_awaddr   = {`ABD_AXI_ADDR_W{1'b0}};
  assign m_axi_awlen    = 8'd0;
  assign m_axi_awsize   = 3'd0;
  assign m_axi_awburst  = 2'd0;
  assign m_axi_awlock   = 1'b0;
  assign m_axi_awcache  = 4'd0;
  assign m_axi_awprot   = 3'd0;
  assign m_axi_awqos    = 4'd0;
  assign m_axi_awregion = 4'd0;
  assign m_axi_awvalid  = 1'b0;
  assign m_axi_wdata    = {`ABD_AXI_DATA_W{1'b0}};
  assign m_axi_wstrb    = {`ABD_AXI_STRB_W{1'b0}};
  assign m_axi_wlast    = 1'b0;
  assign m_axi_wvalid   = 1'b0;
  assign m_axi_bready   = 1'b0;
  assign m_axi_arid     = {`ABD_AXI_ID_W{1'b0}};
  assign m_axi_araddr   = {`ABD_AXI_ADDR_W{1'b0}};
  assign m_axi_arlen    = 8'd0;
  assign m_axi_arsize   = 3'd0;
  assign m_axi_arburst  = 2'd0;
  assign m_axi_arlock   = 1'b0;
  assign m_axi_arcache  = 4'd0;
  assign m_axi_arprot   = 3'd0;
  assign m_axi_arqos    = 4'd0;
  assign m_axi_arregion = 4'd0;
  assign m_axi_arvalid  = 1'b0;
  assign m_axi_rready   = 1'b0;
  assign am_rsp_count   = 3'd0;
  assign am_rsp_slots   = {`ABD_WORD4_W{1'b0}};
  assign am_rsp_rdata   = 4'd0;
  assign am_rcv_free    = {(3 * `ABD_CR_FREE_W) {1'b0}};
  assign am_rcv_used    = {(3 * `ABD_CR_W) {1'b0}};

endmodule
