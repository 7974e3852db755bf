// Replay: numbers sequenced flits, keeps them in the replay RAM until the far receiver
// acknowledges them, and resends from the named flit on a new nak id, from the oldest flit on a
// timeout or when the link returns from a retrain (go-back-N). Every flit that leaves gets the
// current ack, nak, nak id and late bit, then a CRC-32 per half. When there is nothing else to
// send a null flit goes out, so the beat stream has no gaps while the link is active.
`include "abd_defines.vh"
module abd_replay #(
    parameter integer DEPTH  = `ABD_REPLAY_DEPTH,
    parameter integer ADDR_W = `ABD_REPLAY_AW
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       ls_active,
    input  wire                       ls_link_init,
    input  wire                       ls_flush,
    input  wire                       ls_retrain,
    input  wire [               15:0] cfg_replay_timeout,
    input  wire [                7:0] cfg_replay_limit,
    // flits from packer
    input  wire                       pk_flit_valid,
    input  wire [                1:0] pk_flit_kind,
    input  wire [ `ABD_CONTENT_W-1:0] pk_flit_data,
    input  wire [`ABD_DEADLINE_W-1:0] pk_flit_deadline,
    output wire                       rp_flit_ready,
    output wire                       rp_full,
    // ack and nak received from the far die
    input  wire                       rx_ack_valid,
    input  wire [     `ABD_SEQ_W-1:0] rx_ack_seq,
    input  wire                       rx_nak,
    input  wire                       rx_nak_id,
    // ack and nak to send
    input  wire [     `ABD_SEQ_W-1:0] rx_my_ack_seq,
    input  wire                       rx_my_nak,
    input  wire                       rx_my_nak_id,
    // late check of deterministic messages
    input  wire [    `ABD_TIME_W-1:0] tm_mono,
    // beats to lane transmit
    output wire                       rp_beat_valid,
    output wire [    `ABD_BEAT_W-1:0] rp_beat_data,
    output wire                       rp_beat_first,
    output wire                       rp_beat_time,
    input  wire                       lt_beat_ready,
    // retrain request and events
    output wire                       rp_retrain_req,
    output wire                       ev_replay,
    output wire                       ev_timeout,
    output wire                       ev_flit_sent
);

  localparam integer SEQ_W = `ABD_SEQ_W;
  localparam integer CONTENT_W = `ABD_CONTENT_W;
  localparam integer HALF_W = 992;
  localparam integer DEADLINE_W = `ABD_DEADLINE_W;
  localparam [SEQ_W-1:0] FULL_COUNT = DEPTH[SEQ_W-1:0];

  // Flit source of the beat stage
  localparam [1:0] SRC_NULL = 2'd0;
  localparam [1:0] SRC_HOLD = 2'd1;
  localparam [1:0] SRC_RAM = 2'd2;

  // Window state
  reg [SEQ_W-1:0] wr_seq_reg;
  reg [SEQ_W-1:0] ack_seq_reg;
  reg [SEQ_W-1:0] rd_seq_reg;
  reg full_reg;
  reg last_nak_id_reg;
  reg active_reg;
  reg [15:0] timer_reg;
  reg [7:0] no_progress_reg;

  // Events
  reg retrain_req_reg;
  reg ev_replay_reg;
  reg ev_timeout_reg;
  reg ev_flit_sent_reg;

  // Beat stage
  reg fl_valid_reg;
  reg [1:0] fl_src_reg;
  reg fl_beat_reg;
  reg fl_time_reg;
  reg fl_seq_reg;
  reg [DEADLINE_W-1:0] fl_deadline_reg;
  reg [CONTENT_W-1:0] hold_reg;
  reg [DEADLINE_W-1:0] deadline_mem[0:DEPTH-1];

  // CRC stage
  reg c1_valid_reg;
  reg c1_first_reg;
  reg c1_time_reg;
  reg c1_seq_reg;
  reg [HALF_W-1:0] c1_data_reg;

  // Output stage
  reg out_valid_reg;
  reg owe_second_reg;
  reg out_first_reg;
  reg out_time_reg;
  reg out_seq_reg;
  reg [`ABD_BEAT_W-1:0] out_data_reg;

  wire [CONTENT_W-1:0] ram_rdata;
  wire [31:0] crc;

  // Acks and naks
  wire [SEQ_W-1:0] count = wr_seq_reg - ack_seq_reg;
  wire [SEQ_W-1:0] ack_delta = rx_ack_seq - ack_seq_reg;
  wire ack_ok = rx_ack_valid && (ack_delta <= count);
  wire ack_move = ack_ok && (ack_delta != {SEQ_W{1'b0}});
  wire [SEQ_W-1:0] ack_next = ack_move ? rx_ack_seq : ack_seq_reg;
  wire [SEQ_W-1:0] count_next = wr_seq_reg - ack_next;
  wire nak_new = ack_ok && rx_nak && (rx_nak_id != last_nak_id_reg);

  // Replay starts
  wire restart = ls_link_init || ls_flush;
  wire link_on = ls_active && !ls_retrain;
  wire running = link_on && active_reg && !restart;
  wire back_from_retrain = link_on && !active_reg && !restart;
  wire unacked = (count_next != {SEQ_W{1'b0}});
  wire timer_on = running && (count != {SEQ_W{1'b0}}) && (cfg_replay_timeout != 16'd0);
  wire timer_expire = timer_on && !ack_move && (timer_reg >= cfg_replay_timeout - 16'd1);
  wire nak_replay = running && nak_new && unacked;
  wire replay_start = unacked && (nak_replay || timer_expire || back_from_retrain);
  wire give_up = replay_start && !ack_move && (no_progress_reg >= cfg_replay_limit);

  // Read pointer, never behind the oldest unacknowledged flit
  wire [SEQ_W-1:0] rd_offset = rd_seq_reg - ack_seq_reg;
  wire rd_passed = ack_move && (ack_delta > rd_offset);
  wire [SEQ_W-1:0] rd_base = (replay_start || rd_passed) ? ack_next : rd_seq_reg;
  wire replaying = (rd_base != wr_seq_reg);

  // Next flit choice at a flit boundary
  wire advance = !out_valid_reg || lt_beat_ready;
  wire boundary = !fl_valid_reg || fl_beat_reg;
  wire slot_free = running && advance && boundary;
  wire read_now = slot_free && replaying;
  wire flit_ready = slot_free && !replaying;
  wire accept = flit_ready && pk_flit_valid;
  wire write_now = accept && (pk_flit_kind == `ABD_KIND_SEQ);

  // Stored form: sequence number in place, time flits unnumbered
  wire [SEQ_W-1:0] store_seq = write_now ? wr_seq_reg : {SEQ_W{1'b0}};
  wire [CONTENT_W-1:0] store_data = {pk_flit_data[CONTENT_W-1:10], store_seq, pk_flit_data[1:0]};

  wire [ADDR_W-1:0] ram_addr = write_now ? wr_seq_reg[ADDR_W-1:0] : rd_base[ADDR_W-1:0];

  abd_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(CONTENT_W),
      .AW   (ADDR_W)
  ) u_ram (
      .clk  (clk),
      .ce   (read_now || write_now),
      .we   (write_now),
      .addr (ram_addr),
      .wdata(store_data),
      .rdata(ram_rdata)
  );

  // Window registers
  always @(posedge clk) begin
    if (!rst_n || restart) begin
      wr_seq_reg      <= {SEQ_W{1'b0}};
      ack_seq_reg     <= {SEQ_W{1'b0}};
      rd_seq_reg      <= {SEQ_W{1'b0}};
      full_reg        <= 1'b0;
      last_nak_id_reg <= 1'b0;
      timer_reg       <= 16'd0;
      no_progress_reg <= 8'd0;
    end else begin
      wr_seq_reg  <= wr_seq_reg + {{(SEQ_W - 1) {1'b0}}, write_now};
      ack_seq_reg <= ack_next;
      rd_seq_reg  <= rd_base + {{(SEQ_W - 1) {1'b0}}, read_now || write_now};
      full_reg    <= (wr_seq_reg + {{(SEQ_W - 1) {1'b0}}, write_now} - ack_next) == FULL_COUNT;
      if (ack_ok) begin
        last_nak_id_reg <= rx_nak_id;
      end

      // Replay timer
      if (!timer_on || ack_move || replay_start) begin
        timer_reg <= 16'd0;
      end else begin
        timer_reg <= timer_reg + 16'd1;
      end

      // Replays without progress
      if (ack_move) begin
        no_progress_reg <= {7'd0, replay_start};
      end else if (give_up) begin
        no_progress_reg <= 8'd0;
      end else if (replay_start && no_progress_reg != 8'hFF) begin
        no_progress_reg <= no_progress_reg + 8'd1;
      end
    end
  end

  // Link state and events
  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg       <= 1'b0;
      retrain_req_reg  <= 1'b0;
      ev_replay_reg    <= 1'b0;
      ev_timeout_reg   <= 1'b0;
      ev_flit_sent_reg <= 1'b0;
    end else begin
      active_reg       <= link_on;
      retrain_req_reg  <= !restart && give_up;
      ev_replay_reg    <= !restart && replay_start;
      ev_timeout_reg   <= !restart && replay_start && timer_expire && !nak_replay;
      ev_flit_sent_reg <= out_valid_reg && lt_beat_ready && out_first_reg && out_seq_reg;
    end
  end

  // Flit source
  always @(posedge clk) begin
    if (!rst_n || !running) begin
      fl_valid_reg <= 1'b0;
      fl_src_reg   <= SRC_NULL;
      fl_beat_reg  <= 1'b0;
      fl_time_reg  <= 1'b0;
      fl_seq_reg   <= 1'b0;
    end else if (advance) begin
      if (slot_free) begin
        fl_valid_reg <= 1'b1;
        fl_beat_reg  <= 1'b0;
        fl_time_reg  <= accept && (pk_flit_kind == `ABD_KIND_TIME);
        fl_seq_reg   <= read_now || write_now;
        if (read_now) begin
          fl_src_reg <= SRC_RAM;
        end else if (accept) begin
          fl_src_reg <= SRC_HOLD;
        end else begin
          fl_src_reg <= SRC_NULL;
        end
      end else begin
        fl_beat_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      hold_reg <= store_data;
    end
    if (write_now) begin
      deadline_mem[wr_seq_reg[ADDR_W-1:0]] <= pk_flit_deadline;
    end
    if (advance && slot_free) begin
      fl_deadline_reg <= read_now ? deadline_mem[rd_base[ADDR_W-1:0]] : pk_flit_deadline;
    end
  end

  // Beat select and header fill
  reg [HALF_W-1:0] half;
  wire [DEADLINE_W-1:0] slack = tm_mono[43:12] - fl_deadline_reg;
  wire late_now = half[`ABD_H_DETP] && !slack[DEADLINE_W-1];
  reg [HALF_W-1:0] half_filled;

  always @(*) begin
    case (fl_src_reg)
      SRC_RAM:  half = fl_beat_reg ? ram_rdata[CONTENT_W-1:HALF_W] : ram_rdata[HALF_W-1:0];
      SRC_HOLD: half = fl_beat_reg ? hold_reg[CONTENT_W-1:HALF_W] : hold_reg[HALF_W-1:0];
      default:  half = {HALF_W{1'b0}};
    endcase
  end

  always @(*) begin
    half_filled = half;
    if (!fl_beat_reg) begin
      half_filled[`ABD_H_ACK]   = rx_my_ack_seq;
      half_filled[`ABD_H_NAK]   = rx_my_nak;
      half_filled[`ABD_H_NAKID] = rx_my_nak_id;
      half_filled[`ABD_H_DETL]  = half[`ABD_H_DETL] || late_now;
    end
  end

  // CRC stage
  abd_crc32 u_crc (
      .clk   (clk),
      .enable(advance),
      .data  (half_filled),
      .crc   (crc)
  );

  // When the link stops, the lane still asks for the second beat of a flit whose first beat it
  // took, so we let exactly that beat through and drop everything else.
  wire taking_first = out_valid_reg && lt_beat_ready && out_first_reg;

  always @(posedge clk) begin
    if (!rst_n || ls_link_init) begin
      owe_second_reg <= 1'b0;
    end else if (out_valid_reg && lt_beat_ready) begin
      owe_second_reg <= out_first_reg;
    end
  end

  // A beat still owed at link initialisation belongs to a link that is gone
  always @(posedge clk) begin
    if (!rst_n || ls_link_init) begin
      c1_valid_reg  <= 1'b0;
      out_valid_reg <= 1'b0;
    end else if (running) begin
      if (advance) begin
        c1_valid_reg  <= fl_valid_reg;
        out_valid_reg <= c1_valid_reg;
      end
    end else begin
      c1_valid_reg <= 1'b0;
      if (advance) begin
        out_valid_reg <= c1_valid_reg && !c1_first_reg && (owe_second_reg || taking_first);
      end else begin
        out_valid_reg <= out_valid_reg && !out_first_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      c1_first_reg  <= !fl_beat_reg;
      c1_time_reg   <= fl_time_reg;
      c1_seq_reg    <= fl_seq_reg;
      c1_data_reg   <= half_filled;
      out_first_reg <= c1_first_reg;
      out_time_reg  <= c1_time_reg;
      out_seq_reg   <= c1_seq_reg;
      out_data_reg  <= {crc, c1_data_reg};
    end
  end

  wire unused_inputs = ^{tm_mono[63:44], tm_mono[11:0], pk_flit_data[9:2]};

  assign rp_flit_ready  = flit_ready;
  assign rp_full        = full_reg;
  assign rp_beat_valid  = out_valid_reg;
  assign rp_beat_data   = out_data_reg;
  assign rp_beat_first  = out_valid_reg && out_first_reg;
  assign rp_beat_time   = out_valid_reg && out_time_reg;
  assign rp_retrain_req = retrain_req_reg;
  assign ev_replay      = ev_replay_reg;
  assign ev_timeout     = ev_timeout_reg;
  assign ev_flit_sent   = ev_flit_sent_reg;

endmodule
