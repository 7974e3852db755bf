// Stream receive buffer for one class
`include "abd_defines.vh"
// Slots of the class arrive half a flit per cycle and are written straight
// into eight slot banks, bank = slot number mod 8, so a message is four banks
// of one row and up to eight slots a cycle never meet on a bank. A flush only
// moves the slot pointer back to the message boundary. The read register of
// the banks is the master port's output stage.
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

  localparam integer BANKS = 8;
  localparam integer SW = `ABD_SLOT_W;
  localparam integer MSGS = `ABD_STQ_MSGS;
  localparam integer ROWS = MSGS / 2;
  localparam integer ROW_AW = $clog2(ROWS);
  localparam integer MSG_PTR_W = ROW_AW + 2;
  localparam integer SLOT_PTR_W = MSG_PTR_W + 2;

  // Compress the class's slots of the half to the bottom: each moves down by
  // the number of other slots below it, one bit of that distance per stage.
  reg     [              3:0] count;
  reg     [              2:0] others;
  reg     [ 3*HALF_SLOTS-1:0] gap;
  reg     [HALF_SLOTS*SW-1:0] squeezed;
  reg     [ 3*HALF_SLOTS-1:0] squeezed_gap;
  reg     [   HALF_SLOTS-1:0] squeezed_mask;
  integer                     i;
  integer                     k;

  always @* begin
    count  = 4'd0;
    others = 3'd0;
    for (i = 0; i < HALF_SLOTS; i = i + 1) begin
      gap[3*i+:3] = others;
      count       = count + {3'd0, half_mask[i]};
      others      = others + {2'd0, !half_mask[i]};
    end
  end

  always @* begin
    squeezed      = half_slots;
    squeezed_gap  = gap;
    squeezed_mask = half_mask;
    for (k = 0; k < 3; k = k + 1) begin
      for (i = 0; i < HALF_SLOTS; i = i + 1) begin
        if (i + (1 << k) < HALF_SLOTS && squeezed_mask[i+(1<<k)] && squeezed_gap[3*(i+(1<<k))+k]) begin
          squeezed[SW*i+:SW]   = squeezed[SW*(i+(1<<k))+:SW];
          squeezed_gap[3*i+:3] = squeezed_gap[3*(i+(1<<k))+:3];
          squeezed_mask[i]     = 1'b1;
        end else if (squeezed_gap[3*i+k]) begin
          squeezed_mask[i] = 1'b0;
        end
      end
    end
  end

  // Rotate to the write pointer: squeezed slot k goes to bank ptr + k
  reg  [SLOT_PTR_W-1:0] slot_ptr_reg;
  wire [           2:0] wbank = slot_ptr_reg[2:0];
  reg  [  BANKS*SW-1:0] rotated;

  always @* begin
    rotated = squeezed;
    if (wbank[0]) rotated = {rotated[(BANKS-1)*SW-1:0], rotated[BANKS*SW-1-:SW]};
    if (wbank[1]) rotated = {rotated[(BANKS-2)*SW-1:0], rotated[BANKS*SW-1-:2*SW]};
    if (wbank[2]) rotated = {rotated[(BANKS-4)*SW-1:0], rotated[BANKS*SW-1-:4*SW]};
  end

  wire [SLOT_PTR_W-1:0] slot_ptr_sum = slot_ptr_reg + {{(SLOT_PTR_W - 4) {1'b0}}, count};
  wire [ MSG_PTR_W-1:0] msg_ptr = slot_ptr_reg[SLOT_PTR_W-1:2];
  wire [           1:0] done = slot_ptr_sum[3:2] - slot_ptr_reg[3:2];
  wire [     BANKS-1:0] wrapped = (8'd1 << wbank) - 8'd1;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_ptr_reg <= {SLOT_PTR_W{1'b0}};
    end else if (clear_partial) begin
      slot_ptr_reg <= {slot_ptr_sum[SLOT_PTR_W-1:2], 2'b00};
    end else begin
      slot_ptr_reg <= slot_ptr_sum;
    end
  end

  // Read side
  reg  [MSG_PTR_W-1:0] rd_ptr_reg;
  reg                  out_valid_reg;
  reg                  out_half_reg;
  reg  [MSG_PTR_W-1:0] used_reg;
  wire [MSG_PTR_W-1:0] stored = msg_ptr - rd_ptr_reg;
  wire                 issue = (stored != {MSG_PTR_W{1'b0}}) && (!out_valid_reg || m_stream_ready);
  wire                 read_half = rd_ptr_reg[0];
  wire [   ROW_AW-1:0] read_row = rd_ptr_reg[ROW_AW:1];
  wire [ BANKS*SW-1:0] bank_rdata;
  wire                 pop;

  // Slot banks
  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      wire [2:0] lane = b[2:0] - wbank;
      wire [ROW_AW-1:0] row = slot_ptr_reg[ROW_AW+2:3] + {{(ROW_AW - 1) {1'b0}}, wrapped[b]};

      abd_ram_1r1w #(
          .DEPTH(ROWS),
          .WIDTH(SW),
          .AW   (ROW_AW)
      ) u_bank (
          .clk  (clk),
          .we   ({1'b0, lane} < count),
          .waddr(row),
          .wdata(rotated[SW*b+:SW]),
          .re   (issue && (read_half == ((b >= BANKS / 2) ? 1'b1 : 1'b0))),
          .raddr(read_row),
          .rdata(bank_rdata[SW*b+:SW])
      );
    end
  endgenerate

  // Output stage. A message whose last slot was written in one cycle can be
  // read in the next, and the read register holds it until it is taken.
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr_reg    <= {MSG_PTR_W{1'b0}};
      out_valid_reg <= 1'b0;
    end else begin
      rd_ptr_reg <= rd_ptr_reg + {{(MSG_PTR_W - 1) {1'b0}}, issue};
      if (issue) begin
        out_valid_reg <= 1'b1;
      end else if (m_stream_ready) begin
        out_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      out_half_reg <= read_half;
    end
  end

  assign m_stream_valid = rst_n && out_valid_reg;
  assign m_stream_data  = out_half_reg ? bank_rdata[BANKS*SW-1:BANKS*SW/2] :
      bank_rdata[BANKS*SW/2-1:0];
  assign pop = m_stream_valid && m_stream_ready;

  // Messages held, from completion to the master port
  always @(posedge clk) begin
    if (!rst_n) begin
      used_reg <= {MSG_PTR_W{1'b0}};
    end else begin
      used_reg <= used_reg + {{(MSG_PTR_W - 2) {1'b0}}, done} - {{(MSG_PTR_W - 1) {1'b0}}, pop};
    end
  end

  assign st_rcv_free = {{(`ABD_CR_FREE_W - 1) {1'b0}}, pop};
  assign st_rcv_used = {{(`ABD_CR_W - MSG_PTR_W) {1'b0}}, used_reg};

endmodule
