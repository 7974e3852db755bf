// Line 170 of abd_replay.v as written
module m04_line (
    input  wire [7:0] wr_seq,
    input  wire       write_now,
    output reg  [7:0] wr_seq_next
);
  localparam integer SEQ_W = 8;
  always @* wr_seq_next = wr_seq + {{(SEQ_W - 1) {1'b0}}, write_now};
endmodule
