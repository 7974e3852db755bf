// Stream receive assembly and message buffer for one class
`include "abd_defines.vh"
// Slots of the class arrive half a flit per cycle and join the up to three
// slots left from before. Every complete message is written to one of two
// RAM banks by message parity, so the two messages a cycle can finish never
// meet on a port. The master port is fed from a three-entry prefetch FIFO.
module abd_stream_rx #(
    parameter integer HALF_SLOTS = 8
) (
    input  wire                              clk,
    input  wire                              rst_n,
    // half flit from the receive bus
    input  wire [            HALF_SLOTS-1:0] half_mask,
    input  wire [HALF_SLOTS*`ABD_SLOT_W-1:0] half_slots,
    input  wire                              clear_partial,
    // stream master port
    output wire                              m_stream_valid,
    input  wire                              m_stream_ready,
    output wire [         `ABD_STREAM_W-1:0] m_stream_data,
    // receive buffer credits
    output wire [        `ABD_CR_FREE_W-1:0] st_rcv_free,
    output wire [             `ABD_CR_W-1:0] st_rcv_used
);

  localparam integer MSG_SLOTS = 4;
  localparam integer JOIN_SLOTS = HALF_SLOTS + MSG_SLOTS - 1;
  localparam integer LEFT_SLOTS = MSG_SLOTS - 1;
  localparam integer SW = `ABD_SLOT_W;
  localparam integer MW = `ABD_STREAM_W;
  localparam integer MSGS = `ABD_STQ_MSGS;
  localparam integer BANK_DEPTH = MSGS / 2;
  localparam integer BANK_AW = $clog2(BANK_DEPTH);
  localparam integer PTR_W = BANK_AW + 2;
  localparam integer OUT_DEPTH = 3;
  localparam integer USED_W = PTR_W;

  // Assembly state
  reg     [              1:0] left_count_reg;
  reg     [LEFT_SLOTS*SW-1:0] left_slots_reg;
  reg     [        PTR_W-1:0] asm_ptr_reg;

  // Bank write stage
  reg                         bank0_we_reg;
  reg                         bank1_we_reg;
  reg     [      BANK_AW-1:0] bank0_addr_reg;
  reg     [      BANK_AW-1:0] bank1_addr_reg;
  reg     [           MW-1:0] bank0_data_reg;
  reg     [           MW-1:0] bank1_data_reg;
  reg     [        PTR_W-1:0] commit_ptr_reg;

  // Read side
  reg     [        PTR_W-1:0] rd_ptr_reg;
  reg                         inflight_reg;
  reg                         inflight_bank_reg;
  reg     [       USED_W-1:0] used_reg;

  wire    [           MW-1:0] bank0_rdata;
  wire    [           MW-1:0] bank1_rdata;
  wire    [              2:0] out_count;
  wire                        out_valid;
  wire                        out_ready;
  wire                        pop;

  // Join leftover and new slots
  reg     [ 4*HALF_SLOTS-1:0] position;
  reg     [              3:0] total;
  reg     [JOIN_SLOTS*SW-1:0] joined;
  integer                     i;
  integer                     j;

  always @* begin
    total = {2'd0, left_count_reg};
    for (i = 0; i < HALF_SLOTS; i = i + 1) begin
      position[4*i+:4] = total;
      total = total + {3'd0, half_mask[i]};
    end
  end

  always @* begin
    joined = {(JOIN_SLOTS * SW) {1'b0}};
    for (j = 0; j < LEFT_SLOTS; j = j + 1) begin
      if (j < left_count_reg) begin
        joined[SW*j+:SW] = left_slots_reg[SW*j+:SW];
      end
    end
    // Slot i can only land at i + 3 or below, so higher pairs are left out
    for (j = 0; j < JOIN_SLOTS; j = j + 1) begin
      for (i = 0; i < HALF_SLOTS; i = i + 1) begin
        if (j <= i + LEFT_SLOTS && half_mask[i] && position[4*i+:4] == j[3:0]) begin
          joined[SW*j+:SW] = joined[SW*j+:SW] | half_slots[SW*i+:SW];
        end
      end
    end
  end

  wire [              1:0] done = total[3:2];
  wire [         2*MW-1:0] done_msgs = joined[2*MW-1:0];
  wire                     first_bank = asm_ptr_reg[0];
  wire [      BANK_AW-1:0] first_addr = asm_ptr_reg[BANK_AW:1];
  wire [      BANK_AW-1:0] second_addr = first_addr + {{(BANK_AW - 1) {1'b0}}, first_bank};
  reg  [LEFT_SLOTS*SW-1:0] left_next;

  always @* begin
    case (done)
      2'd0: left_next = joined[LEFT_SLOTS*SW-1:0];
      2'd1: left_next = joined[MSG_SLOTS*SW+:LEFT_SLOTS*SW];
      default: left_next = joined[2*MSG_SLOTS*SW+:LEFT_SLOTS*SW];
    endcase
  end

  // Assembly registers
  always @(posedge clk) begin
    if (!rst_n) begin
      left_count_reg <= 2'd0;
      asm_ptr_reg    <= {PTR_W{1'b0}};
      bank0_we_reg   <= 1'b0;
      bank1_we_reg   <= 1'b0;
      commit_ptr_reg <= {PTR_W{1'b0}};
    end else begin
      left_count_reg <= clear_partial ? 2'd0 : total[1:0];
      asm_ptr_reg    <= asm_ptr_reg + {{(PTR_W - 2) {1'b0}}, done};
      bank0_we_reg   <= (done == 2'd2) || (done == 2'd1 && !first_bank);
      bank1_we_reg   <= (done == 2'd2) || (done == 2'd1 && first_bank);
      commit_ptr_reg <= asm_ptr_reg;
    end
  end

  always @(posedge clk) begin
    left_slots_reg <= left_next;
    if (first_bank) begin
      bank0_addr_reg <= second_addr;
      bank0_data_reg <= done_msgs[MW+:MW];
      bank1_addr_reg <= first_addr;
      bank1_data_reg <= done_msgs[0+:MW];
    end else begin
      bank0_addr_reg <= first_addr;
      bank0_data_reg <= done_msgs[0+:MW];
      bank1_addr_reg <= second_addr;
      bank1_data_reg <= done_msgs[MW+:MW];
    end
  end

  // Message banks
  wire               issue;
  wire               read_bank = rd_ptr_reg[0];
  wire [BANK_AW-1:0] read_addr = rd_ptr_reg[BANK_AW:1];

  abd_ram_1r1w #(
      .DEPTH(BANK_DEPTH),
      .WIDTH(MW),
      .AW   (BANK_AW)
  ) u_bank0 (
      .clk  (clk),
      .we   (bank0_we_reg),
      .waddr(bank0_addr_reg),
      .wdata(bank0_data_reg),
      .re   (issue && !read_bank),
      .raddr(read_addr),
      .rdata(bank0_rdata)
  );

  abd_ram_1r1w #(
      .DEPTH(BANK_DEPTH),
      .WIDTH(MW),
      .AW   (BANK_AW)
  ) u_bank1 (
      .clk  (clk),
      .we   (bank1_we_reg),
      .waddr(bank1_addr_reg),
      .wdata(bank1_data_reg),
      .re   (issue && read_bank),
      .raddr(read_addr),
      .rdata(bank1_rdata)
  );

  // Prefetch into the output FIFO. A read is issued only while the FIFO
  // and the read in flight leave room, so the FIFO never refuses a push.
  wire [PTR_W-1:0] stored = commit_ptr_reg - rd_ptr_reg;
  wire [      2:0] claimed = out_count + {2'd0, inflight_reg};

  assign issue = (stored != {PTR_W{1'b0}}) && (claimed < OUT_DEPTH[2:0]);

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr_reg        <= {PTR_W{1'b0}};
      inflight_reg      <= 1'b0;
      inflight_bank_reg <= 1'b0;
    end else begin
      rd_ptr_reg        <= rd_ptr_reg + {{(PTR_W - 1) {1'b0}}, issue};
      inflight_reg      <= issue;
      inflight_bank_reg <= read_bank;
    end
  end

  abd_fifo #(
      .WIDTH(MW),
      .DEPTH(OUT_DEPTH),
      .AW   (2)
  ) u_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (1'b0),
      .s_valid(inflight_reg),
      .s_ready(out_ready),
      .s_data (inflight_bank_reg ? bank1_rdata : bank0_rdata),
      .m_valid(out_valid),
      .m_ready(m_stream_ready),
      .m_data (m_stream_data),
      .count  (out_count)
  );

  assign m_stream_valid = rst_n && out_valid;
  assign pop = m_stream_valid && m_stream_ready;

  // Messages held, from assembly to the master port
  always @(posedge clk) begin
    if (!rst_n) begin
      used_reg <= {USED_W{1'b0}};
    end else begin
      used_reg <= used_reg + {{(USED_W - 2) {1'b0}}, done} - {{(USED_W - 1) {1'b0}}, pop};
    end
  end

  assign st_rcv_free = {{(`ABD_CR_FREE_W - 1) {1'b0}}, pop};
  assign st_rcv_used = {{(`ABD_CR_W - USED_W) {1'b0}}, used_reg};

  wire unused_ready = out_ready;

endmodule
