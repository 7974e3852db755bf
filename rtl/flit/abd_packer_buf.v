// Packer input buffer for one slot source
`include "abd_defines.vh"
module abd_packer_buf #(
    parameter integer DEPTH = 16,
    parameter integer AW    = 4,
    parameter integer LANES = 4
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         flush,
    input  wire                         enable,
    // source offer
    input  wire [                  3:0] s_count,
    input  wire [LANES*`ABD_SLOT_W-1:0] s_slots,
    input  wire [            LANES-1:0] s_flags,
    output wire [                  3:0] m_take,
    // planning and release
    input  wire [                  4:0] consume,
    input  wire [                  4:0] release_count,
    output wire [               AW-1:0] rd_ptr,
    output wire [                 AW:0] data_count,
    // stored slots
    output wire [DEPTH*`ABD_SLOT_W-1:0] entries,
    output wire [            DEPTH-1:0] flags
);

  localparam integer SW = `ABD_SLOT_W;
  localparam integer CW = 6;
  localparam [CW-1:0] DEPTH_COUNT = DEPTH[CW-1:0];

  reg  [   SW-1:0] slot_reg       [0:DEPTH-1];
  reg  [DEPTH-1:0] flag_reg;
  reg  [   AW-1:0] wr_ptr_reg;
  reg  [   AW-1:0] rd_ptr_reg;
  reg  [   CW-1:0] data_count_reg;
  reg  [   CW-1:0] occupancy_reg;

  wire [   CW-1:0] space;
  wire [   CW-1:0] count_wide;
  wire [   CW-1:0] take_wide;
  wire [   CW-1:0] consume_wide;
  wire [   CW-1:0] release_wide;

  // Occupancy counts slots planned but not yet copied. Slots copied out in this
  // cycle already count as free, so a source refills in step with the copy.
  assign space        = DEPTH_COUNT - occupancy_reg + release_wide;
  assign count_wide   = {2'b00, s_count};
  assign take_wide    = !enable ? {CW{1'b0}} : (count_wide > space) ? space : count_wide;
  assign consume_wide = {1'b0, consume};
  assign release_wide = {1'b0, release_count};

  // The planner sees the slots planned so far and this cycle's take, which
  // saves a cycle on the way from a source to the flit.
  assign m_take       = take_wide[3:0];
  assign rd_ptr       = rd_ptr_reg;
  assign data_count   = data_count_reg[AW:0] + take_wide[AW:0];
  assign flags        = flag_reg;

  // Entry e only ever takes offer slot (e - wr_ptr) mod LANES, so the offer is
  // rotated once and every entry loads from a fixed lane.
  reg     [LANES*SW-1:0] lane_slots;
  reg     [   LANES-1:0] lane_flags;
  integer                b;
  integer                from;
  integer                base;
  always @* begin
    base = {{(32 - AW) {1'b0}}, wr_ptr_reg};
    for (b = 0; b < LANES; b = b + 1) begin
      from = (b - base) & (LANES - 1);
      lane_slots[SW*b+:SW] = s_slots[SW*from+:SW];
      lane_flags[b] = s_flags[from];
    end
  end

  genvar g;
  generate
    for (g = 0; g < DEPTH; g = g + 1) begin : g_entry
      wire [AW-1:0] lane;
      wire [CW-1:0] lane_wide;

      assign lane      = g[AW-1:0] - wr_ptr_reg;
      assign lane_wide = {{(CW - AW) {1'b0}}, lane};

      always @(posedge clk) begin
        if (lane_wide < take_wide) begin
          slot_reg[g] <= lane_slots[SW*(g%LANES)+:SW];
          flag_reg[g] <= lane_flags[g%LANES];
        end
      end

      assign entries[g*SW+:SW] = slot_reg[g];
    end
  endgenerate

  // Pointers and counts
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      wr_ptr_reg     <= {AW{1'b0}};
      rd_ptr_reg     <= {AW{1'b0}};
      data_count_reg <= {CW{1'b0}};
      occupancy_reg  <= {CW{1'b0}};
    end else begin
      wr_ptr_reg     <= wr_ptr_reg + take_wide[AW-1:0];
      rd_ptr_reg     <= rd_ptr_reg + consume_wide[AW-1:0];
      data_count_reg <= data_count_reg + take_wide - consume_wide;
      occupancy_reg  <= occupancy_reg + take_wide - release_wide;
    end
  end

endmodule
