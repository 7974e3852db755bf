// ASAP7 fakeram mapping of the single-port RAM wrapper
//
// The array is tiled onto one fakeram macro shape, chosen at elaboration as
// the cheapest tiling of DEPTH x WIDTH. Rows of macros are selected by the
// upper address bits, and the read row is registered with the read so that
// rdata holds between reads exactly as the behavioural model does.
module abd_ram_sp_asap7 #(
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

  // Macro table
  localparam integer KINDS = 11;

  function integer macro_depth(input integer kind);
    case (kind)
      0: macro_depth = 64;  // fakeram7_64x256
      1: macro_depth = 256;  // fakeram7_256x256
      2: macro_depth = 256;  // fakeram_256x128
      3: macro_depth = 256;  // fakeram_256x64
      4: macro_depth = 256;  // fakeram7_256x32
      5: macro_depth = 256;  // fakeram7_256x34
      6: macro_depth = 128;  // fakeram7_128x64
      7: macro_depth = 2048;  // fakeram7_2048x39
      8: macro_depth = 64;  // fakeram7_64x21
      9: macro_depth = 64;  // fakeram_64x22
      default: macro_depth = 64;  // fakeram7_64x28
    endcase
  endfunction

  function integer macro_width(input integer kind);
    case (kind)
      0: macro_width = 256;
      1: macro_width = 256;
      2: macro_width = 128;
      3: macro_width = 64;
      4: macro_width = 32;
      5: macro_width = 34;
      6: macro_width = 64;
      7: macro_width = 39;
      8: macro_width = 21;
      9: macro_width = 22;
      default: macro_width = 28;
    endcase
  endfunction

  // LEF footprint in units of 10 nm
  function integer macro_x(input integer kind);
    case (kind)
      0: macro_x = 3325;
      1: macro_x = 3325;
      2: macro_x = 1672;
      3: macro_x = 1672;
      4: macro_x = 836;
      5: macro_x = 893;
      6: macro_x = 1672;
      7: macro_x = 2033;
      8: macro_x = 551;
      9: macro_x = 589;
      default: macro_x = 1463;
    endcase
  endfunction

  function integer macro_y(input integer kind);
    case (kind)
      0: macro_y = 4680;
      1: macro_y = 8400;
      2: macro_y = 8400;
      3: macro_y = 4200;
      4: macro_y = 4200;
      5: macro_y = 4200;
      6: macro_y = 2160;
      7: macro_y = 16660;
      8: macro_y = 1120;
      9: macro_y = 1120;
      default: macro_y = 600;
    endcase
  endfunction

  function integer clog2(input integer value);
    integer v;
    begin
      clog2 = 0;
      for (v = value - 1; v > 0; v = v >> 1) clog2 = clog2 + 1;
    end
  endfunction

  // Tiling cost in um2. Every macro is charged its 2 um halo and a fixed
  // 500 um2 for pin access and the power-grid cut, so that a buffer is not
  // shattered into dozens of tiny macros to save a little area.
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
  wire [     FULL_AW-1:0] addr_full;
  wire [         MAW-1:0] word;
  wire [       ROW_W-1:0] row;
  wire [     COLS*MW-1:0] wdata_pad;
  wire [ROWS*COLS*MW-1:0] read_bus;

  assign addr_full[AW-1:0] = addr;
  assign word = addr_full[MAW-1:0];
  assign wdata_pad[WIDTH-1:0] = wdata;

  generate
    if (FULL_AW > AW) begin : g_addr_pad
      assign addr_full[FULL_AW-1:AW] = {(FULL_AW - AW) {1'b0}};
    end
    if (COLS * MW > WIDTH) begin : g_data_pad
      wire unused_read = ^read_bus[COLS*MW-1:WIDTH];

      assign wdata_pad[COLS*MW-1:WIDTH] = {(COLS * MW - WIDTH) {1'b0}};
    end
    if (ROWS > 1) begin : g_rows
      reg [ROW_W-1:0] read_row_reg;

      assign row = addr_full[MAW+:ROW_W];

      always @(posedge clk) begin
        if (ce && !we) begin
          read_row_reg <= row;
        end
      end

      assign rdata = read_bus[read_row_reg*COLS*MW+:WIDTH];
    end else begin : g_one_row
      wire unused_addr = ^addr_full[FULL_AW-1:MAW];

      assign row   = 1'b0;
      assign rdata = read_bus[WIDTH-1:0];
    end
  endgenerate

  // Macro array
  genvar r, c;
  generate
    for (r = 0; r < ROWS; r = r + 1) begin : g_row
      wire row_ce = ce && (row == r);
      for (c = 0; c < COLS; c = c + 1) begin : g_col
        wire [MW-1:0] wd = wdata_pad[c*MW+:MW];
        wire [MW-1:0] rd;
        assign read_bus[(r*COLS+c)*MW+:MW] = rd;
        case (KIND)
          0: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(word),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          1: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(word),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          2: begin : g_256x128
            fakeram_256x128 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(word),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          3: begin : g_256x64
            fakeram_256x64 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(word),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          4: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(word),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          5: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(word),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          6: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(word),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          7: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(word),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          8: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(word),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          9: begin : g_64x22
            fakeram_64x22 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(word),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          10: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(word),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
        endcase
      end
    end
  endgenerate

endmodule
