// Request queue taking up to two messages a cycle, payloads in register files
// Payloads alternate between an even and an odd register file, so the two
// pushes of a cycle always go to different files. The oldest two entries are
// held in flops ahead of the files, and a push into a queue with nothing left
// to read goes straight into them, so the head is there one cycle after the
// push as with a flop array. End counts and old marks stay in flops, because
// the flush compares every end count at once. The AR queue has no end counts.
module abd_axi_master_reqq #(
    parameter integer WIDTH = 128,
    parameter integer DEPTH = 32,
    parameter integer AW    = 5,
    parameter integer CNT_W = 11,
    // entries carry end counts (the AW queue)
    parameter integer ENDS  = 1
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

  reg [DEPTH-1:0] old_reg;
  reg [AW-1:0] rd_reg;
  reg [AW-1:0] wr_reg;
  reg [AW:0] count_reg;

  wire [AW-1:0] wr_next = wr_reg + 1'b1;
  wire [AW-1:0] rd_next = rd_reg + 1'b1;
  wire [1:0] pushes = {1'b0, push0} + {1'b0, push0 && push1};

  // Payload files. Each has one write port fed by whichever push falls in it.
  wire even_first = !wr_reg[0];
  wire even_write = push0 && (even_first || push1);
  wire odd_write = push0 && (!even_first || push1);
  wire [AW-2:0] even_row = even_first ? wr_reg[AW-1:1] : wr_next[AW-1:1];
  wire [AW-2:0] odd_row = even_first ? wr_next[AW-1:1] : wr_reg[AW-1:1];
  wire [WIDTH-1:0] even_data = even_first ? push0_data : push1_data;
  wire [WIDTH-1:0] odd_data = even_first ? push1_data : push0_data;

  // Read ahead state: entries fetched and not yet popped, at most two
  reg [AW-1:0] fetch_reg;
  reg [1:0] held_count_reg;
  reg landing_reg;
  reg landing_odd_reg;
  reg [WIDTH-1:0] first_held_reg;
  reg [WIDTH-1:0] second_held_reg;
  wire [1:0] ahead = held_count_reg + {1'b0, landing_reg};
  wire all_fetched = (count_reg == {{(AW - 1) {1'b0}}, ahead});
  wire fetch = !truncate && (ahead != 2'd2) && !all_fetched;
  wire [WIDTH-1:0] even_rdata;
  wire [WIDTH-1:0] odd_rdata;

  // Pushes into a queue with nothing left to read skip the files, as far as
  // the read-ahead has room. They are still written, a refetch reads them.
  wire [1:0] bypass_room = 2'd2 - ahead;
  wire [1:0] bypass = !all_fetched ? 2'd0 : (pushes < bypass_room) ? pushes : bypass_room;

  abd_ram_1r1w #(
      .DEPTH(HALF),
      .WIDTH(WIDTH),
      .AW   (AW - 1)
  ) u_even (
      .clk  (clk),
      .we   (even_write),
      .waddr(even_row),
      .wdata(even_data),
      .re   (fetch && !fetch_reg[0]),
      .raddr(fetch_reg[AW-1:1]),
      .rdata(even_rdata)
  );

  abd_ram_1r1w #(
      .DEPTH(HALF),
      .WIDTH(WIDTH),
      .AW   (AW - 1)
  ) u_odd (
      .clk  (clk),
      .we   (odd_write),
      .waddr(odd_row),
      .wdata(odd_data),
      .re   (fetch && fetch_reg[0]),
      .raddr(fetch_reg[AW-1:1]),
      .rdata(odd_rdata)
  );

  // The head is the oldest held entry, or the read landing in this cycle
  wire [WIDTH-1:0] landed = landing_odd_reg ? odd_rdata : even_rdata;
  wire             head_here = (held_count_reg != 2'd0) || landing_reg;
  wire             do_pop = pop && head_here;
  wire [      1:0] held_next = ahead + bypass - {1'b0, do_pop};

  // A truncate that cuts into the fetched entries drops them all, and the
  // kept ones are read again. Pops and pushes never come with a truncate.
  wire             refetch = truncate && ({{(AW - 1) {1'b0}}, ahead} > truncate_keep);

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_reg      <= {AW{1'b0}};
      held_count_reg <= 2'd0;
      landing_reg    <= 1'b0;
    end else if (refetch) begin
      fetch_reg      <= rd_reg;
      held_count_reg <= 2'd0;
      landing_reg    <= 1'b0;
    end else begin
      fetch_reg      <= fetch_reg + {{(AW - 1) {1'b0}}, fetch} + {{(AW - 2) {1'b0}}, bypass};
      held_count_reg <= held_next;
      landing_reg    <= fetch;
    end
  end

  always @(posedge clk) begin
    if (fetch) begin
      landing_odd_reg <= fetch_reg[0];
    end
  end

  // Entries in queue order: held, landing, bypassed pushes. The bypass
  // never fills the read-ahead past two, so a pop leaves at most one held.
  wire [2:0] held_and_landing = {held_count_reg, landing_reg};
  reg [WIDTH-1:0] entry0;
  reg [WIDTH-1:0] entry1;

  always @(*) begin
    entry0 = (held_count_reg != 2'd0) ? first_held_reg : landing_reg ? landed : push0_data;
    case (held_and_landing)
      3'b000:  entry1 = push1_data;
      3'b001:  entry1 = push0_data;
      3'b010:  entry1 = push0_data;
      3'b011:  entry1 = landed;
      default: entry1 = second_held_reg;
    endcase
  end

  always @(posedge clk) begin
    if (held_next != 2'd0) begin
      first_held_reg <= do_pop ? entry1 : entry0;
    end
    if (held_next == 2'd2) begin
      second_held_reg <= entry1;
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

  // End counts and the complete prefix
  generate
    if (ENDS != 0) begin : gen_ends
      reg     [CNT_W-1:0] end_reg    [0:DEPTH-1];
      reg     [     AW:0] done_count;
      reg     [   AW-1:0] offset;
      reg     [CNT_W-1:0] behind;
      integer             i;

      always @(posedge clk) begin
        if (push0) begin
          end_reg[wr_reg] <= push0_end;
        end
        if (push0 && push1) begin
          end_reg[wr_next] <= push1_end;
        end
      end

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
      assign head_end       = end_reg[rd_reg];
    end else begin : gen_no_ends
      wire unused_ends = ^{push0_end, push1_end, written};

      assign complete_count = {(AW + 1) {1'b0}};
      assign complete_end   = {CNT_W{1'b0}};
      assign head_end       = {CNT_W{1'b0}};
    end
  endgenerate

  assign head_valid = head_here;
  assign head_data  = (held_count_reg != 2'd0) ? first_held_reg : landed;
  assign head_old   = old_reg[rd_reg];
  assign count      = count_reg;

endmodule
