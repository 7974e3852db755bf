// A resent register request never runs twice
`include "abd_defines.vh"
`include "link/abd_sb_msg.vh"
module abd_sideband_prop_chk (
    input logic clk,
    input logic rst_n,
    input logic restart,
    input logic rx_rw_req,
    input logic [`ABD_SBM_RW_TAG_W-1:0] rx_tag,
    input logic rs_flush,
    input logic sb_ra_req_valid,
    input logic [`ABD_SBM_SESSION_W-1:0] rx_session,
    input logic [`ABD_SBM_SESSION_W-1:0] session_reg,
    input logic heard_reg
);

  logic ran_valid;
  logic [`ABD_SBM_RW_TAG_W-1:0] ran_tag;
  logic [`ABD_SBM_RW_TAG_W-1:0] request_tag_q;
  logic current_q;

  always_ff @(posedge clk) begin
    if (rx_rw_req) request_tag_q <= rx_tag;
    if (rx_rw_req) current_q <= heard_reg && (rx_session == session_reg);
    if (!rst_n || restart || rs_flush) begin
      ran_valid <= 1'b0;
    end else if (sb_ra_req_valid) begin
      ran_valid <= 1'b1;
      ran_tag   <= request_tag_q;
    end
  end

  // Copies of the request that ran last, with no SBINIT or flush since, are answered and not run
  a_no_second_run :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rx_rw_req && ran_valid && rx_tag == ran_tag && !sb_ra_req_valid |=>
                   !sb_ra_req_valid);

  // Only a request stamped with our session, received after we heard the far die, runs
  a_run_in_session :
  assert property (@(posedge clk) disable iff (!rst_n) sb_ra_req_valid |-> current_q);

endmodule

bind abd_sideband abd_sideband_prop_chk u_abd_sideband_prop_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .restart        (restart),
    .rx_rw_req      (rx_rw_req),
    .rx_tag         (rx_tag),
    .rs_flush       (rs_flush),
    .sb_ra_req_valid(sb_ra_req_valid),
    .rx_session     (rx_session),
    .session_reg    (session_reg),
    .heard_reg      (heard_reg)
);
