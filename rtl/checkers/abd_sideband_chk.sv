// Assertions for abd_sideband
`include "abd_defines.vh"
`include "link/abd_sb_msg.vh"
module abd_sideband_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        sb_tx,
    input logic [ 7:0] bit_time_reg,
    input logic        rg_rw_req_valid,
    input logic        sb_rw_req_ready,
    input logic        sb_rw_rsp_valid,
    input logic        sb_ra_req_valid,
    input logic        rg_ra_rsp_valid,
    input logic        lt_req_valid,
    input logic        sb_lt_req_ready,
    input logic        sb_lt_req_done,
    input logic        lt_rsp_valid,
    input logic        sb_lt_rsp_ready,
    input logic        sb_lt_rsp_done,
    input logic [ 3:0] inflight_reg,
    input logic [ 2:0] rq_tries_reg,
    input logic        rq_busy_reg,
    input logic        ev_sb_err,
    input logic        sb_msg_valid,
    input logic        lt_open,
    input logic        lt_restart,
    input logic        rw_req_taken,
    input logic [63:0] tx_data,
    input logic        rq_first,
    input logic        rq_answer,
    input logic [ 2:0] rq_give_ups_reg,
    input logic        rs_flush,
    input logic        rs_store_valid_reg,
    input logic [ 3:0] session_reg,
    input logic [ 3:0] far_session_reg,
    input logic        tx_accept,
    input logic        tx_done,
    input logic        rx_line,
    input logic        rx_stop_low,
    input logic        rx_start,
    input logic        rx_break,
    input logic        rx_error,
    input logic        tx_break
);

  localparam logic [2:0] RW_TRIES = 3'd5;
  localparam logic [2:0] RW_GIVE_UP_LIMIT = 3'd7;
  localparam int TAG_W = `ABD_SBM_RW_TAG_W;
  localparam int RESEND_TICKS = 256;
  localparam int FRAME_BITS = 74;
  localparam int BREAK_BITS = 76;
  localparam int GUARD_BITS = 2;
  localparam int ARM_BITS = 75;

  // Quiet in reset
  always_comb begin
    if (!rst_n) begin
      assert (!sb_rw_req_ready && !sb_rw_rsp_valid && !sb_ra_req_valid);
      assert (!sb_lt_req_ready && !sb_lt_rsp_ready && !sb_lt_req_done && !sb_lt_rsp_done);
      assert (!ev_sb_err && !sb_msg_valid);
      assert (!sb_tx);
    end
  end

  // The counts below assume one bit time. The register takes its first value
  // one cycle after reset, and any later change turns the checks off until the
  // next reset.
  logic steady;
  logic first_cycle;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      steady      <= 1'b1;
      first_cycle <= 1'b1;
    end else begin
      first_cycle <= 1'b0;
      if (!first_cycle && $changed(bit_time_reg)) steady <= 1'b0;
    end
  end

  // Break after reset: low for 76 bit times, then high for 2 before any frame
  logic [ 1:0] break_phase;
  logic [15:0] break_cycles;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      break_phase  <= 2'd0;
      break_cycles <= '0;
    end else if (break_phase != 2'd2) begin
      break_cycles <= break_cycles + 16'd1;
      if (break_phase == 2'd0 && break_cycles + 16'd1 == 16'(BREAK_BITS * bit_time_reg)) begin
        break_phase  <= 2'd1;
        break_cycles <= '0;
      end else if (break_phase == 2'd1 && break_cycles + 16'd1 == 16'(GUARD_BITS * bit_time_reg)) begin
        break_phase <= 2'd2;
      end
    end
  end

  a_break_low :
  assert property (@(posedge clk) disable iff (!rst_n) steady && break_phase == 2'd0 |-> !sb_tx);
  a_guard_high :
  assert property (@(posedge clk) disable iff (!rst_n) steady && break_phase == 2'd1 |-> sb_tx);
  a_no_frame_in_break :
  assert property (@(posedge clk) disable iff (!rst_n) steady && break_phase != 2'd2 |-> !tx_accept);
  a_idle_between_frames :
  assert property (@(posedge clk) disable iff (!rst_n) tx_done |-> sb_tx ##1 sb_tx);

  // Receiver: a break event follows a low stop bit with the line low for one
  // bit time, and is no frame error
  logic       stop_low_seen;
  logic [8:0] stop_age;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stop_low_seen <= 1'b0;
      stop_age      <= '0;
    end else if (rx_stop_low) begin
      stop_low_seen <= 1'b1;
      stop_age      <= '0;
    end else begin
      if (rx_line) stop_low_seen <= 1'b0;
      if (stop_age != 9'h1FF) stop_age <= stop_age + 9'd1;
    end
  end

  a_break_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_break && steady |-> stop_low_seen && stop_age == 9'(bit_time_reg));
  a_break_no_error :
  assert property (@(posedge clk) disable iff (!rst_n) rx_break |-> !rx_error ##1 !ev_sb_err);

  // Receiver arming: no start bit after reset until the line was high for 75
  // bit times, or low for 75 and then high for one, and after a break until
  // it was high for one
  logic        rx_armed;
  logic        long_low;
  logic [15:0] high_run;
  logic [15:0] low_run;
  wire  [15:0] high_next = rx_line ? high_run + 16'd1 : 16'd0;
  wire  [15:0] low_next = rx_line ? 16'd0 : low_run + 16'd1;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_armed <= 1'b0;
      long_low <= 1'b0;
      high_run <= '0;
      low_run  <= '0;
    end else begin
      high_run <= high_next;
      low_run  <= low_next;
      if (rx_break) begin
        rx_armed <= 1'b0;
        long_low <= 1'b1;
      end else begin
        if (low_next >= 16'(ARM_BITS * bit_time_reg)) long_low <= 1'b1;
        if (high_next >= 16'(ARM_BITS * bit_time_reg) ||
            (long_low && high_next >= 16'(bit_time_reg))) begin
          rx_armed <= 1'b1;
        end
      end
    end
  end

  a_start_when_armed :
  assert property (@(posedge clk) disable iff (!rst_n) rx_start && steady |-> rx_armed);

  // Remote requests: one in flight, one response each, in bounded time while
  // the session is open
  logic        rw_open;
  logic [31:0] rw_age;
  logic        ra_open;
  logic        took_before;
  always_ff @(posedge clk) begin
    took_before <= rg_rw_req_valid && sb_rw_req_ready;
    if (!rst_n) begin
      rw_open <= 1'b0;
      rw_age  <= '0;
      ra_open <= 1'b0;
    end else begin
      if (rg_rw_req_valid && sb_rw_req_ready) begin
        rw_open <= 1'b1;
        rw_age  <= '0;
      end else if (sb_rw_rsp_valid) begin
        rw_open <= 1'b0;
      end else if (rw_open && lt_open) begin
        rw_age <= rw_age + 1;
      end
      if (sb_ra_req_valid) begin
        ra_open <= 1'b1;
      end else if (rg_ra_rsp_valid) begin
        ra_open <= 1'b0;
      end
    end
  end

  a_rsp_only_when_open :
  assert property (@(posedge clk) disable iff (!rst_n) sb_rw_rsp_valid |-> rw_open);
  a_no_accept_when_open :
  assert property (@(posedge clk) disable iff (!rst_n) sb_rw_req_ready |-> !rw_open || sb_rw_rsp_valid);
  a_rsp_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      rw_open |-> rw_age < (RW_TRIES + 1) * (RESEND_TICKS + FRAME_BITS + 2) * (bit_time_reg + 1));
  a_tries_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) rq_tries_reg <= RW_TRIES);
  a_rsp_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) sb_rw_rsp_valid |=> !sb_rw_rsp_valid);

  // Local accesses for the far die, one at a time
  a_ra_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) sb_ra_req_valid |=> !sb_ra_req_valid);
  a_ra_one_open :
  assert property (@(posedge clk) disable iff (!rst_n) sb_ra_req_valid |-> !ra_open);

  // One frame on the line at a time, idle high after the break
  a_one_frame :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(inflight_reg));
  a_idle_high :
  assert property (@(posedge clk) disable iff (!rst_n)
      (inflight_reg == 4'd0) && (break_phase == 2'd2 || !steady) && !tx_break |-> sb_tx);
  a_accept_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sb_lt_req_ready || sb_lt_rsp_ready) |-> inflight_reg == 4'd0);
  a_done_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb_lt_req_ready |-> ##1 (!sb_lt_rsp_done && !sb_lt_req_done) [* FRAME_BITS * 2 - 1]);
  a_busy_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
      rg_rw_req_valid && sb_rw_req_ready |=> !sb_rw_req_ready);
  a_busy_tracks :
  assert property (@(posedge clk) disable iff (!rst_n)
      !took_before |-> rw_open == (rq_busy_reg || sb_rw_rsp_valid));

  // Register tags: one step per new request, resends repeat it, and a request
  // that is not a flush is at most 7 tags past the last matching reply or our
  // own SBINIT, so it never meets the far store of an older request.
  wire  [TAG_W-1:0] sent_tag = tx_data[`ABD_SBM_RW_TAG];
  wire              sent_flush = tx_data[`ABD_SBM_FLUSH];
  wire  [      3:0] sent_stamp = tx_data[`ABD_SBM_SESSION];
  logic [TAG_W-1:0] last_tag;
  logic [      3:0] last_stamp;
  logic [      3:0] new_tags;
  always_ff @(posedge clk) begin
    if (rw_req_taken && rq_first) begin
      last_stamp <= sent_stamp;
    end
    if (!rst_n || lt_restart) begin
      last_tag <= '0;
      new_tags <= '0;
    end else begin
      if (rw_req_taken && rq_first) begin
        last_tag <= sent_tag;
        new_tags <= rq_answer ? 4'd0 : (new_tags == 4'd15 ? new_tags : new_tags + 4'd1);
      end else if (rq_answer) begin
        new_tags <= '0;
      end
    end
  end

  a_tag_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      rw_req_taken && rq_first && !lt_restart |-> sent_tag == last_tag + 1'b1);
  a_tag_repeat :
  assert property (@(posedge clk) disable iff (!rst_n)
      rw_req_taken && !rq_first |-> sent_tag == last_tag);

  // Sessions: a request is stamped with the far session at its first send and
  // keeps the stamp, and SBINIT messages carry our own session
  a_stamp_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      rw_req_taken && rq_first |-> sent_stamp == far_session_reg);
  a_stamp_repeat :
  assert property (@(posedge clk) disable iff (!rst_n)
      rw_req_taken && !rq_first |-> sent_stamp == last_stamp);
  a_sbinit_session :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sb_lt_req_ready || sb_lt_rsp_ready) &&
      (tx_data[63:60] == `ABD_SBM_SBINIT_REQ || tx_data[63:60] == `ABD_SBM_SBINIT_RSP)
      |-> tx_data[`ABD_SBM_SESSION] == session_reg);
  a_tag_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      rw_req_taken && rq_first && !sent_flush |-> new_tags < 4'd7);
  a_flush_when_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      rw_req_taken && rq_first |-> sent_flush == (rq_give_ups_reg == RW_GIVE_UP_LIMIT));
  a_give_ups_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) rq_give_ups_reg <= RW_GIVE_UP_LIMIT);

  // A flush empties the store and runs no access
  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n) rs_flush |=> !rs_store_valid_reg);
  a_flush_no_access :
  assert property (@(posedge clk) disable iff (!rst_n) rs_flush |=> !sb_ra_req_valid);

endmodule

bind abd_sideband abd_sideband_chk u_sideband_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .sb_tx             (sb_tx),
    .bit_time_reg      (bit_time_reg),
    .rg_rw_req_valid   (rg_rw_req_valid),
    .sb_rw_req_ready   (sb_rw_req_ready),
    .sb_rw_rsp_valid   (sb_rw_rsp_valid),
    .sb_ra_req_valid   (sb_ra_req_valid),
    .rg_ra_rsp_valid   (rg_ra_rsp_valid),
    .lt_req_valid      (lt_req_valid),
    .sb_lt_req_ready   (sb_lt_req_ready),
    .sb_lt_req_done    (sb_lt_req_done),
    .lt_rsp_valid      (lt_rsp_valid),
    .sb_lt_rsp_ready   (sb_lt_rsp_ready),
    .sb_lt_rsp_done    (sb_lt_rsp_done),
    .inflight_reg      (inflight_reg),
    .rq_tries_reg      (rq_tries_reg),
    .rq_busy_reg       (rq_busy_reg),
    .ev_sb_err         (ev_sb_err),
    .sb_msg_valid      (sb_msg_valid),
    .lt_open           (lt_open),
    .lt_restart        (lt_restart),
    .rw_req_taken      (accepted[SRC_RW_REQ]),
    .tx_data           (tx_data),
    .rq_first          (rq_first),
    .rq_answer         (rq_answer),
    .rq_give_ups_reg   (rq_give_ups_reg),
    .rs_flush          (rs_flush),
    .rs_store_valid_reg(rs_store_valid_reg),
    .session_reg       (session_reg),
    .far_session_reg   (far_session_reg),
    .tx_accept         (tx_accept),
    .tx_done           (tx_done),
    .rx_line           (u_rx.line),
    .rx_stop_low       (u_rx.bit_mid && (u_rx.next_index == 7'd73) && !u_rx.line),
    .rx_start          ((u_rx.state_reg == 3'd0) && !u_rx.line),
    .rx_break          (rx_break),
    .rx_error          (rx_error),
    .tx_break          (u_tx.break_reg)
);
