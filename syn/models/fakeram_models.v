// Simulation models of the ASAP7 fakeram and fakeregfile macros

// Single-port macro
module abd_fakeram_model #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 64,
    parameter integer AW    = 6
) (
    input  wire             clk,
    input  wire             ce_in,
    input  wire             we_in,
    input  wire [   AW-1:0] addr_in,
    input  wire [WIDTH-1:0] wd_in,
    output reg  [WIDTH-1:0] rd_out
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // The output holds on write and idle cycles, as the RAM wrapper expects
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule

// Register file macro with one read and one write port
module abd_fakeregfile_model #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 64,
    parameter integer AW    = 6
) (
    input  wire             rclk,
    input  wire             wclk,
    input  wire             wen_in,
    input  wire             ren_in,
    input  wire [   AW-1:0] waddr_in,
    input  wire [   AW-1:0] raddr_in,
    input  wire [WIDTH-1:0] wdata_in,
    input  wire [WIDTH-1:0] wmask_in,
    output reg  [WIDTH-1:0] rdata_out
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule

module fakeram7_64x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  5:0] addr_in,
    input  wire [255:0] wd_in,
    output wire [255:0] rd_out
);

  abd_fakeram_model #(
      .DEPTH(64),
      .WIDTH(256),
      .AW   (6)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_256x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  7:0] addr_in,
    input  wire [255:0] wd_in,
    output wire [255:0] rd_out
);

  abd_fakeram_model #(
      .DEPTH(256),
      .WIDTH(256),
      .AW   (8)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram_256x128 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  7:0] addr_in,
    input  wire [127:0] wd_in,
    output wire [127:0] rd_out
);

  abd_fakeram_model #(
      .DEPTH(256),
      .WIDTH(128),
      .AW   (8)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram_256x64 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [63:0] wd_in,
    output wire [63:0] rd_out
);

  abd_fakeram_model #(
      .DEPTH(256),
      .WIDTH(64),
      .AW   (8)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_256x32 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [31:0] wd_in,
    output wire [31:0] rd_out
);

  abd_fakeram_model #(
      .DEPTH(256),
      .WIDTH(32),
      .AW   (8)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_256x34 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [33:0] wd_in,
    output wire [33:0] rd_out
);

  abd_fakeram_model #(
      .DEPTH(256),
      .WIDTH(34),
      .AW   (8)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_128x64 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 6:0] addr_in,
    input  wire [63:0] wd_in,
    output wire [63:0] rd_out
);

  abd_fakeram_model #(
      .DEPTH(128),
      .WIDTH(64),
      .AW   (7)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_2048x39 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [10:0] addr_in,
    input  wire [38:0] wd_in,
    output wire [38:0] rd_out
);

  abd_fakeram_model #(
      .DEPTH(2048),
      .WIDTH(39),
      .AW   (11)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_64x21 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 5:0] addr_in,
    input  wire [20:0] wd_in,
    output wire [20:0] rd_out
);

  abd_fakeram_model #(
      .DEPTH(64),
      .WIDTH(21),
      .AW   (6)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram_64x22 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 5:0] addr_in,
    input  wire [21:0] wd_in,
    output wire [21:0] rd_out
);

  abd_fakeram_model #(
      .DEPTH(64),
      .WIDTH(22),
      .AW   (6)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_64x28 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 5:0] addr_in,
    input  wire [27:0] wd_in,
    output wire [27:0] rd_out
);

  abd_fakeram_model #(
      .DEPTH(64),
      .WIDTH(28),
      .AW   (6)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeregfile_64x64 (
    input  wire        rclk,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire        ren_in,
    input  wire [ 5:0] waddr_in,
    input  wire [ 5:0] raddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    output wire [63:0] rdata_out
);

  abd_fakeregfile_model #(
      .DEPTH(64),
      .WIDTH(64),
      .AW   (6)
  ) u_model (
      .rclk     (rclk),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .ren_in   (ren_in),
      .waddr_in (waddr_in),
      .raddr_in (raddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rdata_out(rdata_out)
  );

endmodule

module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire        ren_in,
    input  wire [ 6:0] waddr_in,
    input  wire [ 6:0] raddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    output wire [63:0] rdata_out
);

  abd_fakeregfile_model #(
      .DEPTH(128),
      .WIDTH(64),
      .AW   (7)
  ) u_model (
      .rclk     (rclk),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .ren_in   (ren_in),
      .waddr_in (waddr_in),
      .raddr_in (raddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rdata_out(rdata_out)
  );

endmodule

module fakeregfile_32x46 (
    input  wire        rclk,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire        ren_in,
    input  wire [ 4:0] waddr_in,
    input  wire [ 4:0] raddr_in,
    input  wire [45:0] wdata_in,
    input  wire [45:0] wmask_in,
    output wire [45:0] rdata_out
);

  abd_fakeregfile_model #(
      .DEPTH(32),
      .WIDTH(46),
      .AW   (5)
  ) u_model (
      .rclk     (rclk),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .ren_in   (ren_in),
      .waddr_in (waddr_in),
      .raddr_in (raddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rdata_out(rdata_out)
  );

endmodule
