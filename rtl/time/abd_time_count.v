// Monotonic time base and visible time
`include "abd_defines.vh"
// The monotonic base is an 80-bit accumulator (48 bits of ns, 32 of fraction)
// split into two 40-bit halves. The low half runs one cycle ahead of the high
// half and hands its carry over through a register, so no add in the loop is
// wider than 40 bits. The visible time is the base plus an offset that only
// software set, software step and the copy from the time master change.
module abd_time_count (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [           31:0] cfg_time_inc,
    input  wire [           31:0] rate_trim,
    input  wire                   slew_start,
    input  wire [           32:0] slew_rate,
    input  wire                   mono_step,
    input  wire [`ABD_TIME_W-1:0] mono_step_value,
    input  wire                   offset_set,
    input  wire                   offset_step,
    input  wire                   offset_copy,
    input  wire [`ABD_TIME_W-1:0] offset_value,
    output wire [`ABD_TIME_W-1:0] mono,
    output wire [`ABD_TIME_W-1:0] visible,
    output wire [`ABD_TIME_W-1:0] offset
);

  localparam integer HalfW = 40;
  localparam integer FracExtra = 16;
  localparam integer SlewCycles = 64;
  localparam integer SlewCountW = 7;

  // Increment path
  reg signed [HalfW:0] base_reg;
  reg [HalfW-1:0] inc_reg;
  reg signed [32:0] slew_reg;
  reg [SlewCountW-1:0] slew_count_reg;

  wire signed [HalfW:0] base_next = $signed(
      {1'b0, cfg_time_inc, 8'd0}
  ) + $signed(
      {{(HalfW - 31) {rate_trim[31]}}, rate_trim}
  );
  wire slewing = slew_count_reg != {SlewCountW{1'b0}};
  wire signed [HalfW:0] slew_term = slewing ? $signed(
      {{(HalfW - 32) {slew_reg[32]}}, slew_reg}
  ) : {(HalfW + 1) {1'b0}};
  wire signed [HalfW:0] inc_sum = base_reg + slew_term;

  always @(posedge clk) begin
    if (!rst_n) begin
      base_reg       <= {1'b0, `ABD_TIME_INC_DEF, 8'd0};
      inc_reg        <= {`ABD_TIME_INC_DEF, 8'd0};
      slew_reg       <= 33'sd0;
      slew_count_reg <= {SlewCountW{1'b0}};
    end else begin
      base_reg <= base_next;
      inc_reg  <= inc_sum[HalfW] ? {HalfW{1'b0}} : inc_sum[HalfW-1:0];

      // A step cancels a slew still running, so the two never add up
      if (mono_step) begin
        slew_count_reg <= {SlewCountW{1'b0}};
      end else if (slew_start) begin
        slew_reg       <= $signed(slew_rate);
        slew_count_reg <= SlewCycles[SlewCountW-1:0];
      end else if (slewing) begin
        slew_count_reg <= slew_count_reg - 1'b1;
      end
    end
  end

  // Skewed accumulator
  reg [HalfW-1:0] low_reg;
  reg [HalfW-FracExtra-1:0] low_view_reg;
  reg [1:0] carry_reg;
  reg [HalfW-1:0] high_reg;
  reg [HalfW-1:0] high_step_reg;

  wire [`ABD_TIME_W+FracExtra-1:0] step_wide = mono_step ? {mono_step_value, {FracExtra{1'b0}}} :
                                                           {(`ABD_TIME_W + FracExtra) {1'b0}};
  wire [HalfW+1:0] low_sum = {2'b00, low_reg} + {2'b00, inc_reg} + {2'b00, step_wide[HalfW-1:0]};
  wire [HalfW-1:0] high_sum = high_reg + high_step_reg + {{(HalfW - 2) {1'b0}}, carry_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      low_reg       <= {HalfW{1'b0}};
      low_view_reg  <= {(HalfW - FracExtra) {1'b0}};
      carry_reg     <= 2'd0;
      high_reg      <= {HalfW{1'b0}};
      high_step_reg <= {HalfW{1'b0}};
    end else begin
      low_reg       <= low_sum[HalfW-1:0];
      carry_reg     <= low_sum[HalfW+1:HalfW];
      low_view_reg  <= low_reg[HalfW-1:FracExtra];
      high_step_reg <= step_wide[2*HalfW-1:HalfW];
      high_reg      <= high_sum;
    end
  end

  wire [`ABD_TIME_W-1:0] mono_now = {high_reg, low_view_reg};

  // Offset
  reg  [`ABD_TIME_W-1:0] offset_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      offset_reg <= {`ABD_TIME_W{1'b0}};
    end else if (offset_set) begin
      offset_reg <= offset_value - mono_now;
    end else if (offset_step) begin
      offset_reg <= offset_reg + offset_value;
    end else if (offset_copy) begin
      offset_reg <= offset_value;
    end
  end

  // Outputs
  reg [`ABD_TIME_W-1:0] mono_reg;
  reg [`ABD_TIME_W-1:0] visible_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mono_reg    <= {`ABD_TIME_W{1'b0}};
      visible_reg <= {`ABD_TIME_W{1'b0}};
    end else begin
      mono_reg    <= mono_now;
      visible_reg <= mono_now + offset_reg;
    end
  end

  assign mono    = mono_reg;
  assign visible = visible_reg;
  assign offset  = offset_reg;

endmodule
