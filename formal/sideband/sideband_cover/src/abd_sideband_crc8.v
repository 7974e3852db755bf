// Serial CRC-8, polynomial 0x07, most significant bit first
module abd_sideband_crc8 (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       clear,
    input  wire       shift,
    input  wire       bit_in,
    output wire [7:0] crc
);

  localparam [7:0] POLY = 8'h07;

  reg  [7:0] crc_reg;
  wire       feedback = crc_reg[7] ^ bit_in;

  assign crc = crc_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      crc_reg <= 8'h00;
    end else if (shift) begin
      crc_reg <= {crc_reg[6:0], 1'b0} ^ (feedback ? POLY : 8'h00);
    end
  end

endmodule
