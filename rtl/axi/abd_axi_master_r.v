// Master-side R path: packs the active bytes of read beats into R data slots
// Stage 0 finds the beat's transaction (head of its ID), steps that
// transaction's address and packed byte count, and reads its partial slot.
// Stage 1 appends the beat's active bytes to the partial slot and hands every
// completed slot, and on the last beat the final partial slot, to the
// response stream together with the beat's R descriptor entry.
`include "abd_defines.vh"
module abd_axi_master_r (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       flush,
    // new transaction
    input  wire                       alloc_valid,
    input  wire [                5:0] alloc_index,
    input  wire [               11:0] alloc_addr,
    input  wire [                7:0] alloc_len,
    input  wire [                2:0] alloc_size,
    input  wire [                1:0] alloc_burst,
    // R beat and its transaction
    input  wire                       beat_valid,
    output wire                       beat_take,
    input  wire [`ABD_AXI_DATA_W-1:0] beat_data,
    input  wire [                1:0] beat_resp,
    input  wire                       beat_last,
    input  wire                       lookup_hit,
    input  wire [                5:0] lookup_index,
    input  wire [     `ABD_TAG_W-1:0] lookup_tag,
    input  wire                       lookup_drop,
    output wire                       retire_valid,
    output wire [                5:0] retire_index,
    // response stream
    input  wire [                5:0] rsp_data_used,
    input  wire [                3:0] rsp_desc_used,
    output wire                       out_valid,
    output wire [     `ABD_TAG_W-1:0] out_tag,
    output wire [                1:0] out_resp,
    output wire                       out_last,
    output wire [                2:0] out_count,
    output wire [  5*`ABD_SLOT_W-1:0] out_slots
);

  localparam integer ENTRIES = 64;
  localparam [6:0] RSP_DEPTH = 7'd32;
  localparam [6:0] BEAT_NEED = 7'd5;
  localparam [3:0] DESC_LIMIT = 4'd3;

  // Per-transaction beat state
  reg  [11:0] addr_reg                                                   [0:ENTRIES-1];
  reg  [ 8:0] packed_reg                                                 [0:ENTRIES-1];
  reg  [ 7:0] len_reg                                                    [0:ENTRIES-1];
  reg  [ 2:0] size_reg                                                   [0:ENTRIES-1];
  reg  [ 1:0] burst_reg                                                  [0:ENTRIES-1];

  wire [11:0] cur = addr_reg[lookup_index];
  wire [ 8:0] packed_count = packed_reg[lookup_index];
  wire [ 7:0] len = len_reg[lookup_index];
  wire [ 2:0] size = size_reg[lookup_index];
  wire [ 1:0] burst = burst_reg[lookup_index];

  wire [ 6:0] beat_size = 7'd1 << size;
  wire [ 6:0] size_mask = beat_size - 1'b1;
  wire [ 6:0] beat_bytes = beat_size - ({1'b0, cur[5:0]} & size_mask);
  wire [11:0] wrap_bytes = ({4'd0, len} + 12'd1) << size;
  wire [11:0] wrap_mask = wrap_bytes - 1'b1;
  wire [11:0] incr_next = (cur & ~{5'd0, size_mask}) + {5'd0, beat_size};
  reg  [11:0] addr_next;

  always @(*) begin
    case (burst)
      `ABD_BURST_FIXED: addr_next = cur;
      `ABD_BURST_WRAP:  addr_next = (cur & ~wrap_mask) | (incr_next & wrap_mask);
      default:          addr_next = incr_next;
    endcase
  end

  // Stage 0: take a beat when the response queues have room for it. The beat
  // in stage 1 is charged its exact data slots and this one the most a beat
  // can need. Seals in flight need at most three descriptor entries.
  reg        s1_valid_reg;
  reg  [2:0] s1_need_reg;
  wire [6:0] committed = {1'b0, rsp_data_used} + (s1_valid_reg ? {4'd0, s1_need_reg} : 7'd0);
  wire       room = ((committed + BEAT_NEED) <= RSP_DEPTH) && (rsp_desc_used <= DESC_LIMIT);
  wire       take = beat_valid && room;
  wire       step = take && lookup_hit;
  wire [6:0] beat_end = {3'd0, packed_count[3:0]} + beat_bytes;
  wire [2:0] beat_need = beat_end[6:4] + {2'd0, beat_last && (beat_end[3:0] != 4'd0)};

  always @(posedge clk) begin
    if (alloc_valid) begin
      addr_reg[alloc_index]   <= alloc_addr;
      packed_reg[alloc_index] <= 9'd0;
      len_reg[alloc_index]    <= alloc_len;
      size_reg[alloc_index]   <= alloc_size;
      burst_reg[alloc_index]  <= alloc_burst;
    end
    if (step) begin
      addr_reg[lookup_index]   <= addr_next;
      packed_reg[lookup_index] <= packed_count + {2'd0, beat_bytes};
    end
  end

  // Partial slot per transaction
  reg                        s1_drop_reg;
  reg                        s1_hit_reg;
  reg  [                5:0] s1_index_reg;
  reg  [     `ABD_TAG_W-1:0] s1_tag_reg;
  reg  [                1:0] s1_resp_reg;
  reg                        s1_last_reg;
  reg  [                3:0] s1_shift_reg;
  reg  [                6:0] s1_bytes_reg;
  reg  [                5:0] s1_lane_reg;
  reg  [`ABD_AXI_DATA_W-1:0] s1_data_reg;
  reg                        bypass_valid_reg;
  reg  [                5:0] bypass_index_reg;
  reg  [    `ABD_SLOT_W-1:0] bypass_slot_reg;
  wire [    `ABD_SLOT_W-1:0] ram_slot;
  wire [    `ABD_SLOT_W-1:0] next_partial;

  abd_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(`ABD_SLOT_W),
      .AW   (6)
  ) u_partial (
      .clk  (clk),
      .we   (s1_valid_reg && s1_hit_reg),
      .waddr(s1_index_reg),
      .wdata(next_partial),
      .re   (take),
      .raddr(lookup_index),
      .rdata(ram_slot)
  );

  // Stage 1 registers
  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg     <= 1'b0;
      bypass_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg     <= take;
      bypass_valid_reg <= s1_valid_reg && s1_hit_reg;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      s1_drop_reg  <= !lookup_hit || lookup_drop || flush;
      s1_hit_reg   <= lookup_hit;
      s1_index_reg <= lookup_index;
      s1_tag_reg   <= lookup_tag;
      s1_resp_reg  <= beat_resp;
      s1_last_reg  <= beat_last;
      s1_shift_reg <= packed_count[3:0];
      s1_bytes_reg <= beat_bytes;
      s1_lane_reg  <= cur[5:0];
      s1_data_reg  <= beat_data;
      s1_need_reg  <= beat_need;
    end
    if (s1_valid_reg) begin
      bypass_index_reg <= s1_index_reg;
      bypass_slot_reg  <= next_partial;
    end
  end

  // Stage 1: append the active bytes to the partial slot
  wire [ `ABD_SLOT_W-1:0] partial = (bypass_valid_reg && (bypass_index_reg == s1_index_reg)) ?
      bypass_slot_reg : ram_slot;
  wire [`ABD_AXI_DATA_W-1:0] active = s1_data_reg >> {s1_lane_reg, 3'd0};
  wire [`ABD_AXI_STRB_W-1:0] active_keep = ~({`ABD_AXI_STRB_W{1'b1}} << s1_bytes_reg);
  wire [15:0] partial_keep = ~(16'hffff << s1_shift_reg);
  reg [`ABD_AXI_DATA_W-1:0] active_bytes;
  reg [`ABD_SLOT_W-1:0] partial_bytes;
  integer k;

  always @(*) begin
    for (k = 0; k < `ABD_AXI_STRB_W; k = k + 1) begin
      active_bytes[8*k+:8] = active[8*k+:8] & {8{active_keep[k]}};
    end
    for (k = 0; k < 16; k = k + 1) begin
      partial_bytes[8*k+:8] = partial[8*k+:8] & {8{partial_keep[k]}};
    end
  end

  wire [5*`ABD_SLOT_W-1:0] placed = {{`ABD_SLOT_W{1'b0}}, active_bytes} << {s1_shift_reg, 3'd0};
  wire [5*`ABD_SLOT_W-1:0] joined = placed | {{(4 * `ABD_SLOT_W) {1'b0}}, partial_bytes};

  wire [6:0] total = {3'd0, s1_shift_reg} + s1_bytes_reg;
  wire [2:0] full_slots = total[6:4];
  wire tail_slot = s1_last_reg && (total[3:0] != 4'd0);
  reg [`ABD_SLOT_W-1:0] left_over;

  always @(*) begin
    case (full_slots)
      3'd0: left_over = joined[0*`ABD_SLOT_W+:`ABD_SLOT_W];
      3'd1: left_over = joined[1*`ABD_SLOT_W+:`ABD_SLOT_W];
      3'd2: left_over = joined[2*`ABD_SLOT_W+:`ABD_SLOT_W];
      3'd3: left_over = joined[3*`ABD_SLOT_W+:`ABD_SLOT_W];
      default: left_over = joined[4*`ABD_SLOT_W+:`ABD_SLOT_W];
    endcase
  end

  assign next_partial = left_over;

  assign beat_take    = take;
  assign retire_valid = take && lookup_hit && beat_last;
  assign retire_index = lookup_index;

  assign out_valid    = s1_valid_reg && !s1_drop_reg && !flush;
  assign out_tag      = s1_tag_reg;
  assign out_resp     = s1_resp_reg;
  assign out_last     = s1_last_reg;
  assign out_count    = full_slots + {2'd0, tail_slot};
  assign out_slots    = joined;

endmodule
