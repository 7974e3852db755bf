// PI servo of the time slave
`include "abd_defines.vh"
// Each measured offset, less the path correction, either steps the monotonic
// base (before lock, when the offset is large) or starts a 64-cycle slew that
// removes a shifted share of it, and it moves the rate trim by another shifted
// share. A dead band of half a cycle leaves the phase alone, so with a shared
// clock nothing moves once the offset is zero. The path correction is set only
// when the die turns slave. The master never runs the servo.
module abd_time_servo (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   cfg_time_master,
    input  wire [           23:0] cycle_length,
    input  wire [            7:0] cfg_servo_gain,
    input  wire [           31:0] cfg_servo_step,
    input  wire                   ls_active,
    input  wire                   ls_retrain,
    input  wire                   silent,
    input  wire                   meas_valid,
    input  wire                   meas_master,
    input  wire                   meas_locked,
    input  wire [`ABD_TIME_W-1:0] meas_offset,
    output wire                   mono_step,
    output wire [`ABD_TIME_W-1:0] mono_step_value,
    output wire                   slew_start,
    output wire [           32:0] slew_rate,
    output wire [           31:0] rate_trim,
    output wire                   locked,
    output wire [           31:0] offset_ns
);

  localparam integer TimeW = `ABD_TIME_W;
  localparam integer LockExchanges = 4;
  localparam integer LockCountW = 3;
  // offsets are clamped to 32 ns before they feed the slew and the trim
  localparam [TimeW-1:0] ClampUnits = 64'd32 << 16;
  localparam signed [31:0] TrimMax = 32'sh7FFF_FFFF;
  localparam signed [31:0] TrimMin = -32'sh7FFF_FFFF;

  wire             link_lost = !ls_active && !ls_retrain;
  wire [      3:0] phase_shift = cfg_servo_gain[3:0];
  wire [      3:0] rate_shift = cfg_servo_gain[7:4];

  // Thresholds in 48.16 ns
  wire [TimeW-1:0] one_cycle = {40'd0, cycle_length};
  wire [TimeW-1:0] half_cycle = {41'd0, cycle_length[23:1]};
  // lock is lost beyond eight cycles
  wire [TimeW-1:0] loss_limit = {37'd0, cycle_length, 3'd0};
  wire [TimeW-1:0] step_limit = {16'd0, cfg_servo_step, 16'd0};

  wire             take = meas_valid && meas_master && !cfg_time_master && !ls_retrain;

  // Stage 0: correct the measurement
  reg              corr_valid_reg;
  reg              corr_take_reg;
  reg  [TimeW-1:0] corrected_reg;
  reg  [TimeW-1:0] path_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      corr_valid_reg <= 1'b0;
      corr_take_reg  <= 1'b0;
    end else begin
      corr_valid_reg <= meas_valid;
      corr_take_reg  <= take;
    end
  end

  always @(posedge clk) begin
    if (meas_valid) begin
      corrected_reg <= meas_offset - path_reg;
    end
  end

  // Stage 1: take the measurement
  reg             take_reg;
  reg             shown_reg;
  reg [TimeW-1:0] offset_reg;
  reg [TimeW-1:0] magnitude_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      take_reg  <= 1'b0;
      shown_reg <= 1'b0;
    end else begin
      take_reg  <= corr_take_reg;
      shown_reg <= corr_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (corr_valid_reg) begin
      offset_reg    <= corrected_reg;
      magnitude_reg <= corrected_reg[TimeW-1] ? (~corrected_reg + 1'b1) : corrected_reg;
    end
  end

  // Stage 2: compare and clamp
  reg        decide_reg;
  reg        within_cycle_reg;
  reg        outside_band_reg;
  reg        beyond_loss_reg;
  reg        beyond_step_reg;
  reg [22:0] clamped_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      decide_reg <= 1'b0;
    end else begin
      decide_reg <= take_reg;
    end
  end

  always @(posedge clk) begin
    if (take_reg) begin
      within_cycle_reg <= magnitude_reg <= one_cycle;
      outside_band_reg <= magnitude_reg >= half_cycle;
      beyond_loss_reg  <= magnitude_reg > loss_limit;
      beyond_step_reg  <= (magnitude_reg > step_limit) && (magnitude_reg > one_cycle);
      if (magnitude_reg > ClampUnits) begin
        clamped_reg <= offset_reg[TimeW-1] ? -$signed(ClampUnits[22:0]) : ClampUnits[22:0];
      end else begin
        clamped_reg <= offset_reg[22:0];
      end
    end
  end

  // Stage 3: scale by the gains
  reg scale_reg;
  reg scale_step_reg;
  reg scale_slew_reg;
  reg scale_within_reg;
  reg scale_loss_reg;
  reg signed [32:0] phase_scaled_reg;
  reg signed [31:0] rate_scaled_reg;
  reg [TimeW-1:0] scale_offset_reg;
  wire signed [32:0] phase_scaled = $signed({clamped_reg, 10'd0}) >>> phase_shift;
  wire signed [26:0] rate_scaled = $signed({clamped_reg, 4'd0}) >>> rate_shift;

  always @(posedge clk) begin
    if (!rst_n) begin
      scale_reg <= 1'b0;
    end else begin
      scale_reg <= decide_reg;
    end
  end

  always @(posedge clk) begin
    if (decide_reg) begin
      scale_step_reg   <= beyond_step_reg;
      scale_slew_reg   <= outside_band_reg;
      scale_within_reg <= within_cycle_reg;
      scale_loss_reg   <= beyond_loss_reg;
      phase_scaled_reg <= phase_scaled;
      rate_scaled_reg  <= {{5{rate_scaled[26]}}, rate_scaled};
      scale_offset_reg <= offset_reg;
    end
  end

  // Stage 4: act
  reg locked_reg;
  reg [LockCountW-1:0] good_reg;
  reg step_reg;
  reg [TimeW-1:0] step_value_reg;
  reg slew_reg;
  reg [32:0] slew_rate_reg;
  reg signed [31:0] trim_reg;

  wire still_locked = locked_reg && !scale_loss_reg;
  wire do_step = !still_locked && scale_step_reg;
  wire signed [32:0] trim_sum = {trim_reg[31], trim_reg} - {rate_scaled_reg[31], rate_scaled_reg};
  wire trim_overflow = trim_sum[32] != trim_sum[31];

  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg   <= 1'b0;
      slew_reg   <= 1'b0;
      locked_reg <= 1'b0;
      good_reg   <= {LockCountW{1'b0}};
      trim_reg   <= 32'sd0;
    end else begin
      step_reg <= scale_reg && do_step;
      slew_reg <= scale_reg && !do_step && scale_slew_reg;

      if (link_lost || cfg_time_master || silent) begin
        locked_reg <= 1'b0;
        good_reg   <= {LockCountW{1'b0}};
      end else if (scale_reg) begin
        if (do_step || !scale_within_reg) begin
          good_reg <= {LockCountW{1'b0}};
        end else if (good_reg != LockExchanges[LockCountW-1:0]) begin
          good_reg <= good_reg + 1'b1;
        end
        if (do_step || !still_locked) begin
          locked_reg <= 1'b0;
        end
        if (!do_step && scale_within_reg && (good_reg == LockExchanges[LockCountW-1:0] - 1'b1)) begin
          locked_reg <= 1'b1;
        end
      end

      if (cfg_time_master) begin
        trim_reg <= 32'sd0;
      end else if (scale_reg && !do_step) begin
        if (trim_overflow) begin
          trim_reg <= trim_sum[32] ? TrimMin : TrimMax;
        end else begin
          trim_reg <= trim_sum[31:0];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (scale_reg) begin
      step_value_reg <= ~scale_offset_reg + 1'b1;
      slew_rate_reg  <= -phase_scaled_reg;
    end
  end

  // A die that turns slave starts from its last view of a locked slave
  reg [TimeW-1:0] carry_reg;
  reg             carry_valid_reg;
  reg             master_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      master_last_reg <= 1'b0;
    end else begin
      master_last_reg <= cfg_time_master;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || link_lost) begin
      carry_valid_reg <= 1'b0;
    end else if (meas_valid && cfg_time_master && !meas_master && meas_locked) begin
      carry_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (meas_valid && cfg_time_master && !meas_master && meas_locked) begin
      carry_reg <= meas_offset;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || link_lost || cfg_time_master) begin
      path_reg <= {TimeW{1'b0}};
    end else if (master_last_reg) begin
      path_reg <= carry_valid_reg ? carry_reg : {TimeW{1'b0}};
    end
  end

  // Reported offset, saturated to 32 bits of ns
  reg [31:0] offset_ns_reg;
  wire [47:0] offset_whole = offset_reg[TimeW-1:16];
  wire fits = (offset_whole[47:31] == {17{1'b0}}) || (offset_whole[47:31] == {17{1'b1}});

  always @(posedge clk) begin
    if (!rst_n) begin
      offset_ns_reg <= 32'd0;
    end else if (shown_reg) begin
      if (fits) begin
        offset_ns_reg <= offset_whole[31:0];
      end else begin
        offset_ns_reg <= offset_whole[47] ? 32'h8000_0000 : 32'h7FFF_FFFF;
      end
    end
  end

  assign mono_step       = step_reg;
  assign mono_step_value = step_value_reg;
  assign slew_start      = slew_reg;
  assign slew_rate       = slew_rate_reg;
  assign rate_trim       = trim_reg;
  assign locked          = locked_reg;
  assign offset_ns       = offset_ns_reg;

endmodule
