// Request queue taking up to two messages a cycle, banked by entry parity
// Each entry also holds the W-buffer count at which its write data is
// complete. Because W data arrives in AW order, the complete entries are
// always a prefix of the queue, and a flush can keep exactly that prefix.
module abd_axi_master_reqq #(
    parameter integer WIDTH = 128,
    parameter integer DEPTH = 32,
    parameter integer AW    = 5,
    parameter integer CNT_W = 11
) (
    input  wire             clk,
    input  wire             rst_n,
    // pushes, second only with the first
    input  wire             push0,
    input  wire [WIDTH-1:0] push0_data,
    input  wire [CNT_W-1:0] push0_end,
    input  wire             push1,
    input  wire [WIDTH-1:0] push1_data,
    input  wire [CNT_W-1:0] push1_end,
    // head
    input  wire             pop,
    output wire             head_valid,
    output wire [WIDTH-1:0] head_data,
    output wire [CNT_W-1:0] head_end,
    output wire             head_old,
    output wire [     AW:0] count,
    // flush support
    input  wire             mark_old,
    input  wire [CNT_W-1:0] written,
    output wire [     AW:0] complete_count,
    output wire [CNT_W-1:0] complete_end,
    input  wire             truncate,
    input  wire [     AW:0] truncate_keep
);

  localparam integer HALF = DEPTH / 2;

  reg  [WIDTH-1:0] even_reg                                                 [ 0:HALF-1];
  reg  [WIDTH-1:0] odd_reg                                                  [ 0:HALF-1];
  reg  [CNT_W-1:0] end_reg                                                  [0:DEPTH-1];
  reg  [DEPTH-1:0] old_reg;
  reg  [   AW-1:0] rd_reg;
  reg  [   AW-1:0] wr_reg;
  reg  [     AW:0] count_reg;

  wire [   AW-1:0] wr_next = wr_reg + 1'b1;
  wire [   AW-1:0] rd_next = rd_reg + 1'b1;
  wire             do_pop = pop && (count_reg != {(AW + 1) {1'b0}});
  wire [      1:0] pushes = {1'b0, push0} + {1'b0, push0 && push1};

  // Payload banks. The two pushes of a cycle always land in different banks,
  // so each bank has one write port fed by whichever push falls in it.
  wire             even_first = !wr_reg[0];
  wire             even_write = push0 && (even_first || push1);
  wire             odd_write = push0 && (!even_first || push1);
  wire [   AW-2:0] even_row = even_first ? wr_reg[AW-1:1] : wr_next[AW-1:1];
  wire [   AW-2:0] odd_row = even_first ? wr_next[AW-1:1] : wr_reg[AW-1:1];
  wire [WIDTH-1:0] even_data = even_first ? push0_data : push1_data;
  wire [WIDTH-1:0] odd_data = even_first ? push1_data : push0_data;

  always @(posedge clk) begin
    if (even_write) begin
      even_reg[even_row] <= even_data;
    end
    if (odd_write) begin
      odd_reg[odd_row] <= odd_data;
    end
    if (push0) begin
      end_reg[wr_reg] <= push0_end;
    end
    if (push0 && push1) begin
      end_reg[wr_next] <= push1_end;
    end
  end

  // Pointers and old marks
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_reg    <= {AW{1'b0}};
      wr_reg    <= {AW{1'b0}};
      count_reg <= {(AW + 1) {1'b0}};
      old_reg   <= {DEPTH{1'b0}};
    end else if (truncate) begin
      wr_reg    <= rd_reg + truncate_keep[AW-1:0];
      count_reg <= truncate_keep;
    end else begin
      if (mark_old) begin
        old_reg <= {DEPTH{1'b1}};
      end
      if (push0) begin
        old_reg[wr_reg] <= 1'b0;
      end
      if (push0 && push1) begin
        old_reg[wr_next] <= 1'b0;
      end
      wr_reg    <= wr_reg + {{(AW - 2) {1'b0}}, pushes};
      rd_reg    <= do_pop ? rd_next : rd_reg;
      count_reg <= count_reg + {{(AW - 1) {1'b0}}, pushes} - {{AW{1'b0}}, do_pop};
    end
  end

  // Complete prefix: entries whose end count has been written
  reg     [     AW:0] done_count;
  reg     [   AW-1:0] offset;
  reg     [CNT_W-1:0] behind;
  integer             i;

  always @(*) begin
    done_count = {(AW + 1) {1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      offset = i[AW-1:0] - rd_reg;
      behind = written - end_reg[i];
      if (({1'b0, offset} < count_reg) && !behind[CNT_W-1]) begin
        done_count = done_count + 1'b1;
      end
    end
  end

  wire [AW-1:0] last_done = rd_reg + done_count[AW-1:0] - 1'b1;

  assign complete_count = done_count;
  assign complete_end   = end_reg[last_done];
  assign head_valid     = (count_reg != {(AW + 1) {1'b0}});
  assign head_data      = rd_reg[0] ? odd_reg[rd_reg[AW-1:1]] : even_reg[rd_reg[AW-1:1]];
  assign head_end       = end_reg[rd_reg];
  assign head_old       = old_reg[rd_reg];
  assign count          = count_reg;

endmodule
