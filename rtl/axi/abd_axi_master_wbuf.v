// Master-side W buffer: 320 slots in 16 banks, one slot per bank and row
// A flit writes up to 15 consecutive slots and a read takes a window of five
// consecutive slots, so neither ever touches one bank twice. Each bank is a
// register file with its own read and write port.
`include "abd_defines.vh"
module abd_axi_master_wbuf #(
    parameter integer ROWS = 20
) (
    input  wire                     clk,
    // write up to 15 consecutive slots from wr_base
    input  wire                     wr_en,
    input  wire [              8:0] wr_base,
    input  wire [              3:0] wr_count,
    input  wire [ `ABD_SLOTS_W-1:0] wr_slots,
    // read five consecutive slots from rd_base, data a cycle later
    input  wire                     rd_en,
    input  wire [              8:0] rd_base,
    output wire [5*`ABD_SLOT_W-1:0] rd_slots
);

  localparam integer BANKS = 16;
  localparam [3:0] WINDOW = 4'd5;
  localparam integer ROW_W = 5;
  localparam [ROW_W-1:0] LAST_ROW = ROWS[ROW_W-1:0] - 1'b1;

  wire [3:0] wr_bank0 = wr_base[3:0];
  wire [ROW_W-1:0] wr_row0 = wr_base[8:4];
  wire [ROW_W-1:0] wr_row1 = (wr_row0 == LAST_ROW) ? {ROW_W{1'b0}} : wr_row0 + 1'b1;
  wire [3:0] rd_bank0 = rd_base[3:0];
  wire [ROW_W-1:0] rd_row0 = rd_base[8:4];
  wire [ROW_W-1:0] rd_row1 = (rd_row0 == LAST_ROW) ? {ROW_W{1'b0}} : rd_row0 + 1'b1;

  reg [3:0] rd_bank0_reg;
  wire [`ABD_SLOT_W-1:0] bank_rdata[0:BANKS-1];

  always @(posedge clk) begin
    if (rd_en) begin
      rd_bank0_reg <= rd_bank0;
    end
  end

  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : gen_bank
      wire [3:0] wr_pos = b[3:0] - wr_bank0;
      wire [3:0] rd_pos = b[3:0] - rd_bank0;
      wire wr_sel = wr_en && (wr_pos < wr_count) && (wr_pos != 4'd15);
      wire rd_sel = rd_en && (rd_pos < WINDOW);
      // a bank below the base bank holds the next row
      wire wr_wrap = ({1'b0, wr_bank0} + {1'b0, wr_pos}) > 5'd15;
      wire rd_wrap = ({1'b0, rd_bank0} + {1'b0, rd_pos}) > 5'd15;
      wire [ROW_W-1:0] wr_row = wr_wrap ? wr_row1 : wr_row0;
      wire [ROW_W-1:0] rd_row = rd_wrap ? rd_row1 : rd_row0;

      abd_ram_1r1w #(
          .DEPTH(ROWS),
          .WIDTH(`ABD_SLOT_W),
          .AW   (ROW_W)
      ) u_bank (
          .clk  (clk),
          .we   (wr_sel),
          .waddr(wr_row),
          .wdata(wr_slots[`ABD_SLOT_W*wr_pos+:`ABD_SLOT_W]),
          .re   (rd_sel),
          .raddr(rd_row),
          .rdata(bank_rdata[b])
      );
    end
  endgenerate

  // Window order
  genvar w;
  generate
    for (w = 0; w < WINDOW; w = w + 1) begin : gen_window
      wire [3:0] bank = rd_bank0_reg + w[3:0];
      assign rd_slots[`ABD_SLOT_W*w+:`ABD_SLOT_W] = bank_rdata[bank];
    end
  endgenerate

endmodule
