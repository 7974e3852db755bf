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
    output wire [WIDTH-1:0] rdata
);

`ifdef ABD_ASAP7
  // Only the ASAP7 synthesis flow defines ABD_ASAP7
  abd_ram_sp_asap7 #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .AW   (AW)
  ) u_macro (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );
`else
  // Behavioural array
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  always @(posedge clk) begin
    if (ce) begin
      if (we) begin
        mem[addr] <= wdata;
      end else begin
        rdata_reg <= mem[addr];
      end
    end
  end

  assign rdata = rdata_reg;
`endif

endmodule
