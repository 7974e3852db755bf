// Time unit
`include "abd_defines.vh"
// tm_mono is a monotonic base that only the servo trims and, before lock,
// steps; tm_time adds an offset that software sets or steps on the master and
// that the slave copies from the master's time flits. Both dies exchange
// numbered time flits, and the slave steers its base onto the master's with a
// PI servo. A die is locked only while the far die claims the other role and
// good measurements keep coming. Eight timers fire at absolute visible times.
module abd_time (
    input  wire                           clk,
    input  wire                           rst_n,
    // configuration
    input  wire                           cfg_time_master,
    input  wire [                   31:0] cfg_time_inc,
    input  wire [                   15:0] cfg_sync_interval,
    input  wire [                    7:0] cfg_servo_gain,
    input  wire [                   31:0] cfg_servo_step,
    input  wire                           cfg_time_set,
    input  wire                           cfg_time_step,
    input  wire [        `ABD_TIME_W-1:0] cfg_time_value,
    input  wire                           cfg_evt_wr,
    input  wire [                    2:0] cfg_evt_idx,
    input  wire [        `ABD_TIME_W-1:0] cfg_evt_time,
    input  wire                           cfg_evt_cancel,
    // link state
    input  wire                           ls_active,
    input  wire                           ls_retrain,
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
    // time to other units
    output wire [        `ABD_TIME_W-1:0] tm_mono,
    output wire                           tm_mono_step,
    output wire [        `ABD_TIME_W-1:0] tm_time,
    output wire                           tm_locked,
    output wire                           tm_far_locked,
    output wire [                   31:0] tm_offset,
    // timing port
    output wire [        `ABD_TIME_W-1:0] tp_time,
    output wire                           tp_locked,
    input  wire                           tp_sched_valid,
    output wire                           tp_sched_ready,
    input  wire [                    2:0] tp_sched_idx,
    input  wire [        `ABD_TIME_W-1:0] tp_sched_time,
    output wire [        `ABD_EVENTS-1:0] tp_event,
    output wire [        `ABD_EVENTS-1:0] st_evt_pending
);

  // Servo and lock
  wire                   mono_step;
  wire [`ABD_TIME_W-1:0] mono_step_value;
  wire                   slew_start;
  wire [           32:0] slew_rate;
  wire [           31:0] rate_trim;
  wire                   servo_locked;

  // Exchange results
  wire                   far_valid;
  wire                   far_master;
  wire                   far_locked;
  wire [`ABD_TIME_W-1:0] far_offset;
  wire                   meas_valid;
  wire                   meas_master;
  wire                   meas_locked;
  wire [`ABD_TIME_W-1:0] meas_offset;
  wire [           15:0] interval;
  wire [`ABD_TIME_W-1:0] offset;

  // Lock
  reg                    locked_reg;
  reg                    far_master_reg;
  reg  [           20:0] silence_reg;
  wire                   silent;

  // Software changes to the offset
  wire                   offset_set = cfg_time_master && cfg_time_set;
  wire                   offset_step = cfg_time_master && cfg_time_step && !cfg_time_set;
  wire                   offset_copy = !cfg_time_master && far_valid && far_master;
  wire                   link_lost = !ls_active && !ls_retrain;
  wire                   flush = link_lost || mono_step;

  abd_time_count u_count (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_time_inc   (cfg_time_inc),
      .rate_trim      (rate_trim),
      .slew_start     (slew_start),
      .slew_rate      (slew_rate),
      .mono_step      (mono_step),
      .mono_step_value(mono_step_value),
      .offset_set     (offset_set),
      .offset_step    (offset_step),
      .offset_copy    (offset_copy),
      .offset_value   (offset_copy ? far_offset : cfg_time_value),
      .mono           (tm_mono),
      .visible        (tm_time),
      .offset         (offset)
  );

  abd_time_sync u_sync (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_time_master    (cfg_time_master),
      .cfg_sync_interval  (cfg_sync_interval),
      .locked             (tm_locked),
      .ls_active          (ls_active),
      .link_lost          (link_lost),
      .flush              (flush),
      .offset             (offset),
      .tm_tx_req          (tm_tx_req),
      .tm_tx_payload      (tm_tx_payload),
      .pk_tm_ack          (pk_tm_ack),
      .lt_time_stamp_valid(lt_time_stamp_valid),
      .lt_time_stamp      (lt_time_stamp),
      .rx_time_valid      (rx_time_valid),
      .rx_time_payload    (rx_time_payload),
      .rx_time_stamp      (rx_time_stamp),
      .far_valid          (far_valid),
      .far_master         (far_master),
      .far_locked         (far_locked),
      .far_offset         (far_offset),
      .meas_valid         (meas_valid),
      .meas_master        (meas_master),
      .meas_locked        (meas_locked),
      .meas_offset        (meas_offset),
      .interval           (interval)
  );

  abd_time_servo u_servo (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_time_master(cfg_time_master),
      .cycle_length   (cfg_time_inc[31:8]),
      .cfg_servo_gain (cfg_servo_gain),
      .cfg_servo_step (cfg_servo_step),
      .ls_active      (ls_active),
      .ls_retrain     (ls_retrain),
      .silent         (silent),
      .meas_valid     (meas_valid),
      .meas_master    (meas_master),
      .meas_locked    (meas_locked),
      .meas_offset    (meas_offset),
      .mono_step      (mono_step),
      .mono_step_value(mono_step_value),
      .slew_start     (slew_start),
      .slew_rate      (slew_rate),
      .rate_trim      (rate_trim),
      .locked         (servo_locked),
      .offset_ns      (tm_offset)
  );

  abd_time_events u_events (
      .clk           (clk),
      .rst_n         (rst_n),
      .visible       (tm_time),
      .cfg_evt_wr    (cfg_evt_wr),
      .cfg_evt_idx   (cfg_evt_idx),
      .cfg_evt_time  (cfg_evt_time),
      .cfg_evt_cancel(cfg_evt_cancel),
      .tp_sched_valid(tp_sched_valid),
      .tp_sched_ready(tp_sched_ready),
      .tp_sched_idx  (tp_sched_idx),
      .tp_sched_time (tp_sched_time),
      .tp_event      (tp_event),
      .st_evt_pending(st_evt_pending)
  );

  // Link up since the last link loss, for the master's lock
  reg master_up_reg;

  always @(posedge clk) begin
    if (!rst_n || link_lost) begin
      master_up_reg <= 1'b0;
    end else if (ls_active) begin
      master_up_reg <= 1'b1;
    end
  end

  // Far die's role and lock, from its last time flit. The deterministic send
  // queue waits for the far lock, because the far die releases our messages
  // on its own base. A flit from a die in our own role never counts as locked,
  // or two masters would open their ports for the cycle before the far role
  // closes them.
  reg far_locked_reg;

  always @(posedge clk) begin
    if (!rst_n || link_lost) begin
      far_master_reg <= 1'b0;
      far_locked_reg <= 1'b0;
    end else if (far_valid) begin
      far_master_reg <= far_master;
      far_locked_reg <= far_locked && (far_master != cfg_time_master);
    end
  end

  // Cycles with the link up since the last good measurement
  wire good_measurement = meas_valid && (meas_master != cfg_time_master);

  always @(posedge clk) begin
    if (!rst_n || link_lost || good_measurement) begin
      silence_reg <= 21'd0;
    end else if ((ls_active || ls_retrain) && !(&silence_reg)) begin
      silence_reg <= silence_reg + 1'b1;
    end
  end

  assign silent = (cfg_sync_interval == 16'd0) || (silence_reg >= {1'b0, interval, 4'd0});

  always @(posedge clk) begin
    if (!rst_n) begin
      locked_reg <= 1'b0;
    end else begin
      locked_reg <= !link_lost && !silent && (far_master_reg != cfg_time_master) &&
          (cfg_time_master ? (master_up_reg || ls_active) : servo_locked);
    end
  end

  assign tm_locked     = locked_reg;
  assign tm_far_locked = far_locked_reg;
  assign tp_time       = tm_time;
  assign tp_locked     = tm_locked;

  // A step reaches tm_mono three cycles after the servo gives it, through the split adder and
  // the output register of the counter
  reg [2:0] mono_step_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mono_step_reg <= 3'd0;
    end else begin
      mono_step_reg <= {mono_step_reg[1:0], mono_step};
    end
  end

  assign tm_mono_step = mono_step_reg[2];

endmodule
