// Credit manager: send-side counters and receive-side return accounting
`include "abd_defines.vh"
module abd_credit (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire                                  ls_link_init,
    input  wire                                  ls_flush,
    // send side
    output wire [  `ABD_CC_NUM*`ABD_CR_W-1:0]    cr_avail,
    input  wire                                  pk_cr_use_valid,
    input  wire [`ABD_CC_NUM*`ABD_CR_USE_W-1:0]  pk_cr_use,
    input  wire                                  rx_cr_ret_valid,
    input  wire [                           2:0] rx_cr_ret_class,
    input  wire [                           4:0] rx_cr_ret_count,
    // receive side
    input  wire [`ABD_CC_NUM*`ABD_CR_FREE_W-1:0] rcv_free,
    input  wire [  `ABD_CC_NUM*`ABD_CR_W-1:0]    rcv_used,
    output wire                                  cr_ret_valid,
    output wire [                           2:0] cr_ret_class,
    output wire [                           4:0] cr_ret_count,
    input  wire                                  pk_cr_ret_take
);

  assign cr_avail     = {(`ABD_CC_NUM * `ABD_CR_W) {1'b0}};
  assign cr_ret_valid = 1'b0;
  assign cr_ret_class = 3'd0;
  assign cr_ret_count = 5'd0;

endmodule
