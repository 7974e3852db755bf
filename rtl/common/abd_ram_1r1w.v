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
    output wire [WIDTH-1:0] rdata
);

`ifdef ABD_ASAP7
  // Only the ASAP7 synthesis flow defines ABD_ASAP7
  abd_ram_1r1w_asap7 #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .AW   (AW)
  ) u_macro (
      .clk  (clk),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata)
  );
`else
  // Behavioural array
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  always @(posedge clk) begin
    if (we) begin
      mem[waddr] <= wdata;
    end
    if (re) begin
      rdata_reg <= mem[raddr];
    end
  end

  assign rdata = rdata_reg;
`endif

endmodule
