// Receive order of sequenced flits, the receive half of the replay proof
`include "abd_defines.vh"
module abd_rxcheck_prop_chk (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  ls_link_init,
    input logic                  ls_flush,
    input logic                  accept,
    input logic [`ABD_HDR_W-1:0] header,
    input logic                  rx_flit_valid
);

  logic [`ABD_SEQ_W-1:0] accepted;

  always_ff @(posedge clk) begin
    if (!rst_n || ls_link_init || ls_flush) begin
      accepted <= '0;
    end else if (accept) begin
      accepted <= accepted + 1'b1;
    end
  end

  // Each sequence number once, in order, none skipped
  a_next_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || ls_link_init || ls_flush)
                   accept |-> header[`ABD_H_SEQ] == accepted);
  a_delivered :
  assert property (@(posedge clk) disable iff (!rst_n || ls_link_init || ls_flush)
                   accept |=> rx_flit_valid);

endmodule

bind abd_rxcheck abd_rxcheck_prop_chk u_abd_rxcheck_prop_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .ls_link_init (ls_link_init),
    .ls_flush     (ls_flush),
    .accept       (accept),
    .header       (header),
    .rx_flit_valid(rx_flit_valid)
);
