// Credit manager assertions
`include "abd_defines.vh"
module abd_credit_chk (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 ls_link_init,
    input logic                                 ls_flush,
    input logic [    `ABD_CC_NUM*`ABD_CR_W-1:0] cr_avail,
    input logic                                 pk_cr_use_valid,
    input logic [`ABD_CC_NUM*`ABD_CR_USE_W-1:0] pk_cr_use,
    input logic                                 rx_cr_ret_valid,
    input logic [                          2:0] rx_cr_ret_class,
    input logic [                          4:0] rx_cr_ret_count,
    input logic [    `ABD_CC_NUM*`ABD_CR_W-1:0] pending_reg,
    input logic                                 cr_ret_valid,
    input logic [                          2:0] cr_ret_class,
    input logic [                          4:0] cr_ret_count,
    input logic                                 pk_cr_ret_take
);

  localparam int RW = `ABD_CR_W;
  localparam int UW = `ABD_CR_USE_W;

  function automatic int unsigned size_of(logic [2:0] cls);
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
      // Counts widened to 32 bits so that no sum wraps
      wire [31:0] avail = 32'(cr_avail[RW*c+:RW]);
      wire [31:0] use_units = pk_cr_use_valid ? 32'(pk_cr_use[UW*c+:UW]) : 32'd0;
      wire [31:0] ret_units = (rx_cr_ret_valid && rx_cr_ret_class == c) ? 32'(rx_cr_ret_count) : 32'd0;
      wire [31:0] pending = 32'(pending_reg[RW*c+:RW]);

      // Send counters never under- or overflow
      a_no_underflow :
      assert property (@(posedge clk) disable iff (!rst_n) use_units <= avail);
      a_no_overflow :
      assert property (@(posedge clk) disable iff (!rst_n || ls_flush || ls_link_init)
                       avail + ret_units - use_units <= size_of(
          3'(c)
      ));
      a_avail_bound :
      assert property (@(posedge clk) disable iff (!rst_n) avail <= size_of(3'(c)));

      // Pending returns never exceed the buffer
      a_pending_bound :
      assert property (@(posedge clk) disable iff (!rst_n) pending <= size_of(3'(c)));
    end
  endgenerate

  // The offer names units that are waiting, and a take follows an offer
  a_offer_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) cr_ret_valid |-> cr_ret_count != 0 &&
                   10'(cr_ret_count) <= pending_reg[RW*cr_ret_class+:RW]);
  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n) pk_cr_ret_take |-> cr_ret_valid);
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !cr_ret_valid);
  a_init_zero :
  assert property (@(posedge clk) disable iff (!rst_n) ls_link_init || ls_flush |=> cr_avail == '0);

endmodule

bind abd_credit abd_credit_chk u_abd_credit_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ls_link_init   (ls_link_init),
    .ls_flush       (ls_flush),
    .cr_avail       (cr_avail),
    .pk_cr_use_valid(pk_cr_use_valid),
    .pk_cr_use      (pk_cr_use),
    .rx_cr_ret_valid(rx_cr_ret_valid),
    .rx_cr_ret_class(rx_cr_ret_class),
    .rx_cr_ret_count(rx_cr_ret_count),
    .pending_reg    (pending_reg),
    .cr_ret_valid   (cr_ret_valid),
    .cr_ret_class   (cr_ret_class),
    .cr_ret_count   (cr_ret_count),
    .pk_cr_ret_take (pk_cr_ret_take)
);
