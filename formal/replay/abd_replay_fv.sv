// Replay unit and rxcheck back to back. The forward channel drops or corrupts any beat, the
// return path carries the receiver's ack and nak after any delay, and every sequenced flit
// carries its hand-over number in slot 0 so that the receiver side can check it.
//
// Abstractions:
// * Damage is one flipped bit of the beat, in the sequence field, the flit number, the payload
//   or the CRC. Other positions behave alike and are left out for speed.
// * The return path is one register that samples rx_my_* of the receiver at will and hands it
//   to the replay unit at will, in place of the reverse flits. Values arrive in order, late,
//   repeated or not at all.
// * Flit content other than the kind and the number is zero, and no flit carries a
//   deterministic message, so the late bit is never set.
// * The ack this die sends in its own headers is 0 or 1, and its nak and nak id are free, which
//   is enough to exercise the CRC correction for the filled header fields.
// * ls_link_init and ls_flush stay low after reset, ls_active and ls_retrain move freely.
// * Registers without reset start at zero (see replay.sby), and the replay timeout is any value
//   from 0 to 12 cycles.
// * Buffer and sequence width are parameters of both units, so a small run reaches the wrap of
//   the sequence number. With WARM set, the first WARM flits go through a clean link with
//   every handshake taken at once, and only then is the solver free.
`include "abd_defines.vh"
module abd_replay_fv #(
    parameter int DEPTH  = 2,
    parameter int ADDR_W = 1,
    parameter int SEQ_W  = 2,
    parameter int WARM   = 0
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       ls_active,
    input logic                       ls_retrain,
    input logic                       pk_flit_valid,
    input logic                       pk_time,
    input logic [`ABD_DEADLINE_W-1:0] pk_flit_deadline,
    input logic [    `ABD_TIME_W-1:0] tm_mono,
    input logic                       lt_beat_ready,
    input logic                       drop,
    input logic                       damage,
    input logic [                1:0] damage_at,
    input logic                       ret_sample,
    input logic                       ret_deliver,
    input logic                       own_ack_seq,
    input logic                       own_nak,
    input logic                       own_nak_id
);

  localparam int NUM_W = 8;
  localparam int NUM_LSB = `ABD_HDR_W;

  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;
  always_comb if (init) assume (!rst_n);

  // Replay settings, fixed per run
  (* anyconst *) logic [15:0] cfg_timeout;
  (* anyconst *) logic [7:0] cfg_limit;
  (* anyconst *) logic [3:0] cfg_retrain_limit;
  always_comb assume (cfg_timeout <= 16'd12);

  // Packer
  logic [NUM_W-1:0] sent_count;
  logic [NUM_W-1:0] recv_count;
  wire  [      1:0] pk_kind = pk_time ? `ABD_KIND_TIME : `ABD_KIND_SEQ;
  logic [`ABD_CONTENT_W-1:0] pk_data;

  always_comb begin
    pk_data = '0;
    pk_data[`ABD_H_KIND] = pk_kind;
    pk_data[NUM_LSB+:NUM_W] = pk_time ? '0 : sent_count;
  end

  wire rp_flit_ready;
  wire rp_full;
  wire rp_beat_valid;
  wire [`ABD_BEAT_W-1:0] rp_beat_data;
  wire rp_beat_first;

  logic ret_valid_reg;
  logic [`ABD_SEQ_W-1:0] ret_seq_reg;
  logic ret_nak_reg;
  logic ret_nak_id_reg;
  wire rx_ack_valid = ret_deliver && ret_valid_reg;

  abd_replay #(
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W),
      .SEQ_W (SEQ_W)
  ) u_replay (
      .clk               (clk),
      .rst_n             (rst_n),
      .ls_active         (ls_active),
      .ls_link_init      (1'b0),
      .ls_flush          (1'b0),
      .ls_retrain        (ls_retrain),
      .cfg_replay_timeout(cfg_timeout),
      .cfg_replay_limit  (cfg_limit),
      .cfg_retrain_limit (cfg_retrain_limit),
      .pk_flit_valid     (pk_flit_valid),
      .pk_flit_kind      (pk_kind),
      .pk_flit_data      (pk_data),
      .pk_flit_deadline  (pk_flit_deadline),
      .rp_flit_ready     (rp_flit_ready),
      .rp_full           (rp_full),
      .rx_ack_valid      (rx_ack_valid),
      .rx_ack_seq        (ret_seq_reg),
      .rx_nak            (ret_nak_reg),
      .rx_nak_id         (ret_nak_id_reg),
      .rx_my_ack_seq     ({7'd0, own_ack_seq}),
      .rx_my_nak         (own_nak),
      .rx_my_nak_id      (own_nak_id),
      .tm_mono           (tm_mono),
      .rp_beat_valid     (rp_beat_valid),
      .rp_beat_data      (rp_beat_data),
      .rp_beat_first     (rp_beat_first),
      .rp_beat_time      (),
      .lt_beat_ready     (lt_beat_ready),
      .rp_retrain_req    (),
      .rp_no_progress    (),
      .ev_replay         (),
      .ev_timeout        (),
      .ev_flit_sent      ()
  );

  // Warm start: until WARM flits are accepted the link is clean and every handshake is taken at
  // once, so the solver reaches the sequence wrap with few free steps
  wire warm = rst_n && (recv_count < NUM_W'(WARM));

  always_comb begin
    if (warm) begin
      assume (!drop && !damage && ls_active && !ls_retrain && !pk_time);
      assume (lt_beat_ready && ret_sample && ret_deliver);
      assume (pk_flit_valid == !rp_full);
    end
  end

  // Packer rules: no sequenced flit while the buffer is full, nothing while the link is down
  always_comb begin
    if (rst_n) begin
      assume (!pk_flit_valid || pk_time || !rp_full);
      assume (!pk_flit_valid || ls_active);
    end
  end

  wire handed = pk_flit_valid && rp_flit_ready && !pk_time;

  // Forward channel
  logic chan_valid_reg;
  logic chan_first_reg;
  logic [`ABD_BEAT_W-1:0] chan_data_reg;

  // One flipped bit: sequence field, flit number, payload or CRC
  logic [`ABD_BEAT_W-1:0] damage_mask;
  always_comb begin
    damage_mask = '0;
    case (damage_at)
      2'd0: damage_mask[2] = 1'b1;
      2'd1: damage_mask[NUM_LSB] = 1'b1;
      2'd2: damage_mask[700] = 1'b1;
      default: damage_mask[1000] = 1'b1;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chan_valid_reg <= 1'b0;
    end else begin
      chan_valid_reg <= rp_beat_valid && lt_beat_ready && !drop;
    end
    chan_first_reg <= rp_beat_first;
    chan_data_reg  <= damage ? rp_beat_data ^ damage_mask : rp_beat_data;
  end

  wire [`ABD_SEQ_W-1:0] my_ack_seq;
  wire my_nak;
  wire my_nak_id;
  wire rx_flit_valid;
  wire [`ABD_SLOTS_W-1:0] rx_flit_slots;

  abd_rxcheck #(
      .SEQ_W(SEQ_W)
  ) u_rxcheck (
      .clk            (clk),
      .rst_n          (rst_n),
      .ls_active      (ls_active),
      .ls_link_init   (1'b0),
      .ls_flush       (1'b0),
      .lr_beat_valid  (chan_valid_reg),
      .lr_beat_data   (chan_data_reg),
      .lr_beat_first  (chan_first_reg),
      .lr_beat_stamp  ('0),
      .rx_ack_valid   (),
      .rx_ack_seq     (),
      .rx_nak         (),
      .rx_nak_id      (),
      .rx_my_ack_seq  (my_ack_seq),
      .rx_my_nak      (my_nak),
      .rx_my_nak_id   (my_nak_id),
      .rx_cr_ret_valid(),
      .rx_cr_ret_class(),
      .rx_cr_ret_count(),
      .rx_flit_valid  (rx_flit_valid),
      .rx_flit_slots  (rx_flit_slots),
      .rx_flit_types  (),
      .rx_det_valid   (),
      .rx_det_msg     (),
      .rx_det_release (),
      .rx_det_late    (),
      .rx_time_valid  (),
      .rx_time_payload(),
      .rx_time_stamp  (),
      .ev_crc_err     (),
      .ev_nak_sent    ()
  );

  // Return path
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ret_valid_reg <= 1'b0;
    end else if (ret_sample) begin
      ret_valid_reg  <= 1'b1;
      ret_seq_reg    <= my_ack_seq;
      ret_nak_reg    <= my_nak;
      ret_nak_id_reg <= my_nak_id;
    end
  end

  // Hand-over and delivery counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_count <= '0;
      recv_count <= '0;
    end else begin
      sent_count <= sent_count + NUM_W'(handed);
      recv_count <= recv_count + NUM_W'(rx_flit_valid);
    end
  end

  // Each flit once and in order
  wire [NUM_W-1:0] recv_number = rx_flit_slots[0+:NUM_W];

  always_comb begin
    if (!init && rst_n && rx_flit_valid) begin
      assert (recv_number == recv_count);
      assert (recv_count != sent_count);
    end
  end

  // Replay across the sequence wrap: when it starts, the last flit before the wrap is not yet
  // accepted and the first flit after it has been handed over, so both are sent again
  localparam int WRAP = 1 << SEQ_W;
  logic [NUM_W-1:0] sent_prev;
  logic wrap_replay;

  always_ff @(posedge clk) begin
    sent_prev <= sent_count;
    if (!rst_n) begin
      wrap_replay <= 1'b0;
    end else if (u_replay.ev_replay_reg && recv_count < NUM_W'(WRAP) &&
                 sent_prev > NUM_W'(WRAP)) begin
      wrap_replay <= 1'b1;
    end
  end

  // Reached states
  always_comb begin
    if (!init && rst_n) begin
      cover (rx_flit_valid && recv_count == NUM_W'(3) && u_rxcheck.nak_id_reg);
      cover (rx_flit_valid && recv_number == NUM_W'(WRAP) && wrap_replay);
    end
  end

endmodule
