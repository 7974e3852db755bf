// Time flit exchange and offset measurement
`include "abd_defines.vh"
// Every sync interval we send a numbered time flit that carries the departure
// stamp of our previous time flit and the arrival stamp of the last one we got,
// each with its flit number. When a far flit arrives we look up our own two
// stamps by those numbers, and a measurement is made only when all four
// stamps belong together. Offset and delay then come from two subtractions.
module abd_time_sync (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           cfg_time_master,
    input  wire [                   15:0] cfg_sync_interval,
    input  wire                           locked,
    input  wire                           ls_active,
    input  wire                           link_lost,
    input  wire                           flush,
    input  wire [        `ABD_TIME_W-1:0] offset,
    // time flit send
    output wire                           tm_tx_req,
    output wire [`ABD_TIME_PAYLOAD_W-1:0] tm_tx_payload,
    input  wire                           pk_tm_ack,
    input  wire                           lt_time_stamp_valid,
    input  wire [        `ABD_TIME_W-1:0] lt_time_stamp,
    // time flit receive
    input  wire                           rx_time_valid,
    input  wire [`ABD_TIME_PAYLOAD_W-1:0] rx_time_payload,
    input  wire [        `ABD_TIME_W-1:0] rx_time_stamp,
    // results
    output wire                           far_valid,
    output wire                           far_master,
    output wire                           far_locked,
    output wire [        `ABD_TIME_W-1:0] far_offset,
    output wire                           meas_valid,
    output wire                           meas_master,
    output wire                           meas_locked,
    output wire [        `ABD_TIME_W-1:0] meas_offset,
    output wire [                   15:0] interval
);

  localparam integer NumW = 8;
  localparam integer TimeW = `ABD_TIME_W;

  // Payload fields
  localparam integer PlNumLo = 0;
  localparam integer PlMaster = 8;
  localparam integer PlDepValid = 9;
  localparam integer PlArrValid = 10;
  localparam integer PlLocked = 11;
  localparam integer PlDepNumLo = 16;
  localparam integer PlArrNumLo = 24;
  localparam integer PlDepLo = 32;
  localparam integer PlArrLo = 96;
  localparam integer PlOffsetLo = 160;

  // Interval timer
  localparam [15:0] IntervalMin = 16'd128;

  reg [15:0] interval_reg;
  reg req_reg;

  // Shorter intervals than a round trip would never find the named flit
  wire [15:0] interval_used = (cfg_sync_interval != 16'd0 && cfg_sync_interval < IntervalMin) ?
      IntervalMin : cfg_sync_interval;
  wire interval_done = ls_active && (cfg_sync_interval != 16'd0) &&
      (interval_reg >= interval_used - 16'd1);

  // A retrain can change the lanes and with them the one-way paths
  wire stamp_clear = flush || !ls_active;

  always @(posedge clk) begin
    if (!rst_n || !ls_active) begin
      interval_reg <= 16'd0;
    end else if (interval_done) begin
      interval_reg <= 16'd0;
    end else begin
      interval_reg <= interval_reg + 16'd1;
    end
  end

  // Departure records
  reg  [ NumW-1:0] tx_num_reg;
  reg              ack_wait_reg;
  reg  [ NumW-1:0] ack_num_reg;
  reg  [      1:0] dep_valid_reg;
  reg  [ NumW-1:0] dep_num_reg                                      [0:1];
  reg  [TimeW-1:0] dep_stamp_reg                                    [0:1];
  reg              dep_last_reg;

  wire             stamp_take = lt_time_stamp_valid && ack_wait_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tx_num_reg    <= {NumW{1'b0}};
      ack_wait_reg  <= 1'b0;
      ack_num_reg   <= {NumW{1'b0}};
      dep_valid_reg <= 2'b00;
      dep_last_reg  <= 1'b0;
    end else begin
      if (pk_tm_ack && req_reg) begin
        tx_num_reg  <= tx_num_reg + 1'b1;
        ack_num_reg <= tx_num_reg;
      end

      // The replay unit drops a time flit whose first beat is not out when the
      // link stops, so a stamp still owed then never comes
      if (flush) begin
        ack_wait_reg <= 1'b0;
      end else if (pk_tm_ack && req_reg) begin
        ack_wait_reg <= 1'b1;
      end else if (stamp_take || !ls_active) begin
        ack_wait_reg <= 1'b0;
      end

      if (stamp_clear) begin
        dep_valid_reg <= 2'b00;
      end else if (stamp_take) begin
        dep_valid_reg[ack_num_reg[0]] <= 1'b1;
        dep_last_reg                  <= ack_num_reg[0];
      end
    end
  end

  always @(posedge clk) begin
    if (stamp_take) begin
      dep_num_reg[ack_num_reg[0]]   <= ack_num_reg;
      dep_stamp_reg[ack_num_reg[0]] <= lt_time_stamp;
    end
  end

  // Arrival records
  reg [                    1:0] arr_valid_reg;
  reg [               NumW-1:0] arr_num_reg   [0:1];
  reg [              TimeW-1:0] arr_stamp_reg [0:1];
  reg                           arr_last_reg;

  // Send request and payload
  reg [`ABD_TIME_PAYLOAD_W-1:0] payload_reg;

  // A request stays up until the packer takes it, even through a retrain,
  // because the packer may already hold the flit and hand it over later. A
  // link loss drops it, because the packer and the replay unit drop the flit
  // then and its lock flag and stamps belong to the old link. We also wait for the departure stamp of the last flit, because a replay
  // can hold a time flit for longer than an interval and the stamp names no
  // flit.
  wire req_start = interval_done && !req_reg && !ack_wait_reg;

  always @(posedge clk) begin
    if (!rst_n || link_lost) begin
      req_reg <= 1'b0;
    end else if (pk_tm_ack && req_reg) begin
      req_reg <= 1'b0;
    end else if (req_start) begin
      req_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (req_start) begin
      payload_reg                    <= {`ABD_TIME_PAYLOAD_W{1'b0}};
      payload_reg[PlNumLo+:NumW]     <= tx_num_reg;
      payload_reg[PlMaster]          <= cfg_time_master;
      payload_reg[PlDepValid]        <= dep_valid_reg[dep_last_reg];
      payload_reg[PlArrValid]        <= arr_valid_reg[arr_last_reg];
      payload_reg[PlLocked]          <= locked;
      payload_reg[PlDepNumLo+:NumW]  <= dep_num_reg[dep_last_reg];
      payload_reg[PlArrNumLo+:NumW]  <= arr_num_reg[arr_last_reg];
      payload_reg[PlDepLo+:TimeW]    <= dep_stamp_reg[dep_last_reg];
      payload_reg[PlArrLo+:TimeW]    <= arr_stamp_reg[arr_last_reg];
      payload_reg[PlOffsetLo+:TimeW] <= offset;
    end
  end

  assign tm_tx_req     = req_reg && rst_n;
  assign tm_tx_payload = payload_reg;

  // Receive stage
  reg             rx_valid_reg;
  reg [ NumW-1:0] rx_num_reg;
  reg             rx_master_reg;
  reg             rx_locked_reg;
  reg             rx_dep_valid_reg;
  reg             rx_arr_valid_reg;
  reg [ NumW-1:0] rx_dep_num_reg;
  reg [ NumW-1:0] rx_arr_num_reg;
  reg [TimeW-1:0] rx_dep_reg;
  reg [TimeW-1:0] rx_arr_reg;
  reg [TimeW-1:0] rx_offset_reg;
  reg [TimeW-1:0] rx_stamp_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      rx_valid_reg <= 1'b0;
    end else begin
      rx_valid_reg <= rx_time_valid;
    end
  end

  always @(posedge clk) begin
    if (rx_time_valid) begin
      rx_num_reg       <= rx_time_payload[PlNumLo+:NumW];
      rx_master_reg    <= rx_time_payload[PlMaster];
      rx_locked_reg    <= rx_time_payload[PlLocked];
      rx_dep_valid_reg <= rx_time_payload[PlDepValid];
      rx_arr_valid_reg <= rx_time_payload[PlArrValid];
      rx_dep_num_reg   <= rx_time_payload[PlDepNumLo+:NumW];
      rx_arr_num_reg   <= rx_time_payload[PlArrNumLo+:NumW];
      rx_dep_reg       <= rx_time_payload[PlDepLo+:TimeW];
      rx_arr_reg       <= rx_time_payload[PlArrLo+:TimeW];
      rx_offset_reg    <= rx_time_payload[PlOffsetLo+:TimeW];
      rx_stamp_reg     <= rx_time_stamp;
    end
  end

  // Stamp matching
  wire t2_found = rx_dep_valid_reg && arr_valid_reg[rx_dep_num_reg[0]] &&
                  (arr_num_reg[rx_dep_num_reg[0]] == rx_dep_num_reg);
  wire t3_found = rx_arr_valid_reg && dep_valid_reg[rx_arr_num_reg[0]] &&
                  (dep_num_reg[rx_arr_num_reg[0]] == rx_arr_num_reg);

  reg match_valid_reg;
  reg match_master_reg;
  reg match_locked_reg;
  reg [TimeW-1:0] t1_reg;
  reg [TimeW-1:0] t2_reg;
  reg [TimeW-1:0] t3_reg;
  reg [TimeW-1:0] t4_reg;

  always @(posedge clk) begin
    if (!rst_n || stamp_clear) begin
      match_valid_reg <= 1'b0;
      arr_valid_reg   <= 2'b00;
      arr_last_reg    <= 1'b0;
    end else begin
      match_valid_reg <= rx_valid_reg && t2_found && t3_found;
      if (rx_valid_reg) begin
        arr_valid_reg[rx_num_reg[0]] <= 1'b1;
        arr_last_reg                 <= rx_num_reg[0];
      end
    end
  end

  always @(posedge clk) begin
    if (rx_valid_reg) begin
      arr_num_reg[rx_num_reg[0]]   <= rx_num_reg;
      arr_stamp_reg[rx_num_reg[0]] <= rx_stamp_reg;
      match_master_reg             <= rx_master_reg;
      match_locked_reg             <= rx_locked_reg;
      t1_reg                       <= rx_dep_reg;
      t2_reg                       <= arr_stamp_reg[rx_dep_num_reg[0]];
      t3_reg                       <= dep_stamp_reg[rx_arr_num_reg[0]];
      t4_reg                       <= rx_arr_reg;
    end
  end

  // One-way differences
  reg             diff_valid_reg;
  reg             diff_master_reg;
  reg             diff_locked_reg;
  reg [TimeW-1:0] there_reg;
  reg [TimeW-1:0] back_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      diff_valid_reg <= 1'b0;
    end else begin
      diff_valid_reg <= match_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (match_valid_reg) begin
      diff_master_reg <= match_master_reg;
      diff_locked_reg <= match_locked_reg;
      there_reg       <= t2_reg - t1_reg;
      back_reg        <= t4_reg - t3_reg;
    end
  end

  // Offset and delay
  reg             sum_valid_reg;
  reg             sum_master_reg;
  reg             sum_locked_reg;
  reg [TimeW-1:0] twice_offset_reg;
  reg             delay_negative_reg;
  wire [TimeW:0] twice_delay = {there_reg[TimeW-1], there_reg} + {back_reg[TimeW-1], back_reg};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      sum_valid_reg <= 1'b0;
    end else begin
      sum_valid_reg <= diff_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (diff_valid_reg) begin
      sum_master_reg     <= diff_master_reg;
      sum_locked_reg     <= diff_locked_reg;
      twice_offset_reg   <= there_reg - back_reg;
      delay_negative_reg <= twice_delay[TimeW];
    end
  end

  // A negative path delay means the stamps cannot belong together, so we drop it
  assign meas_valid  = sum_valid_reg && !delay_negative_reg && ls_active;
  assign meas_master = sum_master_reg;
  assign meas_locked = sum_locked_reg;
  assign meas_offset = {twice_offset_reg[TimeW-1], twice_offset_reg[TimeW-1:1]};
  assign interval    = interval_used;

  assign far_valid   = rx_valid_reg;
  assign far_master  = rx_master_reg;
  assign far_locked  = rx_locked_reg;
  assign far_offset  = rx_offset_reg;

endmodule
