// Master-side response stream: B descriptors, R descriptors and R data slots
// The stream is a 32-slot queue offered four slots at a time. An R descriptor
// takes its place in the queue when its first beat arrives and is filled in
// while the data slots of later beats queue behind it, so every data slot
// follows the descriptor naming its beat. B responses gather in a separate
// slot that joins the queue when it is full or has waited long enough.
`include "abd_defines.vh"
module abd_axi_master_rsp (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     flush,
    // read beats
    input  wire                     r_valid,
    input  wire [   `ABD_TAG_W-1:0] r_tag,
    input  wire [              1:0] r_resp,
    input  wire                     r_last,
    input  wire [              2:0] r_count,
    input  wire [5*`ABD_SLOT_W-1:0] r_slots,
    // write responses
    input  wire                     b_valid,
    output wire                     b_ready,
    input  wire [   `ABD_TAG_W-1:0] b_tag,
    input  wire [              1:0] b_resp,
    output wire [              5:0] used,
    // to the packer
    output wire [              2:0] am_rsp_count,
    output wire [ `ABD_WORD4_W-1:0] am_rsp_slots,
    output wire [              3:0] am_rsp_rdata,
    input  wire [              2:0] pk_rsp_take
);

  localparam integer DEPTH = 32;
  localparam [5:0] DEPTH_COUNT = 6'd32;
  localparam [3:0] R_MAX = `ABD_RD_MAX;
  localparam [3:0] B_MAX = `ABD_BD_MAX;
  localparam [4:0] R_BEHIND_MAX = 5'd24;
  // B responses wait at most this long for company, to save descriptor slots
  localparam [4:0] B_HOLD = 5'd16;

  reg [`ABD_SLOT_W-1:0] slot_reg[0:DEPTH-1];
  reg [DEPTH-1:0] rdata_reg;
  reg [DEPTH-1:0] ready_reg;
  reg [4:0] head_reg;
  reg [4:0] tail_reg;
  reg [5:0] used_reg;

  reg ropen_reg;
  reg [4:0] rpos_reg;
  reg [3:0] rcount_reg;
  reg [`ABD_SLOT_W-9:0] rdesc_reg;
  reg [3:0] bcount_reg;
  reg [`ABD_SLOT_W-9:0] bdesc_reg;
  reg [4:0] bage_reg;

  // R descriptor: seal it when full, when enough data waits behind it, or
  // when beats pause and the packer is about to reach it
  wire [4:0] behind = tail_reg - rpos_reg;
  wire [4:0] ahead = rpos_reg - head_reg;
  wire                   seal_r = ropen_reg && ((rcount_reg == R_MAX) || (behind >= R_BEHIND_MAX) ||
      (!r_valid && (ahead < 5'd4)));
  wire open_r = r_valid && (!ropen_reg || seal_r);
  wire append_r = r_valid && ropen_reg && !seal_r;
  wire [2:0] r_push = r_valid ? r_count + {2'd0, open_r} : 3'd0;
  wire [4:0] data_base = tail_reg + {4'd0, open_r};

  // B descriptor
  wire [6:0] b_room = {1'b0, used_reg} + {4'd0, r_push} + 7'd1;
  wire                   close_b = (bcount_reg != 4'd0) && ((bcount_reg == B_MAX) || (bage_reg >= B_HOLD)) &&
      (b_room <= {1'b0, DEPTH_COUNT});
  wire b_space = (bcount_reg != B_MAX) || close_b;
  wire take_b = b_valid && b_space;
  wire [4:0] b_pos = tail_reg + {2'd0, r_push};

  wire [8:0] r_entry = {r_last, r_resp, r_tag};
  wire [7:0] b_entry = {b_resp, b_tag};

  // Entry writes
  genvar e;
  generate
    for (e = 0; e < DEPTH; e = e + 1) begin : gen_entry
      wire [4:0] offset = e[4:0] - data_base;
      wire       data_we = r_valid && (offset < {2'd0, r_count});
      wire       seal_we = seal_r && (e[4:0] == rpos_reg);
      wire       open_we = open_r && (e[4:0] == tail_reg);
      wire       b_we = close_b && (e[4:0] == b_pos);

      always @(posedge clk) begin
        if (data_we) begin
          slot_reg[e] <= r_slots[`ABD_SLOT_W*offset+:`ABD_SLOT_W];
        end
        if (seal_we) begin
          slot_reg[e] <= {rdesc_reg, rcount_reg, `ABD_CT_RDESC};
        end
        if (b_we) begin
          slot_reg[e] <= {bdesc_reg, bcount_reg, `ABD_CT_BDESC};
        end
      end

      always @(posedge clk) begin
        if (!rst_n || flush) begin
          rdata_reg[e] <= 1'b0;
          ready_reg[e] <= 1'b0;
        end else if (data_we) begin
          rdata_reg[e] <= 1'b1;
          ready_reg[e] <= 1'b1;
        end else if (open_we) begin
          rdata_reg[e] <= 1'b0;
          ready_reg[e] <= 1'b0;
        end else if (seal_we || b_we) begin
          rdata_reg[e] <= 1'b0;
          ready_reg[e] <= 1'b1;
        end
      end
    end
  endgenerate

  // Pointers and open descriptors
  wire [5:0] pushes = {3'd0, r_push} + {5'd0, close_b};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      head_reg   <= 5'd0;
      tail_reg   <= 5'd0;
      used_reg   <= 6'd0;
      ropen_reg  <= 1'b0;
      rpos_reg   <= 5'd0;
      rcount_reg <= 4'd0;
      bcount_reg <= 4'd0;
      bage_reg   <= 5'd0;
    end else begin
      head_reg <= head_reg + {2'd0, pk_rsp_take};
      tail_reg <= tail_reg + pushes[4:0];
      used_reg <= used_reg + pushes - {3'd0, pk_rsp_take};
      if (open_r) begin
        ropen_reg  <= 1'b1;
        rpos_reg   <= tail_reg;
        rcount_reg <= 4'd1;
      end else if (append_r) begin
        rcount_reg <= rcount_reg + 1'b1;
      end else if (seal_r) begin
        ropen_reg  <= 1'b0;
        rcount_reg <= 4'd0;
      end
      if (close_b) begin
        bcount_reg <= {3'd0, take_b};
        bage_reg   <= 5'd0;
      end else begin
        bcount_reg <= bcount_reg + {3'd0, take_b};
        if (bcount_reg != 4'd0 && bage_reg != 5'd31) begin
          bage_reg <= bage_reg + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (open_r) begin
      rdesc_reg <= {{(`ABD_SLOT_W - 17) {1'b0}}, r_entry};
    end else if (append_r) begin
      rdesc_reg[9*rcount_reg+:9] <= r_entry;
    end
    if (take_b) begin
      if (close_b || bcount_reg == 4'd0) begin
        bdesc_reg <= {{(`ABD_SLOT_W - 16) {1'b0}}, b_entry};
      end else begin
        bdesc_reg[8*bcount_reg+:8] <= b_entry;
      end
    end
  end

  // Offer: ready slots from the head, up to four
  reg     [2:0] offer_count;
  reg           offer_stop;
  reg     [4:0] pos;
  integer       n;

  always @(*) begin
    offer_count = 3'd0;
    offer_stop  = 1'b0;
    for (n = 0; n < 4; n = n + 1) begin
      pos = head_reg + n[4:0];
      if (!offer_stop && ({3'd0, n[2:0]} < used_reg) && ready_reg[pos]) begin
        offer_count = offer_count + 1'b1;
      end else begin
        offer_stop = 1'b1;
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : gen_offer
      wire [4:0] at = head_reg + g[4:0];
      assign am_rsp_slots[`ABD_SLOT_W*g+:`ABD_SLOT_W] = slot_reg[at];
      assign am_rsp_rdata[g] = rdata_reg[at] && (g[2:0] < offer_count);
    end
  endgenerate

  assign am_rsp_count = rst_n ? offer_count : 3'd0;
  assign b_ready      = b_space && rst_n;
  assign used         = used_reg;

endmodule
