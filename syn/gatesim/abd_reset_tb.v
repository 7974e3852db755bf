// Gate-level reset check of the synthesized adapter
//
// Every flop and macro starts at X. We hold reset for RESET_CYCLES with the
// inputs idle and then require every control output to be 0 or 1 in each of
// the CHECK_CYCLES that follow.
`timescale 1ns / 1ps
`include "abd_defines.vh"
module abd_reset_tb;

  localparam integer RESET_CYCLES = 16;
  localparam integer CHECK_CYCLES = 200;

  reg                                   clk = 1'b0;
  reg                                   rst_n = 1'b0;

  wire [                `ABD_PHY_W-1:0] phy_tx_data;
  wire                                  sb_tx;
  wire                                  s_axi_awready;
  wire                                  s_axi_wready;
  wire [             `ABD_AXI_ID_W-1:0] s_axi_bid;
  wire [                           1:0] s_axi_bresp;
  wire                                  s_axi_bvalid;
  wire                                  s_axi_arready;
  wire [             `ABD_AXI_ID_W-1:0] s_axi_rid;
  wire [           `ABD_AXI_DATA_W-1:0] s_axi_rdata;
  wire [                           1:0] s_axi_rresp;
  wire                                  s_axi_rlast;
  wire                                  s_axi_rvalid;
  wire [             `ABD_AXI_ID_W-1:0] m_axi_awid;
  wire [           `ABD_AXI_ADDR_W-1:0] m_axi_awaddr;
  wire [                           7:0] m_axi_awlen;
  wire [                           2:0] m_axi_awsize;
  wire [                           1:0] m_axi_awburst;
  wire                                  m_axi_awlock;
  wire [                           3:0] m_axi_awcache;
  wire [                           2:0] m_axi_awprot;
  wire [                           3:0] m_axi_awqos;
  wire [                           3:0] m_axi_awregion;
  wire                                  m_axi_awvalid;
  wire [           `ABD_AXI_DATA_W-1:0] m_axi_wdata;
  wire [           `ABD_AXI_STRB_W-1:0] m_axi_wstrb;
  wire                                  m_axi_wlast;
  wire                                  m_axi_wvalid;
  wire                                  m_axi_bready;
  wire [             `ABD_AXI_ID_W-1:0] m_axi_arid;
  wire [           `ABD_AXI_ADDR_W-1:0] m_axi_araddr;
  wire [                           7:0] m_axi_arlen;
  wire [                           2:0] m_axi_arsize;
  wire [                           1:0] m_axi_arburst;
  wire                                  m_axi_arlock;
  wire [                           3:0] m_axi_arcache;
  wire [                           2:0] m_axi_arprot;
  wire [                           3:0] m_axi_arqos;
  wire [                           3:0] m_axi_arregion;
  wire                                  m_axi_arvalid;
  wire                                  m_axi_rready;
  wire [              `ABD_STREAMS-1:0] s_stream_ready;
  wire [              `ABD_STREAMS-1:0] m_stream_valid;
  wire [`ABD_STREAMS*`ABD_STREAM_W-1:0] m_stream_data;
  wire                                  s_det_ready;
  wire                                  m_det_valid;
  wire [                `ABD_DET_W-1:0] m_det_data;
  wire                                  m_det_late;
  wire [               `ABD_TIME_W-1:0] tp_time;
  wire                                  tp_locked;
  wire                                  tp_sched_ready;
  wire [               `ABD_EVENTS-1:0] tp_event;
  wire                                  s_apb_pready;
  wire [               `ABD_APB_DW-1:0] s_apb_prdata;
  wire                                  s_apb_pslverr;
  wire                                  irq;

  abd_top u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .phy_tx_data   (phy_tx_data),
      .phy_tx_ready  (1'b1),
      .phy_rx_data   ({`ABD_PHY_W{1'b0}}),
      .phy_rx_valid  (1'b0),
      .sb_tx         (sb_tx),
      .sb_rx         (1'b1),
      .s_axi_awid    ({`ABD_AXI_ID_W{1'b0}}),
      .s_axi_awaddr  ({`ABD_AXI_ADDR_W{1'b0}}),
      .s_axi_awlen   (8'd0),
      .s_axi_awsize  (3'd0),
      .s_axi_awburst (2'd0),
      .s_axi_awlock  (1'b0),
      .s_axi_awcache (4'd0),
      .s_axi_awprot  (3'd0),
      .s_axi_awqos   (4'd0),
      .s_axi_awregion(4'd0),
      .s_axi_awvalid (1'b0),
      .s_axi_awready (s_axi_awready),
      .s_axi_wdata   ({`ABD_AXI_DATA_W{1'b0}}),
      .s_axi_wstrb   ({`ABD_AXI_STRB_W{1'b0}}),
      .s_axi_wlast   (1'b0),
      .s_axi_wvalid  (1'b0),
      .s_axi_wready  (s_axi_wready),
      .s_axi_bid     (s_axi_bid),
      .s_axi_bresp   (s_axi_bresp),
      .s_axi_bvalid  (s_axi_bvalid),
      .s_axi_bready  (1'b1),
      .s_axi_arid    ({`ABD_AXI_ID_W{1'b0}}),
      .s_axi_araddr  ({`ABD_AXI_ADDR_W{1'b0}}),
      .s_axi_arlen   (8'd0),
      .s_axi_arsize  (3'd0),
      .s_axi_arburst (2'd0),
      .s_axi_arlock  (1'b0),
      .s_axi_arcache (4'd0),
      .s_axi_arprot  (3'd0),
      .s_axi_arqos   (4'd0),
      .s_axi_arregion(4'd0),
      .s_axi_arvalid (1'b0),
      .s_axi_arready (s_axi_arready),
      .s_axi_rid     (s_axi_rid),
      .s_axi_rdata   (s_axi_rdata),
      .s_axi_rresp   (s_axi_rresp),
      .s_axi_rlast   (s_axi_rlast),
      .s_axi_rvalid  (s_axi_rvalid),
      .s_axi_rready  (1'b1),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awlock  (m_axi_awlock),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awqos   (m_axi_awqos),
      .m_axi_awregion(m_axi_awregion),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (1'b1),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (1'b1),
      .m_axi_bid     ({`ABD_AXI_ID_W{1'b0}}),
      .m_axi_bresp   (2'd0),
      .m_axi_bvalid  (1'b0),
      .m_axi_bready  (m_axi_bready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arlock  (m_axi_arlock),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_arqos   (m_axi_arqos),
      .m_axi_arregion(m_axi_arregion),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (1'b1),
      .m_axi_rid     ({`ABD_AXI_ID_W{1'b0}}),
      .m_axi_rdata   ({`ABD_AXI_DATA_W{1'b0}}),
      .m_axi_rresp   (2'd0),
      .m_axi_rlast   (1'b0),
      .m_axi_rvalid  (1'b0),
      .m_axi_rready  (m_axi_rready),
      .s_stream_valid({`ABD_STREAMS{1'b0}}),
      .s_stream_ready(s_stream_ready),
      .s_stream_data ({(`ABD_STREAMS * `ABD_STREAM_W) {1'b0}}),
      .m_stream_valid(m_stream_valid),
      .m_stream_ready({`ABD_STREAMS{1'b1}}),
      .m_stream_data (m_stream_data),
      .s_det_valid   (1'b0),
      .s_det_ready   (s_det_ready),
      .s_det_data    ({`ABD_DET_W{1'b0}}),
      .m_det_valid   (m_det_valid),
      .m_det_data    (m_det_data),
      .m_det_late    (m_det_late),
      .tp_time       (tp_time),
      .tp_locked     (tp_locked),
      .tp_sched_valid(1'b0),
      .tp_sched_ready(tp_sched_ready),
      .tp_sched_idx  (3'd0),
      .tp_sched_time ({`ABD_TIME_W{1'b0}}),
      .tp_event      (tp_event),
      .s_apb_psel    (1'b0),
      .s_apb_penable (1'b0),
      .s_apb_pwrite  (1'b0),
      .s_apb_paddr   ({`ABD_APB_AW{1'b0}}),
      .s_apb_pwdata  ({`ABD_APB_DW{1'b0}}),
      .s_apb_pstrb   (4'd0),
      .s_apb_pprot   (3'd0),
      .s_apb_pready  (s_apb_pready),
      .s_apb_prdata  (s_apb_prdata),
      .s_apb_pslverr (s_apb_pslverr),
      .irq           (irq)
  );

  always #1.5 clk = ~clk;

  // Unknown control outputs, counted once per output
  integer cycle;
  integer failures;
  reg [31:0] seen;

  task check;
    input [8*16-1:0] name;
    input integer index;
    input known;
    begin
      if (!known && !seen[index]) begin
        $display("gatesim reset: %0s unknown %0d cycles after reset", name, cycle);
        seen[index] = 1'b1;
        failures = failures + 1;
      end
    end
  endtask

  initial begin
    failures = 0;
    seen = 32'd0;
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check("phy_tx_data", 0, ^phy_tx_data !== 1'bx);
      check("sb_tx", 1, ^sb_tx !== 1'bx);
      check("s_axi_awready", 2, ^s_axi_awready !== 1'bx);
      check("s_axi_wready", 3, ^s_axi_wready !== 1'bx);
      check("s_axi_bvalid", 4, ^s_axi_bvalid !== 1'bx);
      check("s_axi_arready", 5, ^s_axi_arready !== 1'bx);
      check("s_axi_rvalid", 6, ^s_axi_rvalid !== 1'bx);
      check("m_axi_awvalid", 7, ^m_axi_awvalid !== 1'bx);
      check("m_axi_wvalid", 8, ^m_axi_wvalid !== 1'bx);
      check("m_axi_bready", 9, ^m_axi_bready !== 1'bx);
      check("m_axi_arvalid", 10, ^m_axi_arvalid !== 1'bx);
      check("m_axi_rready", 11, ^m_axi_rready !== 1'bx);
      check("s_stream_ready", 12, ^s_stream_ready !== 1'bx);
      check("m_stream_valid", 13, ^m_stream_valid !== 1'bx);
      check("s_det_ready", 14, ^s_det_ready !== 1'bx);
      check("m_det_valid", 15, ^m_det_valid !== 1'bx);
      check("m_det_late", 16, ^m_det_late !== 1'bx);
      check("tp_locked", 17, ^tp_locked !== 1'bx);
      check("tp_sched_ready", 18, ^tp_sched_ready !== 1'bx);
      check("tp_event", 19, ^tp_event !== 1'bx);
      check("s_apb_pready", 20, ^s_apb_pready !== 1'bx);
      check("s_apb_pslverr", 21, ^s_apb_pslverr !== 1'bx);
      check("irq", 22, ^irq !== 1'bx);
      check("tp_time", 23, ^tp_time !== 1'bx);
    end
    if (failures == 0) begin
      $display("gatesim reset: PASS, %0d control outputs known for %0d cycles", 24, CHECK_CYCLES);
    end else begin
      $display("gatesim reset: FAIL, %0d control outputs unknown", failures);
    end
    $finish;
  end

endmodule
