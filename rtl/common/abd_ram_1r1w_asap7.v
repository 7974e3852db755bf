// ASAP7 fakeregfile mapping of the 1R1W register file wrapper
//
// The array is tiled onto one fakeregfile shape, chosen at elaboration as
// the cheapest tiling of DEPTH x WIDTH. Each port selects its row of macros
// by the upper address bits, and the read row is registered with the read so
// that rdata holds between reads exactly as the behavioural model does.
module abd_ram_1r1w_asap7 #(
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

  // Macro table
  localparam integer KINDS = 3;

  function integer macro_depth(input integer kind);
    case (kind)
      0: macro_depth = 64;  // fakeregfile_64x64
      1: macro_depth = 128;  // fakeregfile_128x64
      default: macro_depth = 32;  // fakeregfile_32x46
    endcase
  endfunction

  function integer macro_width(input integer kind);
    case (kind)
      0: macro_width = 64;
      1: macro_width = 64;
      default: macro_width = 46;
    endcase
  endfunction

  // LEF footprint in units of 10 nm
  function integer macro_x(input integer kind);
    case (kind)
      0: macro_x = 836;
      1: macro_x = 836;
      default: macro_x = 608;
    endcase
  endfunction

  function integer macro_y(input integer kind);
    case (kind)
      0: macro_y = 2800;
      1: macro_y = 3360;
      default: macro_y = 1680;
    endcase
  endfunction

  function integer clog2(input integer value);
    integer v;
    begin
      clog2 = 0;
      for (v = value - 1; v > 0; v = v >> 1) clog2 = clog2 + 1;
    end
  endfunction

  // Tiling cost in um2, with the same halo and per-macro charge as the
  // single-port mapping
  function integer tiling_cost(input integer kind);
    integer rows;
    integer cols;
    begin
      rows = (DEPTH + macro_depth(kind) - 1) / macro_depth(kind);
      cols = (WIDTH + macro_width(kind) - 1) / macro_width(kind);
      tiling_cost = rows * cols * ((macro_x(kind) + 400) * (macro_y(kind) + 400) / 10000 + 500);
    end
  endfunction

  function integer best_kind(input integer unused);
    integer kind;
    integer cost;
    begin
      best_kind = 0;
      cost = tiling_cost(0);
      for (kind = 1; kind < KINDS; kind = kind + 1) begin
        if (tiling_cost(kind) < cost) begin
          best_kind = kind;
          cost = tiling_cost(kind);
        end
      end
    end
  endfunction

  localparam integer KIND = best_kind(0);
  localparam integer MD = macro_depth(KIND);
  localparam integer MW = macro_width(KIND);
  localparam integer MAW = clog2(MD);
  localparam integer ROWS = (DEPTH + MD - 1) / MD;
  localparam integer COLS = (WIDTH + MW - 1) / MW;
  localparam integer ROW_W = (ROWS > 1) ? clog2(ROWS) : 1;
  localparam integer FULL_AW = (AW > MAW + ROW_W) ? AW : MAW + ROW_W;

  // Address split and padding
  wire [     FULL_AW-1:0] waddr_full;
  wire [     FULL_AW-1:0] raddr_full;
  wire [       ROW_W-1:0] wrow;
  wire [       ROW_W-1:0] rrow;
  wire [     COLS*MW-1:0] wdata_pad;
  wire [ROWS*COLS*MW-1:0] read_bus;

  assign waddr_full[AW-1:0]   = waddr;
  assign raddr_full[AW-1:0]   = raddr;
  assign wdata_pad[WIDTH-1:0] = wdata;

  generate
    if (FULL_AW > AW) begin : g_addr_pad
      assign waddr_full[FULL_AW-1:AW] = {(FULL_AW - AW) {1'b0}};
      assign raddr_full[FULL_AW-1:AW] = {(FULL_AW - AW) {1'b0}};
    end
    if (COLS * MW > WIDTH) begin : g_data_pad
      wire unused_read = ^read_bus[COLS*MW-1:WIDTH];

      assign wdata_pad[COLS*MW-1:WIDTH] = {(COLS * MW - WIDTH) {1'b0}};
    end
    if (ROWS > 1) begin : g_rows
      reg [ROW_W-1:0] read_row_reg;

      assign wrow = waddr_full[MAW+:ROW_W];
      assign rrow = raddr_full[MAW+:ROW_W];

      always @(posedge clk) begin
        if (re) begin
          read_row_reg <= rrow;
        end
      end

      assign rdata = read_bus[read_row_reg*COLS*MW+:WIDTH];
    end else begin : g_one_row
      wire unused_addr = ^{waddr_full[FULL_AW-1:MAW], raddr_full[FULL_AW-1:MAW]};

      assign wrow  = 1'b0;
      assign rrow  = 1'b0;
      assign rdata = read_bus[WIDTH-1:0];
    end
  endgenerate

  // Macro array
  genvar r, c;
  generate
    for (r = 0; r < ROWS; r = r + 1) begin : g_row
      wire row_we = we && (wrow == r);
      wire row_re = re && (rrow == r);
      for (c = 0; c < COLS; c = c + 1) begin : g_col
        wire [MW-1:0] wd = wdata_pad[c*MW+:MW];
        wire [MW-1:0] rd;
        assign read_bus[(r*COLS+c)*MW+:MW] = rd;
        case (KIND)
          0: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .wen_in   (row_we),
                .ren_in   (row_re),
                .waddr_in (waddr_full[MAW-1:0]),
                .raddr_in (raddr_full[MAW-1:0]),
                .wdata_in (wd),
                .wmask_in ({MW{1'b1}}),
                .rdata_out(rd)
            );
          end
          1: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .wen_in   (row_we),
                .ren_in   (row_re),
                .waddr_in (waddr_full[MAW-1:0]),
                .raddr_in (raddr_full[MAW-1:0]),
                .wdata_in (wd),
                .wmask_in ({MW{1'b1}}),
                .rdata_out(rd)
            );
          end
          2: begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .wen_in   (row_we),
                .ren_in   (row_re),
                .waddr_in (waddr_full[MAW-1:0]),
                .raddr_in (raddr_full[MAW-1:0]),
                .wdata_in (wd),
                .wmask_in ({MW{1'b1}}),
                .rdata_out(rd)
            );
          end
        endcase
      end
    end
  endgenerate

endmodule
