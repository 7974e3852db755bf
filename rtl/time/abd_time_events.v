// Event timers at absolute visible times
`include "abd_defines.vh"
// Each timer compares its target with the visible time every cycle and fires
// once when time is at or past the target, then disarms, so a step forward
// over a target fires it and a step back never fires it again. Register writes
// arm and cancel timers directly; timing-port requests wait in a one-entry
// stage for a cycle without a register write.
module abd_time_events (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [`ABD_TIME_W-1:0] visible,
    input  wire                   cfg_evt_wr,
    input  wire [            2:0] cfg_evt_idx,
    input  wire [`ABD_TIME_W-1:0] cfg_evt_time,
    input  wire                   cfg_evt_cancel,
    input  wire                   tp_sched_valid,
    output wire                   tp_sched_ready,
    input  wire [            2:0] tp_sched_idx,
    input  wire [`ABD_TIME_W-1:0] tp_sched_time,
    output wire [`ABD_EVENTS-1:0] tp_event,
    output wire [`ABD_EVENTS-1:0] st_evt_pending
);

  localparam integer Events = `ABD_EVENTS;
  localparam integer TimeW = `ABD_TIME_W;

  // Timing-port stage
  reg              hold_valid_reg;
  reg  [      2:0] hold_idx_reg;
  reg  [TimeW-1:0] hold_time_reg;

  wire             register_access = cfg_evt_wr || cfg_evt_cancel;
  wire             hold_drain = hold_valid_reg && !register_access;
  wire             sched_ready = rst_n && (!hold_valid_reg || hold_drain);
  wire             sched_take = tp_sched_valid && sched_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg <= 1'b0;
    end else begin
      if (sched_take) begin
        hold_valid_reg <= 1'b1;
      end else if (hold_drain) begin
        hold_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (sched_take) begin
      hold_idx_reg  <= tp_sched_idx;
      hold_time_reg <= tp_sched_time;
    end
  end

  assign tp_sched_ready = sched_ready;

  // Timers
  reg  [Events-1:0] pending_reg;
  reg  [Events-1:0] fresh_reg;
  reg  [Events-1:0] reached_reg;
  reg  [Events-1:0] event_reg;
  reg  [ TimeW-1:0] target_reg    [0:Events-1];

  wire [Events-1:0] arm_select;
  wire [Events-1:0] cancel_select;
  wire [Events-1:0] fire;

  genvar e;
  generate
    for (e = 0; e < Events; e = e + 1) begin : g_timer
      assign arm_select[e] = (cfg_evt_wr && !cfg_evt_cancel && (cfg_evt_idx == e)) ||
                             (hold_drain && (hold_idx_reg == e));
      assign cancel_select[e] = cfg_evt_cancel && (cfg_evt_idx == e);

      // A target written last cycle has not been compared yet, so fresh blocks it
      assign fire[e] = pending_reg[e] && reached_reg[e] && !fresh_reg[e] &&
                       !arm_select[e] && !cancel_select[e];

      always @(posedge clk) begin
        if (arm_select[e]) begin
          target_reg[e] <= cfg_evt_wr ? cfg_evt_time : hold_time_reg;
        end
        reached_reg[e] <= visible >= target_reg[e];
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= {Events{1'b0}};
      fresh_reg   <= {Events{1'b0}};
      event_reg   <= {Events{1'b0}};
    end else begin
      pending_reg <= (pending_reg | arm_select) & ~cancel_select & ~fire;
      fresh_reg   <= arm_select;
      event_reg   <= fire;
    end
  end

  assign tp_event       = rst_n ? event_reg : {Events{1'b0}};
  assign st_evt_pending = pending_reg;

endmodule
