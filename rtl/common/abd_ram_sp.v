// Single-port RAM wrapper
module abd_ram_sp #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 256,
    parameter integer AW    = 6
) (
    input  wire             clk,
    input  wire             ce,
    input  wire             we,
    input  wire [   AW-1:0] addr,
    input  wire [WIDTH-1:0] wdata,
    output reg  [WIDTH-1:0] rdata
);

  // Behavioural array; the ASAP7 build maps it onto fakeram macros
  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (ce) begin
      if (we) begin
        mem[addr] <= wdata;
      end else begin
        rdata <= mem[addr];
      end
    end
  end

endmodule
