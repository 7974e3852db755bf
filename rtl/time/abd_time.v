// Time unit: time counter, sync exchange, PI servo and event scheduler
`include "abd_defines.vh"
// The unit is not built yet, so its inputs are ignored and its outputs held idle
/* verilator lint_off UNUSEDSIGNAL */
module abd_time (
    input  wire                              clk,
    input  wire                              rst_n,
    // configuration
    input  wire                              cfg_time_master,
    input  wire [                      31:0] cfg_time_inc,
    input  wire [                      15:0] cfg_sync_interval,
    input  wire [                       7:0] cfg_servo_gain,
    input  wire [                      31:0] cfg_servo_step,
    input  wire                              cfg_time_set,
    input  wire                              cfg_time_step,
    input  wire [           `ABD_TIME_W-1:0] cfg_time_value,
    input  wire                              cfg_evt_wr,
    input  wire [                       2:0] cfg_evt_idx,
    input  wire [           `ABD_TIME_W-1:0] cfg_evt_time,
    input  wire                              cfg_evt_cancel,
    // link state
    input  wire                              ls_active,
    input  wire                              ls_retrain,
    // time flit send
    output wire                              tm_tx_req,
    output wire [   `ABD_TIME_PAYLOAD_W-1:0] tm_tx_payload,
    input  wire                              pk_tm_ack,
    input  wire                              lt_time_stamp_valid,
    input  wire [           `ABD_TIME_W-1:0] lt_time_stamp,
    // time flit receive
    input  wire                              rx_time_valid,
    input  wire [   `ABD_TIME_PAYLOAD_W-1:0] rx_time_payload,
    input  wire [           `ABD_TIME_W-1:0] rx_time_stamp,
    // time to other units
    output wire [           `ABD_TIME_W-1:0] tm_mono,
    output wire [           `ABD_TIME_W-1:0] tm_time,
    output wire                              tm_locked,
    output wire [                      31:0] tm_offset,
    // timing port
    output wire [           `ABD_TIME_W-1:0] tp_time,
    output wire                              tp_locked,
    input  wire                              tp_sched_valid,
    output wire                              tp_sched_ready,
    input  wire [                       2:0] tp_sched_idx,
    input  wire [           `ABD_TIME_W-1:0] tp_sched_time,
    output wire [          `ABD_EVENTS-1:0]  tp_event,
    output wire [          `ABD_EVENTS-1:0]  st_evt_pending
);

  assign tm_tx_req      = 1'b0;
  assign tm_tx_payload  = {`ABD_TIME_PAYLOAD_W{1'b0}};
  assign tm_mono        = {`ABD_TIME_W{1'b0}};
  assign tm_time        = {`ABD_TIME_W{1'b0}};
  assign tm_locked      = 1'b0;
  assign tm_offset      = 32'd0;
  assign tp_time        = {`ABD_TIME_W{1'b0}};
  assign tp_locked      = 1'b0;
  assign tp_sched_ready = 1'b0;
  assign tp_event       = {`ABD_EVENTS{1'b0}};
  assign st_evt_pending = {`ABD_EVENTS{1'b0}};

/* verilator lint_on UNUSEDSIGNAL */
endmodule
