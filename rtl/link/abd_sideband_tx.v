// Sideband frame transmitter
// A frame is a start bit (low), 64 message bits from bit 63 down, the CRC-8
// of those bits from bit 7 down and a stop bit (high). Every bit lasts
// bit_time cycles and the line idles high. The line is low in reset and for a
// break of 76 bit times after it, so the far receiver drops a frame we cut and
// learns of the reset, and frames are taken only after 2 more bit times high.
module abd_sideband_tx (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [ 7:0] bit_time,
    input  wire        s_valid,
    output wire        s_ready,
    input  wire [63:0] s_data,
    output wire        done,
    output wire        sb_tx
);

  localparam integer MSG_BITS = 64;
  localparam [6:0] LAST_DATA = 7'd64;
  localparam [6:0] LAST_CRC = 7'd72;
  localparam [6:0] STOP_BIT = 7'd73;
  localparam [6:0] BREAK_BITS = 7'd76;
  localparam [6:0] BREAK_END = 7'd78;

  reg         busy_reg;
  reg  [ 6:0] bit_index_reg;
  reg  [ 7:0] count_reg;
  reg  [63:0] shift_reg;
  reg  [ 7:0] crc_shift_reg;
  reg         line_reg;
  reg         done_reg;
  reg         break_reg;

  wire        accept = s_valid && s_ready;
  wire        bit_last = (count_reg == bit_time - 8'd1);
  wire        bit_end = busy_reg && bit_last;
  wire [ 6:0] next_index = bit_index_reg + 7'd1;
  wire        data_step = bit_end && (next_index <= LAST_DATA);
  wire [ 7:0] crc_value;

  abd_sideband_crc8 u_crc (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (accept),
      .shift (data_step),
      .bit_in(shift_reg[MSG_BITS-1]),
      .crc   (crc_value)
  );

  // The cycle of done is idle too, so frames are at least 2 idle cycles apart
  assign s_ready = rst_n && !busy_reg && !break_reg && !done_reg;
  assign done    = rst_n && done_reg;
  assign sb_tx   = rst_n && line_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg      <= 1'b0;
      bit_index_reg <= 7'd0;
      count_reg     <= 8'd0;
      shift_reg     <= 64'd0;
      crc_shift_reg <= 8'd0;
      line_reg      <= 1'b0;
      done_reg      <= 1'b0;
      break_reg     <= 1'b1;
    end else begin
      done_reg <= 1'b0;

      // Break, then idle before the first frame
      if (break_reg) begin
        count_reg <= bit_last ? 8'd0 : count_reg + 8'd1;
        if (bit_last) begin
          bit_index_reg <= next_index;
          if (next_index == BREAK_BITS) begin
            line_reg <= 1'b1;
          end
          if (next_index == BREAK_END) begin
            break_reg <= 1'b0;
          end
        end
      end

      // Start bit
      if (accept) begin
        busy_reg      <= 1'b1;
        bit_index_reg <= 7'd0;
        count_reg     <= 8'd0;
        shift_reg     <= s_data;
        line_reg      <= 1'b0;
      end else if (busy_reg) begin
        count_reg <= bit_end ? 8'd0 : count_reg + 8'd1;
        if (bit_end) begin
          bit_index_reg <= next_index;

          // Message, CRC, stop
          if (next_index <= LAST_DATA) begin
            line_reg  <= shift_reg[MSG_BITS-1];
            shift_reg <= {shift_reg[MSG_BITS-2:0], 1'b0};
          end else if (next_index == LAST_DATA + 7'd1) begin
            line_reg      <= crc_value[7];
            crc_shift_reg <= {crc_value[6:0], 1'b0};
          end else if (next_index <= LAST_CRC) begin
            line_reg      <= crc_shift_reg[7];
            crc_shift_reg <= {crc_shift_reg[6:0], 1'b0};
          end else if (next_index == STOP_BIT) begin
            line_reg <= 1'b1;
          end else begin
            busy_reg <= 1'b0;
            done_reg <= 1'b1;
          end
        end
      end
    end
  end

endmodule
