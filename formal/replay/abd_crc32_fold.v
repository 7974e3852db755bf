// Stand-in for abd_crc32 in the replay proof: a 32-bit XOR fold of the half with the same
// enable and latency. Like CRC-32 it changes for every single-bit error.
module abd_crc32 (
    input  wire         clk,
    input  wire         enable,
    input  wire [991:0] data,
    output wire [ 31:0] crc
);

  reg [31:0] fold_reg;

  integer i;
  reg [31:0] fold;
  always @(*) begin
    fold = 32'h5A5A_A5A5;
    for (i = 0; i < 31; i = i + 1) begin
      fold = fold ^ data[32*i+:32];
    end
  end

  always @(posedge clk) begin
    if (enable) begin
      fold_reg <= fold;
    end
  end

  assign crc = fold_reg;

endmodule
