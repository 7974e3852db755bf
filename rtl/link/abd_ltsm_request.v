// Training request channel of the ltsm
// One request at a time. It is sent, and sent again with the same tag every
// RESEND_TICKS bit times after its frame ended, until the matching reply
// arrives or TRIES sends have gone unanswered.
`include "link/abd_sb_msg.vh"
module abd_ltsm_request (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       sb_tick,
    // new request, cancel and tag restart
    input  wire       issue,
    input  wire [3:0] issue_type,
    input  wire       cancel,
    input  wire       restart,
    // sideband transmit handshake
    output wire       valid,
    input  wire       sb_ready,
    input  wire       sb_done,
    // received messages
    input  wire       msg_valid,
    input  wire [3:0] msg_type,
    input  wire       msg_tag,
    input  wire       msg_flag,
    // state and results
    output wire       idle,
    output wire [3:0] req_type,
    output wire       tag,
    output wire       done,
    output wire       fail
);

  localparam [8:0] RESEND_TICKS = 9'd256;
  localparam [3:0] TRIES = 4'd8;

  reg        active_reg;
  reg        valid_reg;
  reg        inflight_reg;
  reg  [3:0] type_reg;
  reg        tag_reg;
  reg  [8:0] timer_reg;
  reg  [3:0] tries_reg;

  wire       waiting = active_reg && !valid_reg && !inflight_reg;
  wire       expired = waiting && sb_tick && (timer_reg == RESEND_TICKS - 9'd1);

  // SBINIT replies carry no tag, and only one that echoes heard completes
  assign done = msg_valid && active_reg && (msg_type == type_reg + 4'd1) &&
      ((type_reg == `ABD_SBM_SBINIT_REQ) ? msg_flag : (msg_tag == tag_reg));
  assign fail = expired && (tries_reg == TRIES);

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg   <= 1'b0;
      valid_reg    <= 1'b0;
      inflight_reg <= 1'b0;
      type_reg     <= 4'd0;
      tag_reg      <= 1'b0;
      timer_reg    <= 9'd0;
      tries_reg    <= 4'd0;
    end else begin
      if (sb_ready) begin
        valid_reg    <= 1'b0;
        inflight_reg <= 1'b1;
      end
      if (sb_done) begin
        inflight_reg <= 1'b0;
        timer_reg    <= 9'd0;
      end else if (waiting && sb_tick) begin
        timer_reg <= timer_reg + 9'd1;
      end

      if (cancel || done || fail) begin
        active_reg <= 1'b0;
        valid_reg  <= 1'b0;
      end else if (expired) begin
        valid_reg <= 1'b1;
        tries_reg <= tries_reg + 4'd1;
      end

      if (restart) begin
        tag_reg <= 1'b0;
      end

      // The tag toggles for every new request
      if (issue) begin
        active_reg <= 1'b1;
        valid_reg  <= 1'b1;
        type_reg   <= issue_type;
        tries_reg  <= 4'd1;
        timer_reg  <= 9'd0;
        if (issue_type != `ABD_SBM_SBINIT_REQ) begin
          tag_reg <= !tag_reg;
        end
      end
    end
  end

  assign valid    = rst_n && valid_reg;
  assign idle     = !active_reg && !inflight_reg;
  assign req_type = type_reg;
  assign tag      = tag_reg;

endmodule
