// Link training and status machine
// We train through SBINIT, LANETEST, MAP and DESKEW to ACTIVE, and repair a
// running link through RETRAIN, using sideband requests that are resent on a
// timeout and replies that the far die keeps for a repeated tag. SBINIT is
// untagged and safe to repeat, and its receipt restarts both dies' tags.
`include "abd_defines.vh"
`include "link/abd_sb_msg.vh"
module abd_ltsm (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     cfg_retrain_req,
    input  wire                     rp_retrain_req,
    input  wire                     as_rsp_err,
    input  wire                     rp_no_progress,
    // deterministic report, ours out and the far die's in
    input  wire                     dl_report_known,
    input  wire [   `ABD_SEQ_W-1:0] dl_report_seq,
    output wire                     ls_far_report,
    output wire                     ls_far_known,
    output wire [   `ABD_SEQ_W-1:0] ls_far_seq,
    // lane transmit and receive control
    output wire [              1:0] ls_tx_mode,
    output wire [   `ABD_LANES-1:0] ls_tx_map,
    output wire                     ls_tx_reverse,
    output wire                     ls_tx_width8,
    output wire [              1:0] ls_rx_mode,
    output wire [   `ABD_LANES-1:0] ls_rx_map,
    output wire                     ls_rx_reverse,
    output wire                     ls_rx_width8,
    output wire                     ls_test_clear,
    // lane status
    input  wire [`ABD_LANES*16-1:0] lr_test_err,
    input  wire                     dk_aligned,
    input  wire [   `ABD_LANES-1:0] dk_lane_seen,
    input  wire [ `ABD_LANES*5-1:0] dk_lane_id,
    input  wire [   `ABD_LANES-1:0] dk_lane_failed,
    // flit layer control
    output wire                     ls_active,
    output wire                     ls_link_up,
    output wire                     ls_link_init,
    output wire                     ls_flush,
    output wire                     ls_failed,
    output wire                     ls_retrain,
    output wire [              3:0] ls_state,
    output wire                     ev_retrain,
    output wire                     ev_repair,
    output wire                     ev_train_fail,
    output wire                     ev_retrain_drop,
    output wire                     ev_link_fail,
    // sideband messages
    output wire                     lt_req_valid,
    output wire [             63:0] lt_req_msg,
    input  wire                     sb_lt_req_ready,
    input  wire                     sb_lt_req_done,
    output wire                     lt_rsp_valid,
    output wire [             63:0] lt_rsp_msg,
    input  wire                     sb_lt_rsp_ready,
    input  wire                     sb_lt_rsp_done,
    output wire                     lt_open,
    output wire                     lt_restart,
    input  wire                     sb_msg_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Reserved message bits are ignored
    input  wire [             63:0] sb_msg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                     sb_tick,
    input  wire                     sb_break
);

  localparam integer LANES = `ABD_LANES;

  // Timing, in cycles or in sideband bit times (ticks)
  localparam [9:0] RESET_CYCLES = 10'd16;
  localparam [9:0] TEST_SETTLE = 10'd128;
  localparam [9:0] TEST_WINDOW = 10'd512;
  localparam [9:0] ALIGN_SETTLE = 10'd4;
  localparam [12:0] STEP_TICKS = 13'd4096;
  localparam [12:0] RETRAIN_TICKS = 13'd2048;
  localparam [12:0] BACKOFF_TICKS = 13'd1024;

  // Lane test phases
  localparam [1:0] TP_WAIT = 2'd0;
  localparam [1:0] TP_SETTLE = 2'd1;
  localparam [1:0] TP_WINDOW = 2'd2;
  localparam [1:0] TP_JUDGE = 2'd3;

  // State
  reg  [      3:0] state_reg;
  reg  [      3:0] state_next;
  reg  [     12:0] timer_reg;
  reg  [      9:0] cycle_reg;
  reg              link_up_reg;
  reg              full_train_reg;
  reg              open_reg;
  reg              heard_reg;
  reg              sbinit_ok_reg;
  reg              far_test_reg;
  reg  [      1:0] test_phase_reg;
  reg              far_map_reg;
  reg              need_map_reg;
  reg              map_sent_reg;
  reg              map_acked_reg;
  reg              aligned_reg;
  reg              far_aligned_reg;
  reg              aln_sent_reg;
  reg              aln_rsp_wait_reg;
  reg              initiator_reg;
  reg              map_changed_reg;
  reg  [LANES-1:0] tx_map_reg;
  reg              tx_reverse_reg;
  reg              tx_width8_reg;
  reg  [LANES-1:0] rx_map_reg;
  reg              rx_reverse_reg;
  reg              rx_width8_reg;
  reg              test_clear_reg;
  reg              judge_reg;
  reg              rescan_reg;
  reg  [LANES-1:0] remove_reg;
  reg              restart_reg;
  reg              init_reg;
  reg              flush_reg;
  reg              ev_retrain_reg;
  reg              ev_repair_reg;
  reg              ev_fail_reg;
  reg              retrain_drop_reg;
  reg              link_fail_reg;
  reg              error_send_reg;

  // Training requester
  reg              rq_issue_reg;
  reg  [      3:0] rq_issue_type_reg;
  wire             rq_idle_channel;
  wire [      3:0] rq_type;
  wire             rq_tag;
  wire             rq_done;
  wire             rq_fail;

  // Training responder
  reg              rs_store_valid_reg;
  reg              rs_store_tag_reg;
  reg  [      3:0] rs_store_type_reg;
  reg              aln_pending_reg;
  reg              rs_valid_reg;
  reg  [     63:0] rs_msg_reg;
  reg              rs_aln_inflight_reg;

  // Lane map
  wire             map_done;
  wire             map_ok;
  wire [LANES-1:0] map_lanes;
  wire             map_width8;
  wire             map_reverse;

  abd_ltsm_map u_map (
      .clk         (clk),
      .rst_n       (rst_n),
      .judge       (judge_reg),
      .rescan      (rescan_reg),
      .remove      (remove_reg),
      .lr_test_err (lr_test_err),
      .dk_lane_seen(dk_lane_seen),
      .dk_lane_id  (dk_lane_id),
      .done        (map_done),
      .ok          (map_ok),
      .map         (map_lanes),
      .width8      (map_width8),
      .reverse     (map_reverse)
  );

  // Received messages
  wire [3:0] msg_type = sb_msg[`ABD_SBM_TYPE];
  wire msg_tag = sb_msg[`ABD_SBM_TAG];
  wire msg_flag = sb_msg[`ABD_SBM_FLAG];
  wire msg_repeat = rs_store_valid_reg && (msg_tag == rs_store_tag_reg);
  wire rx_sbinit = sb_msg_valid && (msg_type == `ABD_SBM_SBINIT_REQ);
  assign ls_far_report = rx_sbinit;
  assign ls_far_known  = sb_msg[`ABD_SBM_DET_KNOWN];
  assign ls_far_seq    = sb_msg[`ABD_SBM_DET_SEQ];
  wire rx_lt = sb_msg_valid && (msg_type == `ABD_SBM_LT_REQ);
  wire rx_map = sb_msg_valid && (msg_type == `ABD_SBM_MAP_REQ);
  wire rx_aln = sb_msg_valid && (msg_type == `ABD_SBM_ALN_REQ);
  wire       rx_error = sb_msg_valid && (msg_type == `ABD_SBM_ERROR) &&
      (sb_msg[`ABD_SBM_CODE] == `ABD_SBM_ERR_TRAIN);

  wire       in_training = (state_reg == `ABD_LS_LANETEST) || (state_reg == `ABD_LS_MAP) ||
      (state_reg == `ABD_LS_DESKEW);
  wire up_state = (state_reg == `ABD_LS_ACTIVE) || (state_reg == `ABD_LS_RETRAIN);
  wire test_state = (state_reg == `ABD_LS_SBINIT) || (state_reg == `ABD_LS_LANETEST);
  wire map_state = in_training || up_state;

  // A far die that restarts sends SBINIT without having heard us
  wire far_restart = rx_sbinit && ((in_training && !msg_flag) || up_state);
  // A far reset also breaks the line. We leave as on its SBINIT request, but
  // set nothing that the request would and send no reply.
  wire far_break = sb_break && (in_training || up_state);
  // The AXI slave side loses response credit after a stream it cannot parse, and
  // only a flush gives it back. We drop the link, and our SBINIT request takes the
  // far die down with us.
  wire rsp_restart = as_rsp_err && up_state;
  // Lane test requests of an earlier session can still arrive in SBINIT
  wire lt_new = rx_lt && !msg_repeat && test_state && heard_reg;
  wire map_new = rx_map && !msg_repeat && map_state;
  wire       aln_new = rx_aln && !msg_repeat &&
      ((state_reg == `ABD_LS_MAP) || (state_reg == `ABD_LS_DESKEW) || up_state);

  wire       aln_done = (rq_done && (rq_type == `ABD_SBM_ALN_REQ)) ||
      (aln_rsp_wait_reg && sb_lt_rsp_done && rs_aln_inflight_reg);
  wire lane_failed = |(dk_lane_failed & rx_map_reg);
  wire retrain_cause = lane_failed || rp_retrain_req || cfg_retrain_req;
  // Only a lane failure changes the map that a die sends, so a new map request that
  // differs from our transmit map is the far die's repair.
  wire       far_lane_failed = map_new && ((sb_msg[`ABD_SBM_MAP] != tx_map_reg) ||
      (sb_msg[`ABD_SBM_REVERSE] != tx_reverse_reg) || (sb_msg[`ABD_SBM_WIDTH8] != tx_width8_reg));
  wire lane_failure = lane_failed || far_lane_failed;
  // Once the replay unit has seen its retrains make no progress, any further retrain
  // other than a lane repair of either die takes the link down, so that a fault the
  // lane test cannot see ends in a flush instead of retraining for ever.
  wire stuck_restart = rp_no_progress && !lane_failure &&
      (map_new || rp_retrain_req || cfg_retrain_req) && (state_reg == `ABD_LS_ACTIVE);
  wire step_timeout = sb_tick && (timer_reg == STEP_TICKS - 13'd1);
  wire retrain_timeout = sb_tick && (timer_reg == RETRAIN_TICKS - 13'd1);
  wire backoff_done = sb_tick && (timer_reg == BACKOFF_TICKS - 13'd1);

  // Next state
  always @* begin
    state_next = state_reg;
    case (state_reg)
      `ABD_LS_RESET: begin
        if (cycle_reg == RESET_CYCLES) begin
          state_next = `ABD_LS_SBINIT;
        end
      end

      `ABD_LS_SBINIT: begin
        if (rq_fail || step_timeout) begin
          state_next = `ABD_LS_FAILED;
        end else if (heard_reg && (sbinit_ok_reg || lt_new)) begin
          state_next = `ABD_LS_LANETEST;
        end
      end

      `ABD_LS_LANETEST, `ABD_LS_MAP, `ABD_LS_DESKEW: begin
        if (far_restart || far_break) begin
          state_next = `ABD_LS_RESET;
        end else if (rx_error || rq_fail || step_timeout) begin
          state_next = `ABD_LS_FAILED;
        end else if (state_reg == `ABD_LS_LANETEST) begin
          if (map_done && (test_phase_reg == TP_JUDGE)) begin
            state_next = map_ok ? `ABD_LS_MAP : `ABD_LS_FAILED;
          end
        end else if (state_reg == `ABD_LS_MAP) begin
          if (map_acked_reg && far_map_reg) begin
            state_next = `ABD_LS_DESKEW;
          end
        end else if (aln_done) begin
          state_next = `ABD_LS_ACTIVE;
        end
      end

      `ABD_LS_ACTIVE: begin
        if (far_restart || far_break || rsp_restart || stuck_restart) begin
          state_next = `ABD_LS_RESET;
        end else if (map_new || retrain_cause) begin
          state_next = `ABD_LS_RETRAIN;
        end
      end

      `ABD_LS_RETRAIN: begin
        if (far_restart || far_break || rsp_restart || rq_fail || retrain_timeout) begin
          state_next = `ABD_LS_RESET;
        end else if (rx_error || (map_done && !map_ok)) begin
          state_next = `ABD_LS_FAILED;
        end else if (aln_done) begin
          state_next = `ABD_LS_ACTIVE;
        end
      end

      `ABD_LS_FAILED: begin
        if (backoff_done) begin
          state_next = `ABD_LS_RESET;
        end
      end

      default: state_next = `ABD_LS_RESET;
    endcase
  end

  wire enter = (state_next != state_reg);

  // A software retrain request that does not start one is refused
  wire       retrain_refused = cfg_retrain_req &&
      !((state_reg == `ABD_LS_ACTIVE) && (state_next == `ABD_LS_RETRAIN));

  assign ev_retrain_drop = rst_n && retrain_drop_reg;
  assign ev_link_fail = rst_n && link_fail_reg;

  wire rq_idle = rq_idle_channel && !rq_issue_reg;
  wire rq_cancel = enter && (state_next != `ABD_LS_MAP) && (state_next != `ABD_LS_DESKEW);

  abd_ltsm_request u_request (
      .clk       (clk),
      .rst_n     (rst_n),
      .sb_tick   (sb_tick),
      .issue     (rq_issue_reg),
      .issue_type(rq_issue_type_reg),
      .cancel    (rq_cancel),
      .restart   (restart_reg),
      .valid     (lt_req_valid),
      .sb_ready  (sb_lt_req_ready),
      .sb_done   (sb_lt_req_done),
      .msg_valid (sb_msg_valid),
      .msg_type  (msg_type),
      .msg_tag   (msg_tag),
      .msg_flag  (msg_flag),
      .idle      (rq_idle_channel),
      .req_type  (rq_type),
      .tag       (rq_tag),
      .done      (rq_done),
      .fail      (rq_fail)
  );

  // State register and entry actions
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg         <= `ABD_LS_RESET;
      timer_reg         <= 13'd0;
      cycle_reg         <= 10'd0;
      link_up_reg       <= 1'b0;
      full_train_reg    <= 1'b1;
      open_reg          <= 1'b0;
      heard_reg         <= 1'b0;
      sbinit_ok_reg     <= 1'b0;
      far_test_reg      <= 1'b0;
      test_phase_reg    <= TP_WAIT;
      far_map_reg       <= 1'b0;
      need_map_reg      <= 1'b0;
      map_sent_reg      <= 1'b0;
      map_acked_reg     <= 1'b0;
      aligned_reg       <= 1'b0;
      far_aligned_reg   <= 1'b0;
      aln_sent_reg      <= 1'b0;
      initiator_reg     <= 1'b0;
      map_changed_reg   <= 1'b0;
      tx_map_reg        <= {LANES{1'b0}};
      tx_reverse_reg    <= 1'b0;
      tx_width8_reg     <= 1'b0;
      rx_map_reg        <= {LANES{1'b0}};
      rx_reverse_reg    <= 1'b0;
      rx_width8_reg     <= 1'b0;
      test_clear_reg    <= 1'b0;
      judge_reg         <= 1'b0;
      rescan_reg        <= 1'b0;
      remove_reg        <= {LANES{1'b0}};
      restart_reg       <= 1'b0;
      init_reg          <= 1'b0;
      flush_reg         <= 1'b0;
      ev_retrain_reg    <= 1'b0;
      ev_repair_reg     <= 1'b0;
      ev_fail_reg       <= 1'b0;
      retrain_drop_reg  <= 1'b0;
      link_fail_reg     <= 1'b0;
      error_send_reg    <= 1'b0;
      rq_issue_reg      <= 1'b0;
      rq_issue_type_reg <= 4'd0;
    end else begin
      test_clear_reg   <= 1'b0;
      judge_reg        <= 1'b0;
      rescan_reg       <= 1'b0;
      restart_reg      <= 1'b0;
      init_reg         <= 1'b0;
      flush_reg        <= 1'b0;
      ev_retrain_reg   <= 1'b0;
      ev_repair_reg    <= 1'b0;
      ev_fail_reg      <= 1'b0;
      rq_issue_reg     <= 1'b0;
      state_reg        <= state_next;

      // Refused software retrain, link taken down for no progress
      retrain_drop_reg <= retrain_refused;
      link_fail_reg    <= stuck_restart;

      // Timers
      if (enter) begin
        timer_reg <= 13'd0;
        cycle_reg <= 10'd0;
      end else begin
        if (sb_tick) begin
          timer_reg <= timer_reg + 13'd1;
        end
        if (cycle_reg != 10'h3FF) begin
          cycle_reg <= cycle_reg + 10'd1;
        end
      end

      // Messages from the far die
      if (rx_sbinit && !up_state && !in_training) begin
        heard_reg <= 1'b1;
      end

      // Having just heard the far die, tell it at once, because only a reply
      // that echoes heard lets either die leave SBINIT.
      if (rx_sbinit && !heard_reg && (state_reg == `ABD_LS_SBINIT) && !enter) begin
        rq_issue_reg      <= 1'b1;
        rq_issue_type_reg <= `ABD_SBM_SBINIT_REQ;
      end
      if (rq_done && (rq_type == `ABD_SBM_SBINIT_REQ)) begin
        sbinit_ok_reg <= 1'b1;
      end
      if (lt_new) begin
        far_test_reg <= 1'b1;
      end
      if (map_new) begin
        far_map_reg    <= 1'b1;
        tx_map_reg     <= sb_msg[`ABD_SBM_MAP];
        tx_reverse_reg <= sb_msg[`ABD_SBM_REVERSE];
        tx_width8_reg  <= sb_msg[`ABD_SBM_WIDTH8];
        initiator_reg  <= 1'b0;
      end
      if (aln_new) begin
        far_aligned_reg <= 1'b1;
      end
      if (rq_done && (rq_type == `ABD_SBM_MAP_REQ)) begin
        map_acked_reg <= 1'b1;
      end

      // Lane test
      if (state_reg == `ABD_LS_LANETEST) begin
        case (test_phase_reg)
          TP_WAIT: begin
            if (far_test_reg) begin
              test_phase_reg <= TP_SETTLE;
              cycle_reg      <= 10'd0;
            end
          end
          TP_SETTLE: begin
            if (cycle_reg == TEST_SETTLE - 10'd1) begin
              test_clear_reg <= 1'b1;
              test_phase_reg <= TP_WINDOW;
              cycle_reg      <= 10'd0;
            end
          end
          TP_WINDOW: begin
            if (cycle_reg == TEST_WINDOW - 10'd1) begin
              judge_reg      <= 1'b1;
              test_phase_reg <= TP_JUDGE;
            end
          end
          default: ;
        endcase
      end

      // New map, from the lane test or a rescan
      if (map_done && map_ok) begin
        map_changed_reg <= map_changed_reg || (map_lanes != rx_map_reg);
        rx_map_reg      <= map_lanes;
        rx_reverse_reg  <= map_reverse;
        rx_width8_reg   <= map_width8;
        if (state_reg == `ABD_LS_RETRAIN) begin
          need_map_reg  <= initiator_reg || (map_lanes != rx_map_reg);
          map_acked_reg <= map_acked_reg || !(initiator_reg || (map_lanes != rx_map_reg));
        end else begin
          need_map_reg <= 1'b1;
        end
      end

      // Requests to issue
      if (rq_idle && !enter) begin
        if (need_map_reg && !map_sent_reg &&
            ((state_reg == `ABD_LS_MAP) || (state_reg == `ABD_LS_RETRAIN))) begin
          rq_issue_reg      <= 1'b1;
          rq_issue_type_reg <= `ABD_SBM_MAP_REQ;
          map_sent_reg      <= 1'b1;
        end else if (aligned_reg && !far_aligned_reg && !aln_sent_reg && !initiator_reg &&
                     ((state_reg == `ABD_LS_DESKEW) || (state_reg == `ABD_LS_RETRAIN))) begin
          rq_issue_reg      <= 1'b1;
          rq_issue_type_reg <= `ABD_SBM_ALN_REQ;
          aln_sent_reg      <= 1'b1;
        end
      end

      // Alignment, trusted once the receiver has been in ALIGN for a while
      if (((state_reg == `ABD_LS_DESKEW) || ((state_reg == `ABD_LS_RETRAIN) && map_acked_reg))) begin
        if (!aligned_reg && dk_aligned && (cycle_reg >= ALIGN_SETTLE)) begin
          aligned_reg <= 1'b1;
        end
      end
      if ((state_reg == `ABD_LS_RETRAIN) && !map_acked_reg) begin
        cycle_reg <= 10'd0;
      end

      // Entry actions
      if (enter) begin
        case (state_next)
          `ABD_LS_RESET: begin
            flush_reg   <= link_up_reg;
            link_up_reg <= 1'b0;
            heard_reg   <= far_restart;
          end

          `ABD_LS_SBINIT: begin
            restart_reg       <= 1'b1;
            open_reg          <= 1'b0;
            full_train_reg    <= 1'b1;
            sbinit_ok_reg     <= 1'b0;
            far_test_reg      <= 1'b0;
            test_phase_reg    <= TP_WAIT;
            far_map_reg       <= 1'b0;
            need_map_reg      <= 1'b0;
            map_sent_reg      <= 1'b0;
            map_acked_reg     <= 1'b0;
            aligned_reg       <= 1'b0;
            far_aligned_reg   <= 1'b0;
            aln_sent_reg      <= 1'b0;
            initiator_reg     <= 1'b0;
            map_changed_reg   <= 1'b0;
            tx_map_reg        <= {LANES{1'b0}};
            tx_reverse_reg    <= 1'b0;
            tx_width8_reg     <= 1'b0;
            rx_map_reg        <= {LANES{1'b0}};
            rx_reverse_reg    <= 1'b0;
            rx_width8_reg     <= 1'b0;
            rq_issue_reg      <= 1'b1;
            rq_issue_type_reg <= `ABD_SBM_SBINIT_REQ;
          end

          `ABD_LS_LANETEST: begin
            open_reg          <= 1'b1;
            rq_issue_reg      <= 1'b1;
            rq_issue_type_reg <= `ABD_SBM_LT_REQ;
          end

          `ABD_LS_DESKEW: begin
            aligned_reg  <= 1'b0;
            aln_sent_reg <= 1'b0;
          end

          `ABD_LS_ACTIVE: begin
            init_reg       <= full_train_reg;
            link_up_reg    <= 1'b1;
            full_train_reg <= 1'b0;
            ev_repair_reg  <= (state_reg == `ABD_LS_RETRAIN) && map_changed_reg;
          end

          `ABD_LS_RETRAIN: begin
            ev_retrain_reg  <= 1'b1;
            initiator_reg   <= !map_new;
            remove_reg      <= dk_lane_failed & rx_map_reg;
            rescan_reg      <= 1'b1;
            need_map_reg    <= 1'b0;
            map_sent_reg    <= 1'b0;
            map_acked_reg   <= 1'b0;
            map_changed_reg <= 1'b0;
            aligned_reg     <= 1'b0;
            far_aligned_reg <= 1'b0;
            aln_sent_reg    <= 1'b0;
          end

          `ABD_LS_FAILED: begin
            flush_reg      <= link_up_reg;
            link_up_reg    <= 1'b0;
            ev_fail_reg    <= 1'b1;
            error_send_reg <= 1'b1;
          end

          default: ;
        endcase
      end

      if (error_send_reg && !rs_valid_reg) begin
        error_send_reg <= 1'b0;
      end
    end
  end

  // Training requester
  reg [63:0] req_msg;
  always @* begin
    req_msg = 64'd0;
    req_msg[`ABD_SBM_TYPE] = rq_type;
    if (rq_type == `ABD_SBM_SBINIT_REQ) begin
      req_msg[`ABD_SBM_FLAG] = heard_reg;
      req_msg[`ABD_SBM_DET_KNOWN] = dl_report_known;
      req_msg[`ABD_SBM_DET_SEQ] = dl_report_seq;
    end else begin
      req_msg[`ABD_SBM_TAG] = rq_tag;
    end
    if (rq_type == `ABD_SBM_MAP_REQ) begin
      req_msg[`ABD_SBM_MAP]     = rx_reverse_reg ? reverse_lanes(rx_map_reg) : rx_map_reg;
      req_msg[`ABD_SBM_REVERSE] = rx_reverse_reg;
      req_msg[`ABD_SBM_WIDTH8]  = rx_width8_reg;
    end
  end

  function automatic [LANES-1:0] reverse_lanes(input [LANES-1:0] lanes);
    integer i;
    begin
      for (i = 0; i < LANES; i = i + 1) begin
        reverse_lanes[i] = lanes[LANES-1-i];
      end
    end
  endfunction

  assign lt_req_msg = req_msg;

  // Training responder
  wire       aln_reply = aln_pending_reg && aligned_reg && !rs_valid_reg &&
      ((state_reg == `ABD_LS_DESKEW) || up_state) &&
      !((state_reg == `ABD_LS_RETRAIN) && !map_acked_reg);
  reg rs_send;
  reg [3:0] rs_send_type;
  reg rs_send_tag;
  reg rs_send_echo;

  // Emptying the store also drops a stored-type reply that has not started on the line,
  // so that it cannot answer a request of the far die's next session.
  wire [3:0] rs_slot_type = rs_msg_reg[`ABD_SBM_TYPE];
  wire rs_store_empty = rx_sbinit || restart_reg;
  wire       rs_drop = rs_store_empty && rs_valid_reg && !sb_lt_rsp_ready &&
      ((rs_slot_type == `ABD_SBM_LT_RSP) || (rs_slot_type == `ABD_SBM_MAP_RSP) ||
       (rs_slot_type == `ABD_SBM_ALN_RSP));

  // The SBINIT reply echoes the heard bit of the request it answers
  always @* begin
    rs_send      = 1'b0;
    rs_send_type = 4'd0;
    rs_send_tag  = 1'b0;
    rs_send_echo = 1'b0;
    if (rx_sbinit) begin
      rs_send      = 1'b1;
      rs_send_type = `ABD_SBM_SBINIT_RSP;
      rs_send_echo = msg_flag;
    end else if (lt_new || map_new) begin
      rs_send      = 1'b1;
      rs_send_type = msg_type + 4'd1;
      rs_send_tag  = msg_tag;
    end else if ((rx_lt || (rx_map && map_state) || rx_aln) && msg_repeat && !aln_pending_reg &&
                 (msg_type + 4'd1 == rs_store_type_reg)) begin
      rs_send      = 1'b1;
      rs_send_type = rs_store_type_reg;
      rs_send_tag  = rs_store_tag_reg;
    end else if (aln_reply) begin
      rs_send      = 1'b1;
      rs_send_type = `ABD_SBM_ALN_RSP;
      rs_send_tag  = rs_store_tag_reg;
    end else if (error_send_reg) begin
      rs_send      = 1'b1;
      rs_send_type = `ABD_SBM_ERROR;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rs_store_valid_reg  <= 1'b0;
      rs_store_tag_reg    <= 1'b0;
      rs_store_type_reg   <= 4'd0;
      aln_pending_reg     <= 1'b0;
      rs_valid_reg        <= 1'b0;
      rs_msg_reg          <= 64'd0;
      rs_aln_inflight_reg <= 1'b0;
      aln_rsp_wait_reg    <= 1'b0;
    end else begin
      if (sb_lt_rsp_ready) begin
        rs_valid_reg        <= 1'b0;
        rs_aln_inflight_reg <= (rs_slot_type == `ABD_SBM_ALN_RSP);
      end
      if (sb_lt_rsp_done) begin
        rs_aln_inflight_reg <= 1'b0;
      end
      if (enter || rs_drop) begin
        aln_rsp_wait_reg <= 1'b0;
      end
      if (rs_drop) begin
        rs_valid_reg <= 1'b0;
      end

      // Stored tag and reply
      if (enter && (state_next == `ABD_LS_RETRAIN)) begin
        aln_pending_reg <= 1'b0;
      end
      if (rs_store_empty) begin
        rs_store_valid_reg <= 1'b0;
        aln_pending_reg    <= 1'b0;
      end else if (lt_new || map_new) begin
        rs_store_valid_reg <= 1'b1;
        rs_store_tag_reg   <= msg_tag;
        rs_store_type_reg  <= msg_type + 4'd1;
      end else if (aln_new) begin
        rs_store_valid_reg <= 1'b1;
        rs_store_tag_reg   <= msg_tag;
        rs_store_type_reg  <= `ABD_SBM_ALN_RSP;
        aln_pending_reg    <= 1'b1;
      end else if (aln_reply) begin
        aln_pending_reg <= 1'b0;
        if (!up_state || (state_reg == `ABD_LS_RETRAIN)) begin
          aln_rsp_wait_reg <= !enter;
        end
      end

      // One reply slot, a reply that finds it taken is dropped and the far die resends
      if (rs_send && (!rs_valid_reg || rs_drop)) begin
        rs_valid_reg <= 1'b1;
        rs_msg_reg <= {
          rs_send_type,
          rs_send_tag,
          3'd0,
          (rs_send_type == `ABD_SBM_ERROR) ? `ABD_SBM_ERR_TRAIN : {7'd0, rs_send_echo},
          48'd0
        };
      end
    end
  end

  assign lt_rsp_valid = rst_n && rs_valid_reg;
  assign lt_rsp_msg   = rs_msg_reg;

  // Lane modes
  reg [1:0] tx_mode;
  reg [1:0] rx_mode;
  always @* begin
    tx_mode = `ABD_LMODE_OFF;
    rx_mode = `ABD_LMODE_OFF;
    case (state_reg)
      `ABD_LS_LANETEST, `ABD_LS_MAP: begin
        tx_mode = far_map_reg ? `ABD_LMODE_ALIGN : `ABD_LMODE_TEST;
        rx_mode = `ABD_LMODE_TEST;
      end
      `ABD_LS_DESKEW: begin
        tx_mode = `ABD_LMODE_ALIGN;
        rx_mode = `ABD_LMODE_ALIGN;
      end
      `ABD_LS_ACTIVE: begin
        tx_mode = `ABD_LMODE_DATA;
        rx_mode = `ABD_LMODE_DATA;
      end
      `ABD_LS_RETRAIN: begin
        tx_mode = `ABD_LMODE_ALIGN;
        rx_mode = map_acked_reg ? `ABD_LMODE_ALIGN : `ABD_LMODE_OFF;
      end
      default: ;
    endcase
  end

  assign ls_tx_mode    = rst_n ? tx_mode : `ABD_LMODE_OFF;
  assign ls_tx_map     = tx_map_reg;
  assign ls_tx_reverse = tx_reverse_reg;
  assign ls_tx_width8  = tx_width8_reg;
  assign ls_rx_mode    = rst_n ? rx_mode : `ABD_LMODE_OFF;
  assign ls_rx_map     = rx_map_reg;
  assign ls_rx_reverse = rx_reverse_reg;
  assign ls_rx_width8  = rx_width8_reg;
  assign ls_test_clear = rst_n && test_clear_reg;

  assign ls_active     = rst_n && (state_reg == `ABD_LS_ACTIVE);
  assign ls_link_up    = rst_n && link_up_reg;
  assign ls_link_init  = rst_n && init_reg;
  assign ls_flush      = rst_n && flush_reg;
  assign ls_failed     = rst_n && (state_reg == `ABD_LS_FAILED);
  assign ls_retrain    = rst_n && (state_reg == `ABD_LS_RETRAIN);
  assign ls_state      = state_reg;
  assign ev_retrain    = rst_n && ev_retrain_reg;
  assign ev_repair     = rst_n && ev_repair_reg;
  assign ev_train_fail = rst_n && ev_fail_reg;

  assign lt_open       = open_reg;
  assign lt_restart    = restart_reg;
endmodule
