// Lane unmap of the receiver, one bit slice of every lane word. Logical lane i
// reads physical lane sel[i]. The unmap is bit-sliced only so that each slice
// is small enough to be laid out as its own block.
`include "abd_defines.vh"
module abd_lane_rx_unmap #(
    parameter integer SLICE_W = 32
) (
    // slice of the 18 descrambled lane words, lane l at bit l*SLICE_W
    input  wire [`ABD_LANES*SLICE_W-1:0] plain,
    input  wire [              16*5-1:0] sel,
    // slice of the 16 logical words, word i at bit i*SLICE_W
    output reg  [        16*SLICE_W-1:0] logical_word
);

  localparam integer LOGICAL = 16;
  localparam integer SEL_W = 5;

  always @(*) begin : unmap
    integer i;

    logical_word = {(LOGICAL * SLICE_W) {1'b0}};
    for (i = 0; i < LOGICAL; i = i + 1) begin
      logical_word[i*SLICE_W+:SLICE_W] = plain[sel[i*SEL_W+:SEL_W]*SLICE_W+:SLICE_W];
    end
  end

endmodule
