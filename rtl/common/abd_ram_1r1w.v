// Register file wrapper with one read and one write port
module abd_ram_1r1w #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 64,
    parameter integer AW    = 6
) (
    input  wire             clk,
    input  wire             we,
    input  wire [   AW-1:0] waddr,
    input  wire [WIDTH-1:0] wdata,
    input  wire             re,
    input  wire [   AW-1:0] raddr,
    output reg  [WIDTH-1:0] rdata
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (we) begin
      mem[waddr] <= wdata;
    end
    if (re) begin
      rdata <= mem[raddr];
    end
  end

endmodule
