// Lane map of the transmitter, one bit slice of every lane word. Physical lane
// p sends logical word sel[p] of the beat, here only bits of the slice. At 8
// lanes a beat takes two PHY words, so the upper half waits in upper_reg and
// takes the place of the lower half on the second word. The map is bit-sliced
// only so that each slice is small enough to be laid out as its own block.
`include "abd_defines.vh"
module abd_lane_tx_map #(
    parameter integer SLICE_W = 32
) (
    input  wire                          clk,
    input  wire                          take,
    // slice of the 16 beat words, word i at bit i*SLICE_W
    input  wire [        16*SLICE_W-1:0] beat_data,
    input  wire                          width8,
    input  wire                          upper_word,
    input  wire [      `ABD_LANES*5-1:0] sel,
    // slice of the 18 lane words, lane p at bit p*SLICE_W
    output reg  [`ABD_LANES*SLICE_W-1:0] lane_data
);

  localparam integer LANES = `ABD_LANES;
  localparam integer WORDS = 16;
  localparam integer HALF = 8;
  localparam integer SEL_W = 5;

  reg  [ HALF*SLICE_W-1:0] upper_reg;
  reg  [              3:0] index;
  wire [WORDS*SLICE_W-1:0] source;

  always @(posedge clk) begin
    if (take) begin
      upper_reg <= beat_data[WORDS*SLICE_W-1:HALF*SLICE_W];
    end
  end

  // Beat words as the lanes see them
  assign source = {
    beat_data[WORDS*SLICE_W-1:HALF*SLICE_W],
    (width8 && upper_word) ? upper_reg : beat_data[HALF*SLICE_W-1:0]
  };

  // Lane select, 8:1 at 8 lanes
  always @(*) begin : lane_select
    integer p;

    lane_data = {(LANES * SLICE_W) {1'b0}};
    index     = 4'd0;
    for (p = 0; p < LANES; p = p + 1) begin
      if (!width8) begin
        index = sel[p*SEL_W+:4];
      end else begin
        index = {1'b0, sel[p*SEL_W+:3]};
      end
      lane_data[p*SLICE_W+:SLICE_W] = source[index*SLICE_W+:SLICE_W];
    end
  end

endmodule
