// Register responder of the sideband against a far requester model. The harness follows the
// last request received and whether it has run, and checks that no copy of it runs again.
//
// Abstractions:
// * The frame layer is replaced (abd_sideband_frames.v). A received message is any message in
//   any cycle, within the rules below, and the transmit side takes and finishes frames at will,
//   one at a time.
// * The far requester is a model. It sends copies of its current request or of the last one
//   delivered, any number of times, never in two cycles running. A new request, which may be a
//   flush, takes the next tag and any session stamp. When the far die enters SBINIT its tag
//   restarts, and its first request carries tag 1. When it handles our SBINIT request, or sends
//   us an SBINIT reply, it keeps its tag and moves on to a new request if the current one was
//   sent.
// * Our own requester runs against any received message, and the harness checks that its tags
//   step by one per new request and that a request other than a flush is never more than 7
//   tags past the last matching reply or our own SBINIT.
// * The line keeps order: an SBINIT request or reply of the far die comes after every copy it
//   sent before, and the far die sends no register request until one SBINIT request of its own
//   has arrived. Our session opens and closes at will, also before the far die has handled our
//   SBINIT request, and our die may be reset at any time. We enter SBINIT fewer than 15 times
//   between a run and a later copy of the same request, because the session number has 4 bits.
`include "abd_defines.vh"
`include "link/abd_sb_msg.vh"
module abd_sideband_fv (
    input logic        clk,
    input logic        rst_n,
    input logic        far_new,
    input logic        far_new_flush,
    input logic        far_enter_sbinit,
    input logic        far_open,
    input logic        far_handle_ours,
    input logic [ 3:0] far_stamp,
    input logic        send_current,
    input logic        lt_restart,
    input logic        lt_open,
    input logic        rg_rw_req_valid,
    input logic        rg_ra_rsp_valid,
    input logic        lt_req_valid,
    input logic        lt_rsp_valid,
    input logic [63:0] lt_req_msg,
    input logic [63:0] lt_rsp_msg
);

  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;
  always_comb if (init) assume (!rst_n);

  wire sb_ra_req_valid;

  abd_sideband u_sb (
      .clk            (clk),
      .rst_n          (rst_n),
      .sb_tx          (),
      .sb_rx          (1'b1),
      .cfg_sb_bit_time(8'd4),
      .rg_rw_req_valid(rg_rw_req_valid),
      .sb_rw_req_ready(),
      .rg_rw_req_write(1'b0),
      .rg_rw_req_addr ('0),
      .rg_rw_req_wdata('0),
      .sb_rw_rsp_valid(),
      .sb_rw_rsp_rdata(),
      .sb_rw_rsp_err  (),
      .sb_ra_req_valid(sb_ra_req_valid),
      .sb_ra_req_write(),
      .sb_ra_req_addr (),
      .sb_ra_req_wdata(),
      .rg_ra_rsp_valid(rg_ra_rsp_valid),
      .rg_ra_rsp_rdata('0),
      .rg_ra_rsp_err  (1'b0),
      .lt_req_valid   (lt_req_valid),
      .lt_req_msg     (lt_req_msg),
      .sb_lt_req_ready(),
      .sb_lt_req_done (),
      .lt_rsp_valid   (lt_rsp_valid),
      .lt_rsp_msg     (lt_rsp_msg),
      .sb_lt_rsp_ready(),
      .sb_lt_rsp_done (),
      .lt_open        (lt_open),
      .lt_restart     (lt_restart),
      .sb_msg_valid   (),
      .sb_msg         (),
      .sb_tick        (),
      .sb_break       (),
      .ev_sb_err      ()
  );

  // Frame layer choices
  wire        rx_valid = rst_n && u_sb.rx_valid;
  wire [63:0] rx_data = u_sb.rx_data;
  wire [ 3:0] rx_type = rx_data[`ABD_SBM_TYPE];
  wire [ 3:0] rx_tag = rx_data[`ABD_SBM_RW_TAG];
  wire        rx_flush = rx_data[`ABD_SBM_FLUSH];
  wire [ 3:0] rx_stamp = rx_data[`ABD_SBM_SESSION];
  wire        rx_request = rx_valid && rx_type == `ABD_SBM_RW_REQ;
  wire        rx_sbinit = rx_valid && rx_type == `ABD_SBM_SBINIT_REQ;
  wire        rx_sbinit_rsp = rx_valid && rx_type == `ABD_SBM_SBINIT_RSP;
  wire        far_moves_on = far_handle_ours || rx_sbinit_rsp;

  logic tx_busy;
  always_ff @(posedge clk) begin
    if (!rst_n) tx_busy <= 1'b0;
    else if (u_sb.tx_valid && u_sb.tx_ready) tx_busy <= 1'b1;
    else if (u_sb.tx_done) tx_busy <= 1'b0;
  end

  always_comb begin
    if (rst_n) begin
      assume (!u_sb.tx_ready || !tx_busy);
      assume (!u_sb.tx_done || tx_busy);
    end
  end

  // Far requester
  logic [3:0] current_tag;
  logic [3:0] current_stamp;
  logic current_flush;
  logic current_sent;
  logic last_valid;
  logic [3:0] last_tag;
  logic [3:0] last_stamp;
  logic last_flush;
  logic last_ran;
  logic last_gone;
  logic [3:0] ran_restarts;
  logic ran_reset;
  logic far_in_sbinit;
  logic far_sbinit_seen;
  logic ours_pending;
  logic ours_handled;
  logic rx_valid_q;

  wire [3:0] sent_tag = send_current ? current_tag : last_tag;
  wire [3:0] sent_stamp = send_current ? current_stamp : last_stamp;
  wire sent_flush = send_current ? current_flush : last_flush;

  always_ff @(posedge clk) rx_valid_q <= rst_n && rx_valid;

  always_comb begin
    if (rst_n) begin
      assume (!(rx_valid && rx_valid_q));
      assume (!(far_new && far_enter_sbinit) && !(far_new && far_moves_on));
      assume (!(far_enter_sbinit && far_moves_on));
      assume (!far_new || !far_in_sbinit);
      assume (!far_open || (far_in_sbinit && far_sbinit_seen));
      assume (!far_handle_ours || (ours_pending && !ours_handled));
      assume (!rx_sbinit || far_in_sbinit);
      if (rx_request) begin
        assume (rx_tag == sent_tag);
        assume (rx_stamp == sent_stamp);
        assume (rx_flush == sent_flush);
        assume (send_current ? !far_in_sbinit : last_valid);
        assume (send_current || !last_gone);
        assume ((send_current && !current_sent) || !last_ran || ran_restarts < 4'd15);
        assume (!far_new && !far_enter_sbinit && !far_moves_on);
      end
      assume (!lt_restart || !lt_open);
    end
  end

  always_ff @(posedge clk) begin
    if (init) begin
      current_tag     <= 4'd1;
      current_stamp   <= 4'd0;
      current_flush   <= 1'b0;
      current_sent    <= 1'b0;
      last_valid      <= 1'b0;
      last_tag        <= 4'd0;
      last_stamp      <= 4'd0;
      last_flush      <= 1'b0;
      last_ran        <= 1'b0;
      last_gone       <= 1'b0;
      ran_restarts    <= 4'd0;
      ran_reset       <= 1'b0;
      far_in_sbinit   <= 1'b1;
      far_sbinit_seen <= 1'b0;
      ours_pending    <= 1'b1;
      ours_handled    <= 1'b0;
    end else begin
      if (far_new) begin
        current_tag   <= current_tag + 4'd1;
        current_stamp <= far_stamp;
        current_flush <= far_new_flush;
        current_sent  <= 1'b0;
      end
      if (far_enter_sbinit) begin
        current_tag   <= 4'd1;
        current_stamp <= far_stamp;
        current_flush <= 1'b0;
        current_sent  <= 1'b0;
      end
      if (far_moves_on && current_sent) begin
        current_tag   <= current_tag + 4'd1;
        current_stamp <= far_stamp;
        current_flush <= far_new_flush;
        current_sent  <= 1'b0;
      end
      if (far_enter_sbinit) begin
        far_in_sbinit   <= 1'b1;
        far_sbinit_seen <= 1'b0;
      end else if (far_open) begin
        far_in_sbinit <= 1'b0;
      end
      if (rx_sbinit) begin
        far_sbinit_seen <= 1'b1;
      end
      if (far_handle_ours) begin
        ours_handled <= 1'b1;
      end
      if (lt_restart) begin
        ours_pending <= 1'b1;
        ours_handled <= 1'b0;
      end else if (lt_open) begin
        ours_pending <= 1'b0;
      end

      // The copy just received is the last request from now on
      if (rx_request && send_current) begin
        current_sent <= 1'b1;
        last_valid   <= 1'b1;
        last_tag     <= current_tag;
        last_stamp   <= current_stamp;
        last_flush   <= current_flush;
        if (!current_sent) begin
          last_ran  <= 1'b0;
          last_gone <= 1'b0;
        end
      end

      // Our SBINIT entries and resets since the last request ran
      if (sb_ra_req_valid) begin
        last_ran     <= 1'b1;
        ran_restarts <= lt_restart ? 4'd1 : 4'd0;
        ran_reset    <= 1'b0;
      end else begin
        if (lt_restart && ran_restarts != 4'd15) begin
          ran_restarts <= ran_restarts + 4'd1;
        end
        if (!rst_n) begin
          ran_reset <= 1'b1;
        end
      end

      // Copies sent before an SBINIT message of the far die arrive before it
      if (rx_sbinit || rx_sbinit_rsp) begin
        last_gone <= 1'b1;
      end
    end
  end

  // Local register access answered once, one or more cycles later
  logic access_open;
  always_ff @(posedge clk) begin
    if (!rst_n) access_open <= 1'b0;
    else if (sb_ra_req_valid) access_open <= 1'b1;
    else if (rg_ra_rsp_valid) access_open <= 1'b0;
  end
  always_comb if (rst_n) assume (!rg_ra_rsp_valid || access_open);

  // A request never runs twice
  always_comb begin
    if (!init && rst_n && sb_ra_req_valid) begin
      assert (!last_ran);
    end
  end

  // Why not: a request that ran is in the store, or our session has moved on from its stamp,
  // or we have not heard the far die since a reset, or its copies can no longer arrive
  wire [3:0] session = u_sb.session_reg;
  wire heard = u_sb.heard_reg;
  wire stored = u_sb.rs_store_valid_reg && u_sb.rs_tag_reg == last_tag;

  always_comb begin
    if (!init && rst_n && last_valid && last_ran && !last_gone) begin
      if (ran_reset) begin
        assert (!heard);
      end else begin
        assert (heard);
        if (ran_restarts != 4'd15) begin
          assert (session == last_stamp + ran_restarts);
        end
        if (ran_restarts == 4'd0) begin
          assert (stored);
        end
      end
    end
    if (!init && current_sent) begin
      assert (last_valid && last_tag == current_tag && last_stamp == current_stamp &&
              last_flush == current_flush && !last_gone && !far_in_sbinit);
    end
    if (!init && last_flush) begin
      assert (!last_ran);
    end
    if (!init && rst_n && sb_ra_req_valid) begin
      assert (stored && last_valid && !rx_valid);
    end
  end

  // A run after an earlier run and a restart in between, and a copy of a request that ran
  // refused in a later session
  logic ran_before;
  logic restarted;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ran_before <= 1'b0;
      restarted  <= 1'b0;
    end else begin
      if (sb_ra_req_valid) ran_before <= 1'b1;
      if (u_sb.restart && ran_before) restarted <= 1'b1;
    end
  end

  always_comb begin
    if (!init && rst_n) begin
      cover (sb_ra_req_valid && restarted);
      cover (u_sb.rs_refuse && last_ran && !last_gone);
    end
  end

  // Our requester: one tag step per new request, resends repeat it, and no more than 7 new
  // tags between a matching reply or our own SBINIT and a request that is not a flush
  wire       rq_taken = u_sb.accepted[3];
  wire       rq_first = u_sb.rq_first;
  wire       rq_out = u_sb.rq_busy_reg && !rq_first;
  wire [3:0] tx_tag = u_sb.tx_data[`ABD_SBM_RW_TAG];
  wire       tx_flush = u_sb.tx_data[`ABD_SBM_FLUSH];
  wire [2:0] give_ups = u_sb.rq_give_ups_reg;
  logic [3:0] rq_last_tag;
  logic [3:0] rq_new_tags;

  always_ff @(posedge clk) begin
    if (!rst_n || lt_restart) begin
      rq_last_tag <= 4'd0;
      rq_new_tags <= 4'd0;
    end else if (rq_taken && rq_first) begin
      rq_last_tag <= tx_tag;
      rq_new_tags <= (rq_new_tags == 4'd15) ? rq_new_tags : rq_new_tags + 4'd1;
    end else if (u_sb.rq_answer) begin
      rq_new_tags <= 4'd0;
    end
  end

  always_comb begin
    if (!init && rst_n) begin
      if (rq_taken && rq_first && !lt_restart) begin
        assert (tx_tag == rq_last_tag + 4'd1);
      end
      if (rq_taken && rq_first && !tx_flush) begin
        assert (rq_new_tags < 4'd7);
      end
      if (rq_taken && !rq_first) begin
        assert (tx_tag == rq_last_tag);
      end

      // Why: the count follows the new tags, and a sent request keeps its flush choice
      assert (rq_last_tag == u_sb.rq_tag_reg);
      assert (!u_sb.rq_queued_reg || u_sb.rq_busy_reg);
      assert (u_sb.rq_tries_reg <= 3'd5);
      assert (!u_sb.rq_queued_reg || u_sb.rq_tries_reg < 3'd5);
      if (u_sb.rq_busy_reg && rq_first) begin
        assert (!u_sb.rq_sent_reg && !u_sb.inflight_reg[3]);
      end
      if (give_ups != 3'd7) begin
        assert (rq_new_tags == give_ups + (rq_out ? 3'd1 : 3'd0));
      end else begin
        assert (rq_new_tags >= 4'd7 + (rq_out ? 4'd1 : 4'd0));
      end
      if (rq_out) begin
        assert (u_sb.rq_flush_reg == (give_ups == 3'd7));
      end
    end
  end

endmodule
