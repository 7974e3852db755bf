// Master-side W buffer: 320 slots in 16 single-port banks of 20 slots
// Slot s is in bank s mod 16, row s/16. A cycle either writes up to 15
// consecutive slots of a flit or reads up to 16 consecutive slots, so no bank
// is touched twice. Writes come at most every other cycle and win, and the
// reader uses the cycles between them to read twice a beat's worth.
`include "abd_defines.vh"
module abd_axi_master_wbuf #(
    parameter integer ROWS = 20
) (
    input  wire                      clk,
    // write up to 15 consecutive slots from wr_base, slot for bank b in bits 128*b upwards
    input  wire                      wr_en,
    input  wire [               8:0] wr_base,
    input  wire [               3:0] wr_count,
    input  wire [16*`ABD_SLOT_W-1:0] wr_slots,
    // read up to 16 consecutive slots from rd_base, never with a write
    input  wire                      rd_en,
    input  wire [               8:0] rd_base,
    input  wire [               4:0] rd_count,
    // slot of bank b in bits 128*b upwards, a cycle after the read
    output wire [16*`ABD_SLOT_W-1:0] rd_slots
);

  localparam integer BANKS = 16;
  localparam integer ROW_W = 5;
  localparam [ROW_W-1:0] LAST_ROW = ROWS[ROW_W-1:0] - 1'b1;

  wire [3:0] wr_bank0 = wr_base[3:0];
  wire [ROW_W-1:0] wr_row0 = wr_base[8:4];
  wire [ROW_W-1:0] wr_row1 = (wr_row0 == LAST_ROW) ? {ROW_W{1'b0}} : wr_row0 + 1'b1;
  wire [3:0] rd_bank0 = rd_base[3:0];
  wire [ROW_W-1:0] rd_row0 = rd_base[8:4];
  wire [ROW_W-1:0] rd_row1 = (rd_row0 == LAST_ROW) ? {ROW_W{1'b0}} : rd_row0 + 1'b1;

  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : gen_bank
      wire [3:0] wr_pos = b[3:0] - wr_bank0;
      wire [3:0] rd_pos = b[3:0] - rd_bank0;
      wire wr_sel = wr_en && (wr_pos < wr_count) && (wr_pos != 4'd15);
      wire rd_sel = rd_en && ({1'b0, rd_pos} < rd_count);
      // a bank below the base bank holds the next row
      wire wr_wrap = ({1'b0, wr_bank0} + {1'b0, wr_pos}) > 5'd15;
      wire rd_wrap = ({1'b0, rd_bank0} + {1'b0, rd_pos}) > 5'd15;
      wire [ROW_W-1:0] wr_row = wr_wrap ? wr_row1 : wr_row0;
      wire [ROW_W-1:0] rd_row = rd_wrap ? rd_row1 : rd_row0;

      abd_ram_sp #(
          .DEPTH(ROWS),
          .WIDTH(`ABD_SLOT_W),
          .AW   (ROW_W)
      ) u_bank (
          .clk  (clk),
          .ce   (wr_sel || rd_sel),
          .we   (wr_sel),
          .addr (wr_sel ? wr_row : rd_row),
          .wdata(wr_slots[`ABD_SLOT_W*b+:`ABD_SLOT_W]),
          .rdata(rd_slots[`ABD_SLOT_W*b+:`ABD_SLOT_W])
      );
    end
  endgenerate

endmodule
