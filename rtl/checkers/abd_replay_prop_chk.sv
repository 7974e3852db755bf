// Numbering and retention of sequenced flits, the send half of the replay proof
`include "abd_defines.vh"
module abd_replay_prop_chk #(
    parameter int DEPTH = 64
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  ls_link_init,
    input logic                  ls_flush,
    input logic                  accept_seq,
    input logic [`ABD_SEQ_W-1:0] wr_seq_reg,
    input logic [`ABD_SEQ_W-1:0] ack_seq_reg,
    input logic [`ABD_SEQ_W-1:0] rd_seq_reg
);

  localparam int SEQ_W = `ABD_SEQ_W;

  logic [SEQ_W-1:0] handed;

  always_ff @(posedge clk) begin
    if (!rst_n || ls_link_init || ls_flush) begin
      handed <= '0;
    end else if (accept_seq) begin
      handed <= handed + 1'b1;
    end
  end

  wire [SEQ_W-1:0] held = wr_seq_reg - ack_seq_reg;
  wire [SEQ_W-1:0] read_offset = rd_seq_reg - ack_seq_reg;

  // Every sequenced flit gets the next number and stays until acknowledged
  a_numbered :
  assert property (@(posedge clk) disable iff (!rst_n || ls_link_init || ls_flush)
                   accept_seq |-> wr_seq_reg == handed);
  a_window :
  assert property (@(posedge clk) disable iff (!rst_n) held <= SEQ_W'(DEPTH));
  a_ack_forward :
  assert property (@(posedge clk) disable iff (!rst_n || ls_link_init || ls_flush)
                   ##1 SEQ_W'(ack_seq_reg - $past(ack_seq_reg)) <= $past(held));
  a_read_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) read_offset <= held);

endmodule

bind abd_replay abd_replay_prop_chk #(
    .DEPTH(DEPTH)
) u_abd_replay_prop_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .ls_link_init(ls_link_init),
    .ls_flush    (ls_flush),
    .accept_seq  (accept_seq),
    .wr_seq_reg  (wr_seq_reg),
    .ack_seq_reg (ack_seq_reg),
    .rd_seq_reg  (rd_seq_reg)
);
