// Send credit of every class stays within zero and its receive buffer size
`include "abd_defines.vh"
module abd_credit_prop_chk (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 ls_link_init,
    input logic                                 ls_flush,
    input logic [    `ABD_CC_NUM*`ABD_CR_W-1:0] cr_avail,
    input logic                                 pk_cr_use_valid,
    input logic [`ABD_CC_NUM*`ABD_CR_USE_W-1:0] pk_cr_use,
    input logic                                 rx_cr_ret_valid,
    input logic [                          2:0] rx_cr_ret_class,
    input logic [                          4:0] rx_cr_ret_count
);

  localparam int RW = `ABD_CR_W;
  localparam int UW = `ABD_CR_USE_W;

  function automatic int size_of(int cls);
    case (cls)
      `ABD_CC_AW:   return `ABD_AWQ_DEPTH;
      `ABD_CC_AR:   return `ABD_ARQ_DEPTH;
      `ABD_CC_DATA: return `ABD_WBUF_SLOTS;
      `ABD_CC_RSP:  return `ABD_RSP_SLOTS;
      default:      return `ABD_STQ_MSGS;
    endcase
  endfunction

  genvar c;
  generate
    for (c = 0; c < `ABD_CC_NUM; c = c + 1) begin : g_class
      wire [15:0] avail = 16'(cr_avail[RW*c+:RW]);
      wire [15:0] spent = pk_cr_use_valid ? 16'(pk_cr_use[UW*c+:UW]) : 16'd0;
      wire [15:0] returned = (rx_cr_ret_valid && rx_cr_ret_class == c) ? 16'(rx_cr_ret_count) : 16'd0;

      a_credit_in_range :
      assert property (@(posedge clk) disable iff (!rst_n) avail <= 16'(size_of(c)));
      a_credit_not_negative :
      assert property (@(posedge clk) disable iff (!rst_n || ls_link_init || ls_flush)
                       avail + returned >= spent);
      a_credit_not_above :
      assert property (@(posedge clk) disable iff (!rst_n || ls_link_init || ls_flush)
                       avail + returned - spent <= 16'(size_of(c)));
    end
  endgenerate

endmodule

bind abd_credit abd_credit_prop_chk u_abd_credit_prop_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ls_link_init   (ls_link_init),
    .ls_flush       (ls_flush),
    .cr_avail       (cr_avail),
    .pk_cr_use_valid(pk_cr_use_valid),
    .pk_cr_use      (pk_cr_use),
    .rx_cr_ret_valid(rx_cr_ret_valid),
    .rx_cr_ret_class(rx_cr_ret_class),
    .rx_cr_ret_count(rx_cr_ret_count)
);
