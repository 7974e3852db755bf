// Sideband channel: frames, message arbitration and the remote register window
// Four sources share the transmit line in fixed priority (training reply,
// training request, register reply, register request). Training messages go
// to and from the ltsm unchanged, except that we put our session number into
// SBINIT messages. The register window keeps one request in flight with a
// 4-bit tag and a stamp of the far session, and the responder keeps the last
// tag and reply, so a resend is answered from the store and never run twice,
// and a copy from an earlier session of ours is refused.
`include "abd_defines.vh"
`include "link/abd_sb_msg.vh"
module abd_sideband (
    input  wire                   clk,
    input  wire                   rst_n,
    // pins
    output wire                   sb_tx,
    input  wire                   sb_rx,
    input  wire [            7:0] cfg_sb_bit_time,
    // remote register window, local requests to the far die
    input  wire                   rg_rw_req_valid,
    output wire                   sb_rw_req_ready,
    input  wire                   rg_rw_req_write,
    input  wire [`ABD_APB_AW-1:0] rg_rw_req_addr,
    input  wire [`ABD_APB_DW-1:0] rg_rw_req_wdata,
    output wire                   sb_rw_rsp_valid,
    output wire [`ABD_APB_DW-1:0] sb_rw_rsp_rdata,
    output wire                   sb_rw_rsp_err,
    // register access requested by the far die
    output wire                   sb_ra_req_valid,
    output wire                   sb_ra_req_write,
    output wire [`ABD_APB_AW-1:0] sb_ra_req_addr,
    output wire [`ABD_APB_DW-1:0] sb_ra_req_wdata,
    input  wire                   rg_ra_rsp_valid,
    input  wire [`ABD_APB_DW-1:0] rg_ra_rsp_rdata,
    input  wire                   rg_ra_rsp_err,
    // training messages from and to the ltsm
    input  wire                   lt_req_valid,
    input  wire [           63:0] lt_req_msg,
    output wire                   sb_lt_req_ready,
    output wire                   sb_lt_req_done,
    input  wire                   lt_rsp_valid,
    input  wire [           63:0] lt_rsp_msg,
    output wire                   sb_lt_rsp_ready,
    output wire                   sb_lt_rsp_done,
    input  wire                   lt_open,
    input  wire                   lt_restart,
    output wire                   sb_msg_valid,
    output wire [           63:0] sb_msg,
    output wire                   sb_tick,
    output wire                   sb_break,
    output wire                   ev_sb_err
);

  localparam [7:0] MIN_BIT_TIME = 8'd3;
  localparam [8:0] RESEND_TICKS = 9'd256;
  localparam [2:0] RW_TRIES = 3'd5;
  localparam [2:0] RW_GIVE_UP_LIMIT = 3'd7;
  localparam integer TAG_W = `ABD_SBM_RW_TAG_W;
  localparam integer SESSION_W = `ABD_SBM_SESSION_W;

  // Transmit sources in priority order
  localparam integer SRC_LT_RSP = 0;
  localparam integer SRC_LT_REQ = 1;
  localparam integer SRC_RW_RSP = 2;
  localparam integer SRC_RW_REQ = 3;
  localparam integer SOURCES = 4;

  // Bit time and tick
  reg [7:0] bit_time_reg;
  reg [7:0] tick_count_reg;
  reg       tick_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bit_time_reg   <= 8'd4;
      tick_count_reg <= 8'd0;
      tick_reg       <= 1'b0;
    end else begin
      bit_time_reg <= (cfg_sb_bit_time < MIN_BIT_TIME) ? MIN_BIT_TIME : cfg_sb_bit_time;
      tick_reg     <= 1'b0;
      if (tick_count_reg >= bit_time_reg - 8'd1) begin
        tick_count_reg <= 8'd0;
        tick_reg       <= 1'b1;
      end else begin
        tick_count_reg <= tick_count_reg + 8'd1;
      end
    end
  end

  assign sb_tick = rst_n && tick_reg;

  // Frame layer
  wire        tx_valid;
  wire        tx_ready;
  wire [63:0] tx_data;
  wire        tx_done;
  wire        rx_valid;
  wire [63:0] rx_data;
  wire        rx_error;
  wire        rx_break;

  abd_sideband_tx u_tx (
      .clk     (clk),
      .rst_n   (rst_n),
      .bit_time(bit_time_reg),
      .s_valid (tx_valid),
      .s_ready (tx_ready),
      .s_data  (tx_data),
      .done    (tx_done),
      .sb_tx   (sb_tx)
  );

  abd_sideband_rx u_rx (
      .clk     (clk),
      .rst_n   (rst_n),
      .bit_time(bit_time_reg),
      .sb_rx   (sb_rx),
      .m_valid (rx_valid),
      .m_data  (rx_data),
      .error   (rx_error),
      .brk     (rx_break)
  );

  // Register window state, declared ahead of the arbiter
  reg                    rq_busy_reg;
  reg                    rq_write_reg;
  reg  [`ABD_APB_AW-1:0] rq_addr_reg;
  reg  [`ABD_APB_DW-1:0] rq_wdata_reg;
  reg  [      TAG_W-1:0] rq_tag_reg;
  reg  [  SESSION_W-1:0] rq_stamp_reg;
  reg                    rq_flush_reg;
  reg                    rq_queued_reg;
  reg                    rq_sent_reg;
  reg  [            8:0] rq_timer_reg;
  reg  [            2:0] rq_tries_reg;
  reg  [            2:0] rq_give_ups_reg;
  reg                    rq_rsp_valid_reg;
  reg  [`ABD_APB_DW-1:0] rq_rsp_rdata_reg;
  reg                    rq_rsp_err_reg;

  reg                    rs_store_valid_reg;
  reg  [      TAG_W-1:0] rs_tag_reg;
  reg  [  SESSION_W-1:0] rs_stamp_reg;
  reg                    rs_pending_reg;
  reg                    rs_err_reg;
  reg  [`ABD_APB_DW-1:0] rs_rdata_reg;
  reg                    rs_queued_reg;
  reg                    refuse_queued_reg;
  reg  [      TAG_W-1:0] refuse_tag_reg;
  reg  [  SESSION_W-1:0] refuse_stamp_reg;
  reg                    ra_valid_reg;
  reg                    ra_write_reg;
  reg  [`ABD_APB_AW-1:0] ra_addr_reg;
  reg  [`ABD_APB_DW-1:0] ra_wdata_reg;

  // Session numbers
  reg  [  SESSION_W-1:0] session_reg;
  reg  [  SESSION_W-1:0] far_session_reg;
  reg                    heard_reg;
  wire [  SESSION_W-1:0] rx_session = rx_data[`ABD_SBM_SESSION];
  wire                   rx_refused = rx_data[`ABD_SBM_REFUSED];

  // The tag, stamp and flush choice are taken when a request goes out for the
  // first time, so a request that waits for the session uses none of them.
  wire                   rq_first = (rq_tries_reg == 3'd0);
  wire                   rq_closed = (rq_give_ups_reg == RW_GIVE_UP_LIMIT);
  wire [      TAG_W-1:0] rq_send_tag = rq_first ? rq_tag_reg + 1'b1 : rq_tag_reg;
  wire [  SESSION_W-1:0] rq_send_stamp = rq_first ? far_session_reg : rq_stamp_reg;
  wire                   rq_send_flush = rq_first ? rq_closed : rq_flush_reg;

  // Arbiter
  reg  [    SOURCES-1:0] inflight_reg;
  wire                   line_busy = |inflight_reg;
  wire [    SOURCES-1:0] offer;
  wire [    SOURCES-1:0] grant;
  wire [           63:0] rw_req_msg;
  wire [           63:0] rw_rsp_msg;
  wire [           63:0] lt_req_out;
  wire [           63:0] lt_rsp_out;

  // A flush carries no access
  assign rw_req_msg = rq_send_flush ?
      {`ABD_SBM_RW_REQ, rq_send_tag, rq_send_stamp, 2'd0, 1'b1, 49'd0} :
      {`ABD_SBM_RW_REQ, rq_send_tag, rq_send_stamp, 3'd0, rq_write_reg, 4'd0, rq_addr_reg,
       rq_wdata_reg};

  // The stored reply goes ahead of a refusal
  assign rw_rsp_msg = rs_queued_reg ?
      {`ABD_SBM_RW_RSP, rs_tag_reg, rs_stamp_reg, 3'd0, rs_err_reg, 16'd0, rs_rdata_reg} :
      {`ABD_SBM_RW_RSP, refuse_tag_reg, refuse_stamp_reg, 2'd0, 1'b1, 1'b1, 44'd0, session_reg};

  // Our session number goes into every SBINIT message
  assign lt_req_out = (lt_req_msg[`ABD_SBM_TYPE] == `ABD_SBM_SBINIT_REQ) ?
      {lt_req_msg[63:56], session_reg, lt_req_msg[51:0]} : lt_req_msg;
  assign lt_rsp_out = (lt_rsp_msg[`ABD_SBM_TYPE] == `ABD_SBM_SBINIT_RSP) ?
      {lt_rsp_msg[63:56], session_reg, lt_rsp_msg[51:0]} : lt_rsp_msg;

  assign offer[SRC_LT_RSP] = lt_rsp_valid;
  assign offer[SRC_LT_REQ] = lt_req_valid;
  assign offer[SRC_RW_RSP] = rs_queued_reg || refuse_queued_reg;
  assign offer[SRC_RW_REQ] = rq_queued_reg && lt_open;

  assign grant[SRC_LT_RSP] = offer[SRC_LT_RSP];
  assign grant[SRC_LT_REQ] = offer[SRC_LT_REQ] && !offer[SRC_LT_RSP];
  assign grant[SRC_RW_RSP] = offer[SRC_RW_RSP] && !(|offer[SRC_LT_REQ:SRC_LT_RSP]);
  assign grant[SRC_RW_REQ] = offer[SRC_RW_REQ] && !(|offer[SRC_RW_RSP:SRC_LT_RSP]);

  assign tx_valid = |offer && !line_busy;
  assign tx_data = grant[SRC_LT_RSP] ? lt_rsp_out :
                   grant[SRC_LT_REQ] ? lt_req_out :
                   grant[SRC_RW_RSP] ? rw_rsp_msg : rw_req_msg;

  wire               tx_accept = tx_valid && tx_ready;
  wire [SOURCES-1:0] accepted = tx_accept ? grant : {SOURCES{1'b0}};
  wire [SOURCES-1:0] finished = tx_done ? inflight_reg : {SOURCES{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      inflight_reg <= {SOURCES{1'b0}};
    end else if (tx_accept) begin
      inflight_reg <= grant;
    end else if (tx_done) begin
      inflight_reg <= {SOURCES{1'b0}};
    end
  end

  assign sb_lt_rsp_ready = accepted[SRC_LT_RSP];
  assign sb_lt_req_ready = accepted[SRC_LT_REQ];
  assign sb_lt_rsp_done  = finished[SRC_LT_RSP];
  assign sb_lt_req_done  = finished[SRC_LT_REQ];

  // Receive dispatch
  wire [      3:0] rx_type = rx_data[`ABD_SBM_TYPE];
  wire [TAG_W-1:0] rx_tag = rx_data[`ABD_SBM_RW_TAG];
  wire             rx_flush = rx_data[`ABD_SBM_FLUSH];
  wire             rx_rw_req = rx_valid && (rx_type == `ABD_SBM_RW_REQ);
  wire             rx_rw_rsp = rx_valid && (rx_type == `ABD_SBM_RW_RSP);
  wire             rx_sbinit = rx_valid && (rx_type == `ABD_SBM_SBINIT_REQ);
  wire             rx_sbinit_rsp = rx_valid && (rx_type == `ABD_SBM_SBINIT_RSP);
  wire             rx_train = rx_valid && (rx_type != 4'h0) && (rx_type <= `ABD_SBM_ALN_RSP);
  wire             rx_error_msg = rx_valid && (rx_type == `ABD_SBM_ERROR);
  wire             rx_unknown = rx_valid && !rx_train && !rx_error_msg && !rx_rw_req && !rx_rw_rsp;
  reg              err_reg;

  assign sb_msg_valid = rx_train || rx_error_msg;
  assign sb_msg       = rx_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      err_reg <= 1'b0;
    end else begin
      err_reg <= rx_error || rx_unknown;
    end
  end

  assign ev_sb_err = rst_n && err_reg;
  assign sb_break  = rx_break;

  // Either die entering SBINIT empties both register stores. Only our own
  // entry restarts the requester, because a far SBINIT request can still be
  // on the line after the far die has run one of our requests.
  wire restart = lt_restart || rx_sbinit;

  // A refusal that answers our request tells us the far session
  wire rq_match;
  wire rq_refused = rq_match && rx_refused;
  wire rq_answer = rq_match && !rx_refused;

  always @(posedge clk) begin
    if (!rst_n) begin
      session_reg     <= {SESSION_W{1'b0}};
      far_session_reg <= {SESSION_W{1'b0}};
      heard_reg       <= 1'b0;
    end else begin
      if (lt_restart) begin
        session_reg <= session_reg + 1'b1;
      end
      if (rx_sbinit || rx_sbinit_rsp) begin
        far_session_reg <= rx_session;
        heard_reg       <= 1'b1;
      end else if (rq_refused) begin
        far_session_reg <= rx_data[`ABD_SBM_RFS_SESSION];
      end
    end
  end

  // Register requester
  wire rq_accept = rg_rw_req_valid && sb_rw_req_ready;
  wire rq_out = !rq_first || accepted[SRC_RW_REQ];
  assign rq_match = rx_rw_rsp && rq_busy_reg && rq_sent_reg && (rx_tag == rq_tag_reg) &&
      (rx_session == rq_stamp_reg);
  wire rq_waiting = rq_busy_reg && rq_sent_reg && !rq_queued_reg && !inflight_reg[SRC_RW_REQ];
  wire rq_timeout = rq_waiting && sb_tick && (rq_timer_reg == RESEND_TICKS - 9'd1);
  wire rq_give_up = rq_timeout && (rq_tries_reg == RW_TRIES);

  // A flush or a refusal ends the request with an error and no data
  wire rq_no_data = rq_flush_reg || rx_refused;
  wire [`ABD_APB_DW-1:0] rq_reply_rdata = rq_no_data ? {`ABD_APB_DW{1'b0}} : rx_data[`ABD_SBM_DATA];
  wire rq_reply_err = rq_no_data || rx_data[`ABD_SBM_FLAG];
  wire rq_far_fail = rx_sbinit && rq_busy_reg && rq_out;

  assign sb_rw_req_ready = rst_n && !rq_busy_reg && !inflight_reg[SRC_RW_REQ];
  assign sb_rw_rsp_valid = rst_n && rq_rsp_valid_reg;
  assign sb_rw_rsp_rdata = rq_rsp_rdata_reg;
  assign sb_rw_rsp_err   = rq_rsp_err_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rq_busy_reg      <= 1'b0;
      rq_write_reg     <= 1'b0;
      rq_addr_reg      <= {`ABD_APB_AW{1'b0}};
      rq_wdata_reg     <= {`ABD_APB_DW{1'b0}};
      rq_tag_reg       <= {TAG_W{1'b0}};
      rq_stamp_reg     <= {SESSION_W{1'b0}};
      rq_flush_reg     <= 1'b0;
      rq_queued_reg    <= 1'b0;
      rq_sent_reg      <= 1'b0;
      rq_timer_reg     <= 9'd0;
      rq_tries_reg     <= 3'd0;
      rq_give_ups_reg  <= 3'd0;
      rq_rsp_valid_reg <= 1'b0;
      rq_rsp_rdata_reg <= {`ABD_APB_DW{1'b0}};
      rq_rsp_err_reg   <= 1'b0;
    end else begin
      rq_rsp_valid_reg <= 1'b0;

      // Sends and resend timer
      if (accepted[SRC_RW_REQ]) begin
        rq_queued_reg <= 1'b0;
        rq_tries_reg  <= rq_tries_reg + 3'd1;
        if (rq_first) begin
          rq_tag_reg   <= rq_send_tag;
          rq_stamp_reg <= rq_send_stamp;
          rq_flush_reg <= rq_send_flush;
        end
      end
      if (finished[SRC_RW_REQ]) begin
        rq_sent_reg  <= 1'b1;
        rq_timer_reg <= 9'd0;
      end else if (rq_waiting && sb_tick) begin
        rq_timer_reg <= rq_timeout ? 9'd0 : rq_timer_reg + 9'd1;
      end

      // Request and response
      if (rq_accept) begin
        rq_busy_reg   <= 1'b1;
        rq_write_reg  <= rg_rw_req_write;
        rq_addr_reg   <= rg_rw_req_addr;
        rq_wdata_reg  <= rg_rw_req_wdata;
        rq_flush_reg  <= 1'b0;
        rq_queued_reg <= 1'b1;
        rq_sent_reg   <= 1'b0;
        rq_timer_reg  <= 9'd0;
        rq_tries_reg  <= 3'd0;
      end else if (restart) begin
        // A request that may have run on the far die ends with an error
        if (rq_busy_reg && rq_out) begin
          rq_busy_reg      <= 1'b0;
          rq_queued_reg    <= 1'b0;
          rq_rsp_valid_reg <= 1'b1;
          rq_rsp_rdata_reg <= {`ABD_APB_DW{1'b0}};
          rq_rsp_err_reg   <= 1'b1;
        end
      end else if (rq_match) begin
        rq_busy_reg      <= 1'b0;
        rq_queued_reg    <= 1'b0;
        rq_rsp_valid_reg <= 1'b1;
        rq_rsp_rdata_reg <= rq_reply_rdata;
        rq_rsp_err_reg   <= rq_reply_err;
      end else if (rq_give_up) begin
        rq_busy_reg      <= 1'b0;
        rq_rsp_valid_reg <= 1'b1;
        rq_rsp_rdata_reg <= {`ABD_APB_DW{1'b0}};
        rq_rsp_err_reg   <= 1'b1;
      end else if (rq_timeout) begin
        rq_queued_reg <= 1'b1;
      end

      // Give-ups in a row; a request failed by a far SBINIT or refused counts as one
      if (lt_restart) begin
        rq_tag_reg      <= {TAG_W{1'b0}};
        rq_give_ups_reg <= 3'd0;
      end else if (rq_answer) begin
        rq_give_ups_reg <= 3'd0;
      end else if ((rq_give_up || rq_far_fail || rq_refused) && !rq_closed) begin
        rq_give_ups_reg <= rq_give_ups_reg + 3'd1;
      end
    end
  end

  // Register responder
  // Requests are served only while our own session is open and after we have
  // heard the far die since reset, and only with our session number as stamp.
  // A copy stamped with an earlier session is refused, so that it cannot run a
  // second time on a store we emptied. A flush is served even while a local
  // access is open, empties the store and is answered with its own tag.
  wire rs_repeat = rs_store_valid_reg && (rx_tag == rs_tag_reg);
  wire rs_serve = rx_rw_req && lt_open && heard_reg && !restart;
  wire rs_current = (rx_session == session_reg);
  wire rs_refuse = rs_serve && !rs_current;
  wire rs_flush = rs_serve && rs_current && rx_flush;
  wire rs_run = rs_serve && rs_current && !rx_flush && !rs_pending_reg && !rs_repeat;
  wire rs_resend = rs_serve && rs_current && !rx_flush && !rs_pending_reg && rs_repeat;

  assign sb_ra_req_valid = rst_n && ra_valid_reg;
  assign sb_ra_req_write = ra_write_reg;
  assign sb_ra_req_addr  = ra_addr_reg;
  assign sb_ra_req_wdata = ra_wdata_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rs_store_valid_reg <= 1'b0;
      rs_tag_reg         <= {TAG_W{1'b0}};
      rs_stamp_reg       <= {SESSION_W{1'b0}};
      rs_pending_reg     <= 1'b0;
      rs_err_reg         <= 1'b0;
      rs_rdata_reg       <= {`ABD_APB_DW{1'b0}};
      rs_queued_reg      <= 1'b0;
      refuse_queued_reg  <= 1'b0;
      refuse_tag_reg     <= {TAG_W{1'b0}};
      refuse_stamp_reg   <= {SESSION_W{1'b0}};
      ra_valid_reg       <= 1'b0;
      ra_write_reg       <= 1'b0;
      ra_addr_reg        <= {`ABD_APB_AW{1'b0}};
      ra_wdata_reg       <= {`ABD_APB_DW{1'b0}};
    end else begin
      ra_valid_reg <= 1'b0;

      if (accepted[SRC_RW_RSP]) begin
        if (rs_queued_reg) begin
          rs_queued_reg <= 1'b0;
        end else begin
          refuse_queued_reg <= 1'b0;
        end
      end

      // One refusal is held, and a newer one replaces it
      if (restart) begin
        refuse_queued_reg <= 1'b0;
      end else if (rs_refuse) begin
        refuse_queued_reg <= 1'b1;
        refuse_tag_reg    <= rx_tag;
        refuse_stamp_reg  <= rx_session;
      end

      // A local access still running when the store is emptied finishes, and
      // its reply is dropped.
      if (rg_ra_rsp_valid && rs_pending_reg) begin
        rs_pending_reg <= 1'b0;
        if (rs_store_valid_reg && !restart && !rs_flush) begin
          rs_err_reg    <= rg_ra_rsp_err;
          rs_rdata_reg  <= rg_ra_rsp_rdata;
          rs_queued_reg <= 1'b1;
        end
      end

      // Emptying the store also drops a reply that has not gone out
      if (restart) begin
        rs_store_valid_reg <= 1'b0;
        rs_queued_reg      <= 1'b0;
      end else if (rs_flush) begin
        rs_store_valid_reg <= 1'b0;
        rs_tag_reg         <= rx_tag;
        rs_stamp_reg       <= rx_session;
        rs_err_reg         <= 1'b0;
        rs_rdata_reg       <= {`ABD_APB_DW{1'b0}};
        rs_queued_reg      <= 1'b1;
      end else if (rs_run) begin
        rs_store_valid_reg <= 1'b1;
        rs_tag_reg         <= rx_tag;
        rs_stamp_reg       <= rx_session;
        rs_pending_reg     <= 1'b1;
        rs_queued_reg      <= 1'b0;
        ra_valid_reg       <= 1'b1;
        ra_write_reg       <= rx_data[`ABD_SBM_FLAG];
        ra_addr_reg        <= rx_data[`ABD_SBM_ADDR];
        ra_wdata_reg       <= rx_data[`ABD_SBM_DATA];
      end else if (rs_resend) begin
        rs_queued_reg <= 1'b1;
      end
    end
  end

endmodule
