// Sideband frame receiver
// The line is synchronized, a falling edge starts a frame, and every bit is
// sampled in its middle. A frame is delivered only when its CRC-8 and stop
// bit are right. A low stop bit with the line still low one bit time later is
// the far die's break, which pulses brk instead of error. After a break, and
// after our own reset, start bits are taken only once the line has been high
// long enough that we cannot be inside a far frame.
module abd_sideband_rx (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [ 7:0] bit_time,
    input  wire        sb_rx,
    output wire        m_valid,
    output wire [63:0] m_data,
    output wire        error,
    output wire        brk
);

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_START = 3'd1;
  localparam [2:0] ST_BITS = 3'd2;
  localparam [2:0] ST_STOP_LOW = 3'd3;
  localparam [2:0] ST_ARM_LOW = 3'd4;
  localparam [2:0] ST_ARM_HIGH = 3'd5;
  localparam [6:0] LAST_DATA = 7'd64;
  localparam [6:0] STOP_BIT = 7'd73;
  localparam [6:0] ARM_BITS = 7'd75;

  reg  [ 2:0] state_reg;
  reg  [ 7:0] count_reg;
  reg  [ 6:0] bit_index_reg;
  reg  [63:0] shift_reg;
  reg         valid_reg;
  reg         error_reg;
  reg         break_reg;
  reg         long_low_reg;

  wire        line;
  wire [ 7:0] half_time = {1'b0, bit_time[7:1]};
  wire        start_mid = (state_reg == ST_START) && (count_reg == half_time);
  wire        bit_mid = (state_reg == ST_BITS) && (count_reg == bit_time - 8'd1);
  wire [ 6:0] next_index = bit_index_reg + 7'd1;
  wire        crc_step = bit_mid && (next_index < STOP_BIT);
  wire [ 7:0] crc_value;

  // Runs of one level while not armed, counted in whole bit times
  wire        run_bit = (count_reg == bit_time - 8'd1);
  wire        run_full = run_bit && (next_index == ARM_BITS);

  abd_sync #(
      .RESET_VALUE(1)
  ) u_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (sb_rx),
      .q    (line)
  );

  // Message and CRC bits both go through the CRC, so a good frame leaves zero
  abd_sideband_crc8 u_crc (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (start_mid),
      .shift (crc_step),
      .bit_in(line),
      .crc   (crc_value)
  );

  assign m_valid = rst_n && valid_reg;
  assign m_data  = shift_reg;
  assign error   = rst_n && error_reg;
  assign brk     = rst_n && break_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg     <= ST_ARM_HIGH;
      count_reg     <= 8'd0;
      bit_index_reg <= 7'd0;
      shift_reg     <= 64'd0;
      valid_reg     <= 1'b0;
      error_reg     <= 1'b0;
      break_reg     <= 1'b0;
      long_low_reg  <= 1'b0;
    end else begin
      valid_reg <= 1'b0;
      error_reg <= 1'b0;
      break_reg <= 1'b0;
      case (state_reg)
        // The first low cycle counts as cycle one of the start bit
        ST_IDLE: begin
          count_reg <= 8'd1;
          if (!line) begin
            state_reg <= ST_START;
          end
        end

        // Start bit, checked again in its middle to reject glitches
        ST_START: begin
          count_reg <= count_reg + 8'd1;
          if (start_mid) begin
            count_reg     <= 8'd0;
            bit_index_reg <= 7'd0;
            state_reg     <= line ? ST_IDLE : ST_BITS;
          end
        end

        ST_BITS: begin
          count_reg <= bit_mid ? 8'd0 : count_reg + 8'd1;
          if (bit_mid) begin
            bit_index_reg <= next_index;
            if (next_index <= LAST_DATA) begin
              shift_reg <= {shift_reg[62:0], line};
            end
            if (next_index == STOP_BIT) begin
              state_reg <= line ? ST_IDLE : ST_STOP_LOW;
              valid_reg <= line && (crc_value == 8'h00);
              error_reg <= line && (crc_value != 8'h00);
            end
          end
        end

        // Low stop bit: a bit error if the line comes back within a bit time,
        // otherwise a break
        ST_STOP_LOW: begin
          count_reg <= count_reg + 8'd1;
          if (line) begin
            state_reg <= ST_IDLE;
            error_reg <= 1'b1;
          end else if (run_bit) begin
            state_reg    <= ST_ARM_LOW;
            count_reg    <= 8'd0;
            break_reg    <= 1'b1;
            long_low_reg <= 1'b1;
          end
        end

        // Not armed, line low
        ST_ARM_LOW: begin
          count_reg <= run_bit ? 8'd0 : count_reg + 8'd1;
          if (line) begin
            state_reg     <= ST_ARM_HIGH;
            count_reg     <= 8'd1;
            bit_index_reg <= 7'd0;
          end else if (run_bit && !long_low_reg) begin
            bit_index_reg <= next_index;
            long_low_reg  <= run_full;
          end
        end

        // Not armed, line high: 75 bit times, or one after a long low run
        ST_ARM_HIGH: begin
          count_reg <= run_bit ? 8'd0 : count_reg + 8'd1;
          if (!line) begin
            state_reg     <= ST_ARM_LOW;
            count_reg     <= 8'd1;
            bit_index_reg <= 7'd0;
          end else if (run_bit) begin
            bit_index_reg <= next_index;
            if (long_low_reg || run_full) begin
              state_reg <= ST_IDLE;
            end
          end
        end

        default: state_reg <= ST_IDLE;
      endcase
    end
  end

endmodule
