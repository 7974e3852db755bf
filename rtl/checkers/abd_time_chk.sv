// Time unit assertions
`include "abd_defines.vh"
module abd_time_chk (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           cfg_time_master,
    input logic                           ls_active,
    input logic                           ls_retrain,
    input logic                           tm_tx_req,
    input logic [`ABD_TIME_PAYLOAD_W-1:0] tm_tx_payload,
    input logic                           pk_tm_ack,
    input logic [        `ABD_TIME_W-1:0] tm_mono,
    input logic                           tm_locked,
    input logic                           tp_sched_ready,
    input logic [        `ABD_EVENTS-1:0] tp_event,
    input logic [        `ABD_EVENTS-1:0] st_evt_pending,
    input logic                           mono_step,
    input logic                           servo_locked,
    input logic [                   15:0] cfg_sync_interval,
    input logic                           far_master,
    input logic                           tm_far_locked
);

  // The base steps three cycles after the servo asks for it. The output stays 0 for two cycles
  // after a reset of any length, so rst_n must have been high in each of the last four cycles.
  property p_mono_rises;
    @(posedge clk) disable iff (!rst_n) ($past(
        rst_n, 1
    ) && $past(
        rst_n, 2
    ) && $past(
        rst_n, 3
    ) && $past(
        rst_n, 4
    ) && !$past(
        mono_step, 3
    )) |-> $signed(
        tm_mono - $past(tm_mono)
    ) > 0;
  endproperty
  a_mono_rises :
  assert property (p_mono_rises);

  // Send request
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tm_tx_req && !pk_tm_ack && ls_active) |=> tm_tx_req);
  a_payload_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tm_tx_req && !pk_tm_ack && ls_active) |=> $stable(
      tm_tx_payload
  ));
  // A request rises only on an active link, then waits for the packer
  a_req_needs_link :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (tm_tx_req && !$past(tm_tx_req)) |-> $past(ls_active));

  // Nothing of the old link is sent in the next one
  a_req_dropped_at_loss :
  assert property (@(posedge clk) disable iff (!rst_n) (!ls_active && !ls_retrain) |=> !tm_tx_req);

  // Quiet in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> (!tm_tx_req && !tp_sched_ready && tp_event == '0));

  // Timers
  generate
    for (genvar i = 0; i < `ABD_EVENTS; i++) begin : g_event
      a_event_pulse :
      assert property (@(posedge clk) disable iff (!rst_n) tp_event[i] |=> !tp_event[i]);
      a_event_was_pending :
      assert property (@(posedge clk) disable iff (!rst_n) tp_event[i] |-> ($past(
          st_evt_pending[i]
      ) && !st_evt_pending[i]));
    end
  endgenerate

  // Servo
  a_step_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n) mono_step |-> !servo_locked);
  a_master_no_step :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_time_master |-> !mono_step);
  a_lock_needs_link :
  assert property (@(posedge clk) disable iff (!rst_n) (tm_locked && cfg_time_master) |-> $past(
      ls_active
  ) || $past(
      tm_locked
  ));


  // Lock needs the other role on the far die and a running exchange
  a_lock_other_role :
  assert property (@(posedge clk) disable iff (!rst_n) tm_locked |-> $past(
      far_master != cfg_time_master
  ));
  a_lock_interval :
  assert property (@(posedge clk) disable iff (!rst_n) tm_locked |-> $past(cfg_sync_interval != 16'd0));
  a_far_lock_other_role :
  assert property (@(posedge clk) disable iff (!rst_n) tm_far_locked |-> (far_master != $past(
      cfg_time_master
  )) || $stable(
      tm_far_locked
  ));

endmodule

bind abd_time abd_time_chk u_time_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg_time_master(cfg_time_master),
    .ls_active      (ls_active),
    .ls_retrain     (ls_retrain),
    .tm_tx_req      (tm_tx_req),
    .tm_tx_payload  (tm_tx_payload),
    .pk_tm_ack      (pk_tm_ack),
    .tm_mono        (tm_mono),
    .tm_locked      (tm_locked),
    .tp_sched_ready (tp_sched_ready),
    .tp_event       (tp_event),
    .st_evt_pending (st_evt_pending),
    .mono_step        (u_servo.step_reg),
    .servo_locked     (u_servo.locked_reg),
    .cfg_sync_interval(cfg_sync_interval),
    .far_master       (far_master_reg),
    .tm_far_locked    (tm_far_locked)
);
