// Packer input buffer for one slot source
`include "abd_defines.vh"
module abd_packer_buf #(
    parameter integer DEPTH = 16,
    parameter integer AW    = 4
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         flush,
    input  wire                         enable,
    // source offer
    input  wire [                  2:0] s_count,
    input  wire [     `ABD_WORD4_W-1:0] s_slots,
    input  wire [                  3:0] s_flags,
    output wire [                  2:0] m_take,
    // planning and release
    input  wire [                  4:0] consume,
    input  wire [                  4:0] release_count,
    output wire [               AW-1:0] rd_ptr,
    output wire [                 AW:0] data_count,
    // stored slots
    output wire [DEPTH*`ABD_SLOT_W-1:0] entries,
    output wire [            DEPTH-1:0] flags
);

  localparam integer CW = 6;
  localparam [CW-1:0] DEPTH_COUNT = DEPTH[CW-1:0];

  reg  [`ABD_SLOT_W-1:0] slot_reg       [0:DEPTH-1];
  reg  [      DEPTH-1:0] flag_reg;
  reg  [         AW-1:0] wr_ptr_reg;
  reg  [         AW-1:0] rd_ptr_reg;
  reg  [         CW-1:0] data_count_reg;
  reg  [         CW-1:0] occupancy_reg;

  wire [         CW-1:0] space;
  wire [         CW-1:0] count_wide;
  wire [         CW-1:0] take_wide;
  wire [         CW-1:0] consume_wide;
  wire [         CW-1:0] release_wide;
  wire [         AW-1:0] take_ptr;
  wire [         AW-1:0] consume_ptr;

  // Occupancy counts slots planned but not yet copied. Slots copied out in this
  // cycle already count as free, so a source refills in step with the plan.
  assign space        = DEPTH_COUNT - occupancy_reg + release_wide;
  assign count_wide   = {3'b000, s_count};
  assign take_wide    = !enable ? {CW{1'b0}} : (count_wide > space) ? space : count_wide;
  assign consume_wide = {1'b0, consume};
  assign release_wide = {1'b0, release_count};
  assign take_ptr     = take_wide[AW-1:0];
  assign consume_ptr  = consume_wide[AW-1:0];

  assign m_take       = take_wide[2:0];
  assign rd_ptr       = rd_ptr_reg;
  assign data_count   = data_count_reg[AW:0];
  assign flags        = flag_reg;

  // Slot writes. Entry e only ever takes offer slot (e - wr_ptr) mod 4, so we
  // rotate the offer once and every entry loads from a fixed lane.
  reg     [`ABD_WORD4_W-1:0] lane_slots;
  reg     [             3:0] lane_flags;
  integer                    b;
  reg     [             1:0] from;
  always @* begin
    for (b = 0; b < 4; b = b + 1) begin
      from = b[1:0] - wr_ptr_reg[1:0];
      lane_slots[`ABD_SLOT_W*b+:`ABD_SLOT_W] = s_slots[`ABD_SLOT_W*from+:`ABD_SLOT_W];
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
          slot_reg[g] <= lane_slots[`ABD_SLOT_W*(g%4)+:`ABD_SLOT_W];
          flag_reg[g] <= lane_flags[g%4];
        end
      end

      assign entries[g*`ABD_SLOT_W+:`ABD_SLOT_W] = slot_reg[g];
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
      wr_ptr_reg     <= wr_ptr_reg + take_ptr;
      rd_ptr_reg     <= rd_ptr_reg + consume_ptr;
      data_count_reg <= data_count_reg + take_wide - consume_wide;
      occupancy_reg  <= occupancy_reg + take_wide - release_wide;
    end
  end

endmodule
