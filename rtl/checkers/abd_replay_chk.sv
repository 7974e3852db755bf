// Assertions of the replay unit
`include "abd_defines.vh"
module abd_replay_chk (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   ls_active,
    input wire                   ls_link_init,
    input wire                   ls_flush,
    input wire                   ls_retrain,
    input wire                   pk_flit_valid,
    input wire [            1:0] pk_flit_kind,
    input wire                   rp_flit_ready,
    input wire                   rp_full,
    input wire                   rp_beat_valid,
    input wire [`ABD_BEAT_W-1:0] rp_beat_data,
    input wire                   rp_beat_first,
    input wire                   rp_beat_time,
    input wire                   lt_beat_ready,
    input wire                   rp_retrain_req,
    input wire                   rp_no_progress,
    input wire                   ev_replay,
    input wire [ `ABD_SEQ_W-1:0] wr_seq_reg,
    input wire [ `ABD_SEQ_W-1:0] ack_seq_reg,
    input wire [ `ABD_SEQ_W-1:0] rd_seq_reg,
    input wire                   read_now,
    input wire                   write_now,
    input wire [            1:0] slot_valid_reg,
    input wire                   withdraw
);

  wire                  link_on = ls_active && !ls_retrain && !ls_link_init && !ls_flush;
  wire                  beat_taken = rp_beat_valid && lt_beat_ready;
  wire [`ABD_SEQ_W-1:0] count = wr_seq_reg - ack_seq_reg;
  wire [`ABD_SEQ_W-1:0] rd_offset = rd_seq_reg - ack_seq_reg;
  reg                   need_second;

  always @(posedge clk) begin
    if (!rst_n || ls_link_init) begin
      need_second <= 1'b0;
    end else if (beat_taken) begin
      need_second <= rp_beat_first;
    end
  end

  // Reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !rp_beat_valid && !rp_flit_ready &&
                   !rp_retrain_req && !rp_no_progress && !ev_replay);

  // Packer side
  a_no_seq_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pk_flit_valid && pk_flit_kind == `ABD_KIND_SEQ |-> !rp_full);
  a_kind_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pk_flit_valid |-> pk_flit_kind == `ABD_KIND_SEQ ||
                   pk_flit_kind == `ABD_KIND_TIME);

  // Lane side
  a_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n || !link_on)
                   rp_beat_valid && !lt_beat_ready && !withdraw |=> rp_beat_valid && $stable(
      rp_beat_data
  ) && $stable(
      rp_beat_first
  ));
  a_withdraw_first :
  assert property (@(posedge clk) disable iff (!rst_n) withdraw |-> rp_beat_first && !lt_beat_ready);
  a_beats_flow :
  assert property (@(posedge clk) disable iff (!rst_n) link_on [* 8] |-> rp_beat_valid || $past(
      rp_beat_valid
  ) || $past(
      rp_beat_valid, 2
  ));
  a_beat_pairs :
  assert property (@(posedge clk) disable iff (!rst_n) beat_taken |-> rp_beat_first == !need_second);
  a_time_flag :
  assert property (@(posedge clk) disable iff (!rst_n) rp_beat_time |-> rp_beat_valid);

  // Window and replay RAM
  a_window :
  assert property (@(posedge clk) disable iff (!rst_n)
                   count <= `ABD_REPLAY_DEPTH && rd_offset <= count);
  a_full :
  assert property (@(posedge clk) disable iff (!rst_n) rp_full == (count == `ABD_REPLAY_DEPTH));
  a_ram_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(read_now && write_now));
  a_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n) rp_flit_ready |-> slot_valid_reg != 2'b11);
  a_held_in_replay :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rp_flit_ready |-> `ABD_SEQ_W'(wr_seq_reg - rd_seq_reg) <= 1);
  a_retrain_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rp_retrain_req |=> !rp_retrain_req);
  a_stuck_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) rp_no_progress |-> count != 0);

  c_replay :
  cover property (@(posedge clk) disable iff (!rst_n) ev_replay);
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) rp_full && pk_flit_valid);
  c_retrain :
  cover property (@(posedge clk) disable iff (!rst_n) rp_retrain_req);
  c_retrain_stuck :
  cover property (@(posedge clk) disable iff (!rst_n) rp_retrain_req && rp_no_progress);

endmodule

bind abd_replay abd_replay_chk u_abd_replay_chk (.*);
