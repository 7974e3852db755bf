// Master-side response stream: B descriptors, R descriptors and R data slots
// R data slots wait in a 32-slot data queue and sealed descriptors in an
// 8-entry descriptor queue. An R descriptor collects the beats that arrive
// at one a cycle and is sealed with its follow count once its data is queued
// (16 data slots or 12 entries, or a pause in the beats). The offer merges
// the two queues: the data still owed by the last descriptor taken, then at
// most one new descriptor and its data, up to eight slots a cycle.
`include "abd_defines.vh"
module abd_axi_master_rsp (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       flush,
    // read beats
    input  wire                       r_valid,
    input  wire [     `ABD_TAG_W-1:0] r_tag,
    input  wire [                1:0] r_resp,
    input  wire                       r_last,
    input  wire [                2:0] r_count,
    input  wire [  5*`ABD_SLOT_W-1:0] r_slots,
    // write responses
    input  wire                       b_valid,
    output wire                       b_ready,
    input  wire [     `ABD_TAG_W-1:0] b_tag,
    input  wire [                1:0] b_resp,
    // queue levels for the R path
    output wire [                5:0] data_used,
    output wire [                3:0] desc_used,
    // to the packer
    output wire [                3:0] am_rsp_count,
    output wire [   `ABD_WORD8_W-1:0] am_rsp_slots,
    output wire [`ABD_WIDE_SLOTS-1:0] am_rsp_rdata,
    input  wire [                3:0] pk_rsp_take
);

  localparam integer SLOT_W = `ABD_SLOT_W;
  localparam integer DATA_DEPTH = 32;
  localparam integer DESC_DEPTH = 8;
  localparam integer OFFER = `ABD_WIDE_SLOTS;
  localparam integer FOLLOW_W = `ABD_RD_FOLLOW_W;
  localparam integer R_ENTRIES_W = `ABD_RD_ENTRY_W * `ABD_RD_MAX;
  localparam integer B_ENTRIES_W = `ABD_BD_ENTRY_W * `ABD_BD_MAX;
  localparam [3:0] R_MAX = `ABD_RD_MAX;
  localparam [3:0] B_MAX = `ABD_BD_MAX;
  // Sixteen data slots are one 256-byte burst, one descriptor in 17 slots
  localparam [FOLLOW_W-1:0] R_SEAL_FOLLOW = 6'd16;
  // B responses wait at most this long for company, to save descriptor slots
  localparam [4:0] B_HOLD = 5'd16;
  // A B descriptor leaves two descriptor entries for the R side
  localparam [3:0] B_DESC_LIMIT = 4'd5;

  // Queues
  localparam integer LANES = 8;
  localparam integer ROWS = DATA_DEPTH / LANES;
  reg [SLOT_W-1:0] data_reg[0:DATA_DEPTH-1];
  reg [4:0] data_head_reg;
  reg [4:0] data_tail_reg;
  reg [5:0] data_used_reg;
  reg [SLOT_W-1:0] desc_reg[0:DESC_DEPTH-1];
  reg [2:0] desc_head_reg;
  reg [2:0] desc_tail_reg;
  reg [3:0] desc_used_reg;
  reg [FOLLOW_W-1:0] owed_reg;

  // Descriptors being filled
  reg ropen_reg;
  reg [3:0] rcount_reg;
  reg [FOLLOW_W-1:0] rfollow_reg;
  reg [R_ENTRIES_W-1:0] rdesc_reg;
  reg [3:0] bcount_reg;
  reg [B_ENTRIES_W-1:0] bdesc_reg;
  reg [4:0] bage_reg;

  // R descriptor: sealed when full, when 16 data slots are queued for it, or
  // when the beats pause
  wire seal_r = ropen_reg && ((rcount_reg == R_MAX) || (rfollow_reg >= R_SEAL_FOLLOW) || !r_valid);
  wire open_r = r_valid && (!ropen_reg || seal_r);
  wire append_r = r_valid && ropen_reg && !seal_r;

  // B descriptor
  wire close_b = (bcount_reg != 4'd0) && ((bcount_reg == B_MAX) || (bage_reg >= B_HOLD)) &&
      (desc_used_reg <= B_DESC_LIMIT);
  wire b_space = (bcount_reg != B_MAX) || close_b;
  wire take_b = b_valid && b_space;

  wire [`ABD_RD_ENTRY_W-1:0] r_entry = {r_last, r_resp, r_tag};
  wire [`ABD_BD_ENTRY_W-1:0] b_entry = {b_resp, b_tag};
  wire [SLOT_W-1:0] r_desc_slot = {
    {(SLOT_W - 8 - R_ENTRIES_W - FOLLOW_W) {1'b0}},
    rfollow_reg,
    rdesc_reg,
    rcount_reg,
    `ABD_CT_RDESC
  };
  wire [SLOT_W-1:0] b_desc_slot = {bdesc_reg, bcount_reg, `ABD_CT_BDESC};

  // Offer: owed data first, then one descriptor and as much of its data as fits
  wire [SLOT_W-1:0] desc_head = desc_reg[desc_head_reg];
  wire desc_ready = (desc_used_reg != 4'd0);
  wire [FOLLOW_W-1:0] head_follow = (desc_head[3:0] == `ABD_CT_RDESC) ?
      desc_head[`ABD_RD_FOLLOW] : {FOLLOW_W{1'b0}};
  wire owed_fits = (owed_reg < OFFER[FOLLOW_W-1:0]);
  wire [3:0] owed_part = owed_fits ? owed_reg[3:0] : OFFER[3:0];
  wire offer_desc = owed_fits && desc_ready;
  wire [3:0] room_after = OFFER[3:0] - owed_part - 4'd1;
  wire [3:0] follow_part = ({2'd0, room_after} < head_follow) ? room_after : head_follow[3:0];
  wire [3:0] offer_count = owed_part + (offer_desc ? 4'd1 + follow_part : 4'd0);

  // Queue slot n lives in lane n mod 8, row (n / 8) mod 4. Every lane offers
  // its oldest slot and a rotation by the head puts them in queue order, so
  // no offered slot needs a 32-way multiplexer.
  wire [LANES*SLOT_W-1:0] lane_heads;
  wire [2*LANES*SLOT_W-1:0] lanes_twice = {lane_heads, lane_heads};
  wire [2*LANES*SLOT_W-1:0] lanes_rotated = lanes_twice >> {data_head_reg[2:0], 7'd0};
  wire [(2*LANES-OFFER)*SLOT_W-1:0] unused_rotated = lanes_rotated[2*LANES*SLOT_W-1:OFFER*SLOT_W];

  // Slot g after a descriptor is queue slot g-1, so each queue slot is read once
  wire [SLOT_W-1:0] queue_slot[0:OFFER-1];

  genvar g;
  generate
    for (g = 0; g < OFFER; g = g + 1) begin : gen_offer
      wire owed_slot = (g[3:0] < owed_part);
      wire is_desc = offer_desc && (g[3:0] == owed_part);

      assign queue_slot[g]   = lanes_rotated[SLOT_W*g+:SLOT_W];
      assign am_rsp_rdata[g] = (g[3:0] < offer_count) && !is_desc;
      if (g == 0) begin : gen_first
        assign am_rsp_slots[SLOT_W*g+:SLOT_W] = owed_slot ? queue_slot[g] : desc_head;
      end else begin : gen_later
        assign am_rsp_slots[SLOT_W*g+:SLOT_W] = owed_slot ? queue_slot[g] :
            is_desc ? desc_head : queue_slot[g-1];
      end
    end
  endgenerate

  // Taken slots
  wire took_desc = offer_desc && (pk_rsp_take > owed_part);
  wire [3:0] data_pop = pk_rsp_take - {3'd0, took_desc};
  wire [FOLLOW_W-1:0] owed_next = took_desc ?
      head_follow - ({2'd0, pk_rsp_take} - {2'd0, owed_part} - 6'd1) :
      owed_reg - {2'd0, pk_rsp_take};

  // Queue writes
  wire [2:0] desc_pushes = {2'd0, seal_r} + {2'd0, close_b};
  wire [2:0] b_at = desc_tail_reg + {2'd0, seal_r};

  always @(posedge clk) begin
    if (seal_r) begin
      desc_reg[desc_tail_reg] <= r_desc_slot;
    end
    if (close_b) begin
      desc_reg[b_at] <= b_desc_slot;
    end
  end

  // Lanes: beat slot i goes to lane (tail + i) mod 8
  genvar lane;
  genvar row;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : gen_lane
      wire [3:0] write_gap = {1'b0, lane[2:0]} - {1'b0, data_tail_reg[2:0]};
      wire [3:0] read_gap = {1'b0, lane[2:0]} - {1'b0, data_head_reg[2:0]};
      wire [2:0] unused_read_gap = read_gap[2:0];
      wire [2:0] pick = write_gap[2:0];
      wire write = r_valid && (pick < r_count);
      wire [1:0] write_row = data_tail_reg[4:3] + {1'b0, write_gap[3]};
      wire [1:0] read_row = data_head_reg[4:3] + {1'b0, read_gap[3]};
      reg [SLOT_W-1:0] write_slot;

      always @(*) begin
        case (pick)
          3'd0: write_slot = r_slots[0*SLOT_W+:SLOT_W];
          3'd1: write_slot = r_slots[1*SLOT_W+:SLOT_W];
          3'd2: write_slot = r_slots[2*SLOT_W+:SLOT_W];
          3'd3: write_slot = r_slots[3*SLOT_W+:SLOT_W];
          default: write_slot = r_slots[4*SLOT_W+:SLOT_W];
        endcase
      end

      for (row = 0; row < ROWS; row = row + 1) begin : gen_row
        always @(posedge clk) begin
          if (write && (write_row == row[1:0])) begin
            data_reg[row*LANES+lane] <= write_slot;
          end
        end
      end

      assign lane_heads[SLOT_W*lane+:SLOT_W] = data_reg[{read_row, lane[2:0]}];
    end
  endgenerate

  // Pointers
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      data_head_reg <= 5'd0;
      data_tail_reg <= 5'd0;
      data_used_reg <= 6'd0;
      desc_head_reg <= 3'd0;
      desc_tail_reg <= 3'd0;
      desc_used_reg <= 4'd0;
      owed_reg      <= {FOLLOW_W{1'b0}};
    end else begin
      data_head_reg <= data_head_reg + {1'b0, data_pop};
      data_tail_reg <= data_tail_reg + (r_valid ? {2'd0, r_count} : 5'd0);
      data_used_reg <= data_used_reg + (r_valid ? {3'd0, r_count} : 6'd0) - {2'd0, data_pop};
      desc_head_reg <= desc_head_reg + {2'd0, took_desc};
      desc_tail_reg <= desc_tail_reg + desc_pushes;
      desc_used_reg <= desc_used_reg + {1'b0, desc_pushes} - {3'd0, took_desc};
      owed_reg      <= owed_next;
    end
  end

  // Descriptors being filled
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      ropen_reg   <= 1'b0;
      rcount_reg  <= 4'd0;
      rfollow_reg <= {FOLLOW_W{1'b0}};
      bcount_reg  <= 4'd0;
      bage_reg    <= 5'd0;
    end else begin
      if (open_r) begin
        ropen_reg   <= 1'b1;
        rcount_reg  <= 4'd1;
        rfollow_reg <= {3'd0, r_count};
      end else if (append_r) begin
        rcount_reg  <= rcount_reg + 1'b1;
        rfollow_reg <= rfollow_reg + {3'd0, r_count};
      end else if (seal_r) begin
        ropen_reg   <= 1'b0;
        rcount_reg  <= 4'd0;
        rfollow_reg <= {FOLLOW_W{1'b0}};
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
      rdesc_reg <= {{(R_ENTRIES_W - `ABD_RD_ENTRY_W) {1'b0}}, r_entry};
    end else if (append_r) begin
      rdesc_reg[`ABD_RD_ENTRY_W*rcount_reg+:`ABD_RD_ENTRY_W] <= r_entry;
    end
    if (take_b) begin
      if (close_b || bcount_reg == 4'd0) begin
        bdesc_reg <= {{(B_ENTRIES_W - `ABD_BD_ENTRY_W) {1'b0}}, b_entry};
      end else begin
        bdesc_reg[`ABD_BD_ENTRY_W*bcount_reg+:`ABD_BD_ENTRY_W] <= b_entry;
      end
    end
  end

  assign am_rsp_count = rst_n ? offer_count : 4'd0;
  assign b_ready      = b_space && rst_n;
  assign data_used    = data_used_reg;
  assign desc_used    = desc_used_reg;

endmodule
