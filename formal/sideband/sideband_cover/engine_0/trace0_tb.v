`ifndef VERILATOR
module testbench;
  reg [4095:0] vcdfile;
  reg clock;
`else
module testbench(input clock, output reg genclock);
  initial genclock = 1;
`endif
  reg genclock = 1;
  reg [31:0] cycle = 0;
  reg [0:0] PI_lt_req_valid;
  reg [0:0] PI_rst_n;
  reg [0:0] PI_far_open;
  reg [0:0] PI_lt_restart;
  reg [0:0] PI_lt_open;
  reg [0:0] PI_lt_rsp_valid;
  reg [0:0] PI_far_enter_sbinit;
  wire [0:0] PI_clk = clock;
  reg [63:0] PI_lt_rsp_msg;
  reg [0:0] PI_far_handle_ours;
  reg [63:0] PI_lt_req_msg;
  reg [0:0] PI_far_new;
  reg [0:0] PI_send_current;
  reg [0:0] PI_rg_rw_req_valid;
  reg [0:0] PI_rg_ra_rsp_valid;
  abd_sideband_fv UUT (
    .lt_req_valid(PI_lt_req_valid),
    .rst_n(PI_rst_n),
    .far_open(PI_far_open),
    .lt_restart(PI_lt_restart),
    .lt_open(PI_lt_open),
    .lt_rsp_valid(PI_lt_rsp_valid),
    .far_enter_sbinit(PI_far_enter_sbinit),
    .clk(PI_clk),
    .lt_rsp_msg(PI_lt_rsp_msg),
    .far_handle_ours(PI_far_handle_ours),
    .lt_req_msg(PI_lt_req_msg),
    .far_new(PI_far_new),
    .send_current(PI_send_current),
    .rg_rw_req_valid(PI_rg_rw_req_valid),
    .rg_ra_rsp_valid(PI_rg_ra_rsp_valid)
  );
`ifndef VERILATOR
  initial begin
    if ($value$plusargs("vcd=%s", vcdfile)) begin
      $dumpfile(vcdfile);
      $dumpvars(0, testbench);
    end
    #5 clock = 0;
    while (genclock) begin
      #5 clock = 0;
      #5 clock = 1;
    end
  end
`endif
  initial begin
`ifndef VERILATOR
    #1;
`endif
    UUT.access_open = 1'b0;
    UUT.current_sent = 1'b0;
    UUT.current_tag = 1'b0;
    UUT.far_in_sbinit = 1'b0;
    UUT.far_sbinit_seen = 1'b0;
    UUT.init = 1'b1;
    UUT.last_stale = 1'b0;
    UUT.last_tag = 1'b1;
    UUT.last_valid = 1'b0;
    UUT.ours_handled = 1'b0;
    UUT.ours_pending = 1'b0;
    UUT.ran_before = 1'b0;
    UUT.restarted = 1'b0;
    UUT.rx_valid_q = 1'b0;
    UUT.tx_busy = 1'b0;
    UUT.u_sb.bit_time_reg = 8'b00000000;
    UUT.u_sb.inflight_reg = 4'b0100;
    UUT.u_sb.ra_valid_reg = 1'b0;
    UUT.u_sb.rq_busy_reg = 1'b0;
    UUT.u_sb.rq_queued_reg = 1'b0;
    UUT.u_sb.rq_sent_reg = 1'b0;
    UUT.u_sb.rq_tag_reg = 1'b1;
    UUT.u_sb.rq_timer_reg = 9'b000000000;
    UUT.u_sb.rq_tries_reg = 3'b000;
    UUT.u_sb.rs_pending_reg = 1'b0;
    UUT.u_sb.rs_queued_reg = 1'b0;
    UUT.u_sb.rs_store_valid_reg = 1'b0;
    UUT.u_sb.rs_tag_reg = 1'b1;
    UUT.u_sb.tick_count_reg = 8'b00000000;
    UUT.u_sb.tick_reg = 1'b0;

    // state 0
    PI_lt_req_valid = 1'b0;
    PI_rst_n = 1'b0;
    PI_far_open = 1'b0;
    PI_lt_restart = 1'b0;
    PI_lt_open = 1'b0;
    PI_lt_rsp_valid = 1'b0;
    PI_far_enter_sbinit = 1'b0;
    PI_lt_rsp_msg = 64'b0000000000000000000000000000000000000000000000000000000000000000;
    PI_far_handle_ours = 1'b0;
    PI_lt_req_msg = 64'b0000000000000000000000000000000000000000000000000000000000000000;
    PI_far_new = 1'b0;
    PI_send_current = 1'b0;
    PI_rg_rw_req_valid = 1'b0;
    PI_rg_ra_rsp_valid = 1'b0;
  end
  always @(posedge clock) begin
    // state 1
    if (cycle == 0) begin
      PI_lt_req_valid <= 1'b0;
      PI_rst_n <= 1'b1;
      PI_far_open <= 1'b0;
      PI_lt_restart <= 1'b0;
      PI_lt_open <= 1'b0;
      PI_lt_rsp_valid <= 1'b0;
      PI_far_enter_sbinit <= 1'b0;
      PI_lt_rsp_msg <= 64'b0000000000000000000000000000000000000000000000000000000000000000;
      PI_far_handle_ours <= 1'b1;
      PI_lt_req_msg <= 64'b0000000000000000000000000000000000000000000000000000000000000000;
      PI_far_new <= 1'b0;
      PI_send_current <= 1'b0;
      PI_rg_rw_req_valid <= 1'b0;
      PI_rg_ra_rsp_valid <= 1'b0;
    end

    // state 2
    if (cycle == 1) begin
      PI_lt_req_valid <= 1'b0;
      PI_rst_n <= 1'b1;
      PI_far_open <= 1'b1;
      PI_lt_restart <= 1'b0;
      PI_lt_open <= 1'b1;
      PI_lt_rsp_valid <= 1'b0;
      PI_far_enter_sbinit <= 1'b0;
      PI_lt_rsp_msg <= 64'b0000000000000000000000000000000000000000000000000000000000000000;
      PI_far_handle_ours <= 1'b0;
      PI_lt_req_msg <= 64'b0000000000000000000000000000000000000000000000000000000000000000;
      PI_far_new <= 1'b0;
      PI_send_current <= 1'b0;
      PI_rg_rw_req_valid <= 1'b0;
      PI_rg_ra_rsp_valid <= 1'b0;
    end

    // state 3
    if (cycle == 2) begin
      PI_lt_req_valid <= 1'b0;
      PI_rst_n <= 1'b1;
      PI_far_open <= 1'b0;
      PI_lt_restart <= 1'b0;
      PI_lt_open <= 1'b1;
      PI_lt_rsp_valid <= 1'b0;
      PI_far_enter_sbinit <= 1'b0;
      PI_lt_rsp_msg <= 64'b0000000000000000000000000000000000000000000000000000000000000000;
      PI_far_handle_ours <= 1'b0;
      PI_lt_req_msg <= 64'b0000000000000000000000000000000000000000000000000000000000000000;
      PI_far_new <= 1'b0;
      PI_send_current <= 1'b1;
      PI_rg_rw_req_valid <= 1'b0;
      PI_rg_ra_rsp_valid <= 1'b0;
    end

    // state 4
    if (cycle == 3) begin
      PI_lt_req_valid <= 1'b0;
      PI_rst_n <= 1'b1;
      PI_far_open <= 1'b0;
      PI_lt_restart <= 1'b1;
      PI_lt_open <= 1'b0;
      PI_lt_rsp_valid <= 1'b0;
      PI_far_enter_sbinit <= 1'b1;
      PI_lt_rsp_msg <= 64'b0000000000000000000000000000000000000000000000000000000000000000;
      PI_far_handle_ours <= 1'b0;
      PI_lt_req_msg <= 64'b0000000000000000000000000000000000000000000000000000000000000000;
      PI_far_new <= 1'b0;
      PI_send_current <= 1'b0;
      PI_rg_rw_req_valid <= 1'b0;
      PI_rg_ra_rsp_valid <= 1'b0;
    end

    // state 5
    if (cycle == 4) begin
      PI_lt_req_valid <= 1'b0;
      PI_rst_n <= 1'b1;
      PI_far_open <= 1'b0;
      PI_lt_restart <= 1'b0;
      PI_lt_open <= 1'b0;
      PI_lt_rsp_valid <= 1'b0;
      PI_far_enter_sbinit <= 1'b0;
      PI_lt_rsp_msg <= 64'b0000000000000000000000000000000000000000000000000000000000000000;
      PI_far_handle_ours <= 1'b0;
      PI_lt_req_msg <= 64'b0000000000000000000000000000000000000000000000000000000000000000;
      PI_far_new <= 1'b0;
      PI_send_current <= 1'b0;
      PI_rg_rw_req_valid <= 1'b0;
      PI_rg_ra_rsp_valid <= 1'b0;
    end

    // state 6
    if (cycle == 5) begin
      PI_lt_req_valid <= 1'b0;
      PI_rst_n <= 1'b1;
      PI_far_open <= 1'b1;
      PI_lt_restart <= 1'b0;
      PI_lt_open <= 1'b0;
      PI_lt_rsp_valid <= 1'b0;
      PI_far_enter_sbinit <= 1'b0;
      PI_lt_rsp_msg <= 64'b0000000000000000000000000000000000000000000000000000000000000000;
      PI_far_handle_ours <= 1'b1;
      PI_lt_req_msg <= 64'b0000000000000000000000000000000000000000000000000000000000000000;
      PI_far_new <= 1'b0;
      PI_send_current <= 1'b1;
      PI_rg_rw_req_valid <= 1'b0;
      PI_rg_ra_rsp_valid <= 1'b1;
    end

    // state 7
    if (cycle == 6) begin
      PI_lt_req_valid <= 1'b0;
      PI_rst_n <= 1'b1;
      PI_far_open <= 1'b0;
      PI_lt_restart <= 1'b0;
      PI_lt_open <= 1'b1;
      PI_lt_rsp_valid <= 1'b0;
      PI_far_enter_sbinit <= 1'b0;
      PI_lt_rsp_msg <= 64'b0000000000000000000000000000000000000000000000000000000000000000;
      PI_far_handle_ours <= 1'b0;
      PI_lt_req_msg <= 64'b0000000000000000000000000000000000000000000000000000000000000000;
      PI_far_new <= 1'b0;
      PI_send_current <= 1'b1;
      PI_rg_rw_req_valid <= 1'b0;
      PI_rg_ra_rsp_valid <= 1'b0;
    end

    // state 8
    if (cycle == 7) begin
      PI_lt_req_valid <= 1'b0;
      PI_rst_n <= 1'b1;
      PI_far_open <= 1'b0;
      PI_lt_restart <= 1'b0;
      PI_lt_open <= 1'b0;
      PI_lt_rsp_valid <= 1'b0;
      PI_far_enter_sbinit <= 1'b0;
      PI_lt_rsp_msg <= 64'b0000000000000000000000000000000000000000000000000000000000000000;
      PI_far_handle_ours <= 1'b0;
      PI_lt_req_msg <= 64'b0000000000000000000000000000000000000000000000000000000000000000;
      PI_far_new <= 1'b0;
      PI_send_current <= 1'b0;
      PI_rg_rw_req_valid <= 1'b0;
      PI_rg_ra_rsp_valid <= 1'b0;
    end

    genclock <= cycle < 8;
    cycle <= cycle + 1;
  end
endmodule
