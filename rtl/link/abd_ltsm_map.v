// Lane judgement and lane map choice for the ltsm
// After a lane test we judge every physical lane from its error count and
// marker lane number, take reversal from whichever orientation more lanes
// agree with, and then walk the lanes from 0 to 17 picking the lowest 16 good
// ones (or 8 when fewer than 16 are good). A rescan removes lanes from the
// current good set and picks again without a new test.
`include "abd_defines.vh"
module abd_ltsm_map (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     judge,
    input  wire                     rescan,
    input  wire [   `ABD_LANES-1:0] remove,
    input  wire [`ABD_LANES*16-1:0] lr_test_err,
    input  wire [   `ABD_LANES-1:0] dk_lane_seen,
    input  wire [ `ABD_LANES*5-1:0] dk_lane_id,
    output wire                     done,
    output wire                     ok,
    output wire [   `ABD_LANES-1:0] map,
    output wire                     width8,
    output wire                     reverse
);

  localparam integer LANES = `ABD_LANES;
  localparam [15:0] ERR_LIMIT = 16'd4;
  localparam [4:0] FULL_WIDTH = 5'd16;
  localparam [4:0] HALF_WIDTH = 5'd8;
  localparam [4:0] LAST_LANE = 5'd17;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_JUDGE = 3'd1;
  localparam [2:0] ST_ORIENT = 3'd2;
  localparam [2:0] ST_COUNT = 3'd3;
  localparam [2:0] ST_SCAN = 3'd4;

  function automatic [4:0] popcount(input [LANES-1:0] mask);
    integer i;
    begin
      popcount = 5'd0;
      for (i = 0; i < LANES; i = i + 1) begin
        popcount = popcount + {4'd0, mask[i]};
      end
    end
  endfunction

  reg     [      2:0] state_reg;
  reg     [LANES-1:0] forward_reg;
  reg     [LANES-1:0] backward_reg;
  reg     [      4:0] forward_count_reg;
  reg     [      4:0] backward_count_reg;
  reg     [LANES-1:0] good_reg;
  reg                 reverse_reg;
  reg     [      4:0] target_reg;
  reg     [      4:0] picked_reg;
  reg     [      4:0] lane_reg;
  reg     [LANES-1:0] map_reg;
  reg                 ok_reg;
  reg                 done_reg;

  // Per-lane verdicts for both orientations
  reg     [LANES-1:0] forward_lane;
  reg     [LANES-1:0] backward_lane;
  integer             l;
  always @* begin
    for (l = 0; l < LANES; l = l + 1) begin
      forward_lane[l] = dk_lane_seen[l] && (lr_test_err[16*l+:16] < ERR_LIMIT) &&
          (dk_lane_id[5*l+:5] == l[4:0]);
      backward_lane[l] = dk_lane_seen[l] && (lr_test_err[16*l+:16] < ERR_LIMIT) &&
          (dk_lane_id[5*l+:5] == LAST_LANE - l[4:0]);
    end
  end

  wire [4:0] good_count = popcount(good_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg          <= ST_IDLE;
      forward_reg        <= {LANES{1'b0}};
      backward_reg       <= {LANES{1'b0}};
      forward_count_reg  <= 5'd0;
      backward_count_reg <= 5'd0;
      good_reg           <= {LANES{1'b0}};
      reverse_reg        <= 1'b0;
      target_reg         <= 5'd0;
      picked_reg         <= 5'd0;
      lane_reg           <= 5'd0;
      map_reg            <= {LANES{1'b0}};
      ok_reg             <= 1'b0;
      done_reg           <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      case (state_reg)
        ST_IDLE: begin
          if (judge) begin
            forward_reg  <= forward_lane;
            backward_reg <= backward_lane;
            state_reg    <= ST_JUDGE;
          end else if (rescan) begin
            good_reg  <= good_reg & ~remove;
            state_reg <= ST_COUNT;
          end
        end

        ST_JUDGE: begin
          forward_count_reg  <= popcount(forward_reg);
          backward_count_reg <= popcount(backward_reg);
          state_reg          <= ST_ORIENT;
        end

        // Reversal only when more lanes agree with it
        ST_ORIENT: begin
          reverse_reg <= backward_count_reg > forward_count_reg;
          good_reg    <= (backward_count_reg > forward_count_reg) ? backward_reg : forward_reg;
          state_reg   <= ST_COUNT;
        end

        ST_COUNT: begin
          target_reg <= (good_count >= FULL_WIDTH) ? FULL_WIDTH : HALF_WIDTH;
          ok_reg     <= good_count >= HALF_WIDTH;
          picked_reg <= 5'd0;
          lane_reg   <= 5'd0;
          map_reg    <= {LANES{1'b0}};
          state_reg  <= ST_SCAN;
        end

        // Lowest good lanes first
        ST_SCAN: begin
          if (good_reg[lane_reg] && (picked_reg != target_reg)) begin
            map_reg[lane_reg] <= 1'b1;
            picked_reg        <= picked_reg + 5'd1;
          end
          lane_reg <= lane_reg + 5'd1;
          if (lane_reg == LAST_LANE) begin
            state_reg <= ST_IDLE;
            done_reg  <= 1'b1;
          end
        end

        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  assign done    = done_reg;
  assign ok      = ok_reg;
  assign map     = map_reg;
  assign width8  = (target_reg == HALF_WIDTH);
  assign reverse = reverse_reg;

endmodule
