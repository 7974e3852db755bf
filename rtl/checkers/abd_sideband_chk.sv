// Assertions for abd_sideband
`include "abd_defines.vh"
module abd_sideband_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       sb_tx,
    input logic [7:0] bit_time_reg,
    input logic       rg_rw_req_valid,
    input logic       sb_rw_req_ready,
    input logic       sb_rw_rsp_valid,
    input logic       sb_ra_req_valid,
    input logic       rg_ra_rsp_valid,
    input logic       lt_req_valid,
    input logic       sb_lt_req_ready,
    input logic       sb_lt_req_done,
    input logic       lt_rsp_valid,
    input logic       sb_lt_rsp_ready,
    input logic       sb_lt_rsp_done,
    input logic [3:0] inflight_reg,
    input logic [2:0] rq_tries_reg,
    input logic       rq_busy_reg,
    input logic       ev_sb_err,
    input logic       sb_msg_valid
);

  localparam logic [2:0] RW_TRIES = 3'd5;
  localparam int RESEND_TICKS = 256;
  localparam int FRAME_BITS = 74;

  // Quiet in reset
  always_comb begin
    if (!rst_n) begin
      assert (!sb_rw_req_ready && !sb_rw_rsp_valid && !sb_ra_req_valid);
      assert (!sb_lt_req_ready && !sb_lt_rsp_ready && !sb_lt_req_done && !sb_lt_rsp_done);
      assert (!ev_sb_err && !sb_msg_valid);
    end
  end

  // Remote requests: one in flight, one response each, in bounded time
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
      end else if (rw_open) begin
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

  // One frame on the line at a time, idle high
  a_one_frame :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(inflight_reg));
  a_idle_high :
  assert property (@(posedge clk) disable iff (!rst_n) (inflight_reg == 4'd0) |-> sb_tx);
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

endmodule

bind abd_sideband abd_sideband_chk u_sideband_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .sb_tx          (sb_tx),
    .bit_time_reg   (bit_time_reg),
    .rg_rw_req_valid(rg_rw_req_valid),
    .sb_rw_req_ready(sb_rw_req_ready),
    .sb_rw_rsp_valid(sb_rw_rsp_valid),
    .sb_ra_req_valid(sb_ra_req_valid),
    .rg_ra_rsp_valid(rg_ra_rsp_valid),
    .lt_req_valid   (lt_req_valid),
    .sb_lt_req_ready(sb_lt_req_ready),
    .sb_lt_req_done (sb_lt_req_done),
    .lt_rsp_valid   (lt_rsp_valid),
    .sb_lt_rsp_ready(sb_lt_rsp_ready),
    .sb_lt_rsp_done (sb_lt_rsp_done),
    .inflight_reg   (inflight_reg),
    .rq_tries_reg   (rq_tries_reg),
    .rq_busy_reg    (rq_busy_reg),
    .ev_sb_err      (ev_sb_err),
    .sb_msg_valid   (sb_msg_valid)
);
