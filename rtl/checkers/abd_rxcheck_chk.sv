// Assertions of the receive check
`include "abd_defines.vh"
module abd_rxcheck_chk (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  ls_link_init,
    input wire                  ls_flush,
    input wire                  lr_beat_valid,
    input wire                  rx_ack_valid,
    input wire [`ABD_SEQ_W-1:0] rx_my_ack_seq,
    input wire                  rx_my_nak,
    input wire                  rx_my_nak_id,
    input wire                  rx_cr_ret_valid,
    input wire                  rx_flit_valid,
    input wire                  rx_det_valid,
    input wire                  rx_time_valid,
    input wire                  ev_crc_err,
    input wire                  ev_nak_sent,
    input wire                  accept,
    input wire                  restart,
    input wire [           5:0] owed_reg
);

  reg restart_q;

  always @(posedge clk) begin
    restart_q <= !rst_n || ls_link_init || ls_flush;
  end

  // Reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !rx_ack_valid && !rx_flit_valid &&
                   !rx_cr_ret_valid && !rx_det_valid && !rx_time_valid && !ev_nak_sent);

  // Outputs of one flit
  a_credit_with_flit :
  assert property (@(posedge clk) disable iff (!rst_n) rx_cr_ret_valid |-> rx_flit_valid);
  a_det_with_flit :
  assert property (@(posedge clk) disable iff (!rst_n) rx_det_valid |-> rx_flit_valid);
  a_flit_or_time :
  assert property (@(posedge clk) disable iff (!rst_n) !(rx_flit_valid && rx_time_valid));
  a_flit_two_beats :
  assert property (@(posedge clk) disable iff (!rst_n) rx_flit_valid |=> !rx_flit_valid);
  a_result_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(rx_flit_valid && ev_crc_err));

  // Expected number moves by one per accepted flit, so no flit is delivered twice
  a_expected_step :
  assert property (@(posedge clk) disable iff (!rst_n || restart_q) rx_my_ack_seq == $past(
      rx_my_ack_seq
  ) + {7'd0, rx_flit_valid});

  // Nak
  a_nak_id_toggle :
  assert property (@(posedge clk) disable iff (!rst_n || restart_q) rx_my_nak_id != $past(
      rx_my_nak_id
  ) |-> ev_nak_sent);
  a_nak_sent :
  assert property (@(posedge clk) disable iff (!rst_n || restart_q)
                   ev_nak_sent |-> rx_my_nak && rx_my_nak_id != $past(
      rx_my_nak_id
  ));
  a_nak_clear :
  assert property (@(posedge clk) disable iff (!rst_n || restart_q) $past(
      rx_my_nak
  ) && !rx_my_nak |-> rx_flit_valid);

  // Response count: moved only by an accepted flit, cleared with the sequence
  // and by reset. A reset can be one cycle long, which disable iff alone does
  // not cover, so both checks look at rst_n in the cycle before.
  a_owed_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   $past(rst_n) && !$past(accept) && !$past(restart) |->
                   owed_reg == $past(owed_reg));
  a_owed_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !$past(rst_n) || $past(restart) |-> owed_reg == 6'd0);

  c_owed_carried :
  cover property (@(posedge clk) disable iff (!rst_n) rx_flit_valid && owed_reg != 6'd0);
  c_nak :
  cover property (@(posedge clk) disable iff (!rst_n) ev_nak_sent && $past(rx_my_nak));
  c_crc_err :
  cover property (@(posedge clk) disable iff (!rst_n) ev_crc_err);
  c_beat :
  cover property (@(posedge clk) disable iff (!rst_n) lr_beat_valid);

endmodule

bind abd_rxcheck abd_rxcheck_chk u_abd_rxcheck_chk (.*);
