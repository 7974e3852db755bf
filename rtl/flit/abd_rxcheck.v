// Receive check: checks the CRC of both halves of every flit, keeps the expected sequence
// number and accepts only the flit that carries it. Flits ahead of it or with a bad CRC start a
// nak, duplicates are dropped. Accepted flits go out with a slot class per slot, and the ack and
// nak of every flit with a good header half go to the local replay unit. Nothing here stalls.
// Response runs are parsed with the count of R data slots still owed, which we carry from one
// accepted flit to the next. The parse of slots 0 to 6 runs while the first half waits for the
// second, and slots 7 to 14 are parsed when the flit completes.
`include "abd_defines.vh"
module abd_rxcheck #(
    parameter integer SEQ_W = `ABD_SEQ_W
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           ls_active,
    input  wire                           ls_link_init,
    input  wire                           ls_flush,
    // beats from lane receive
    input  wire                           lr_beat_valid,
    input  wire [        `ABD_BEAT_W-1:0] lr_beat_data,
    input  wire                           lr_beat_first,
    input  wire [        `ABD_TIME_W-1:0] lr_beat_stamp,
    // ack and nak received, to the local replay unit
    output wire                           rx_ack_valid,
    output wire [         `ABD_SEQ_W-1:0] rx_ack_seq,
    output wire                           rx_nak,
    output wire                           rx_nak_id,
    // ack and nak to send
    output wire [         `ABD_SEQ_W-1:0] rx_my_ack_seq,
    output wire                           rx_my_nak,
    output wire                           rx_my_nak_id,
    // credit return of an accepted flit
    output wire                           rx_cr_ret_valid,
    output wire [                    2:0] rx_cr_ret_class,
    output wire [                    4:0] rx_cr_ret_count,
    // slots of an accepted flit
    output wire                           rx_flit_valid,
    output wire [       `ABD_SLOTS_W-1:0] rx_flit_slots,
    output wire [       `ABD_SLOTS*4-1:0] rx_flit_types,
    // deterministic message
    output wire                           rx_det_valid,
    output wire [         `ABD_DET_W-1:0] rx_det_msg,
    output wire [     `ABD_RELEASE_W-1:0] rx_det_release,
    output wire                           rx_det_late,
    // time flit
    output wire                           rx_time_valid,
    output wire [`ABD_TIME_PAYLOAD_W-1:0] rx_time_payload,
    output wire [        `ABD_TIME_W-1:0] rx_time_stamp,
    // events
    output wire                           ev_crc_err,
    output wire                           ev_nak_sent
);

  localparam integer HALF_W = 992;
  localparam integer SLOTS = `ABD_SLOTS;
  localparam integer SLOT_W = `ABD_SLOT_W;
  localparam integer HDR_W = `ABD_HDR_W;
  localparam integer TIME_W = `ABD_TIME_W;
  localparam integer RSP_W = `ABD_RD_FOLLOW_W;
  // Slot 14 sits at content bits 1856 and up, which is bit 864 of the second half
  localparam integer DET_LSB = HDR_W + SLOT_W * `ABD_DET_SLOT - HALF_W;

  // Input stage, CRC partials are inside the CRC block
  reg                            in_valid_reg;
  reg                            in_first_reg;
  reg  [             HALF_W-1:0] in_data_reg;
  reg  [                   31:0] in_crc_reg;
  reg  [             TIME_W-1:0] in_stamp_reg;
  wire [                   31:0] crc;

  // First half of the flit in progress
  reg                            head_valid_reg;
  reg                            head_ok_reg;
  reg  [             HALF_W-1:0] head_reg;
  reg  [             TIME_W-1:0] head_stamp_reg;

  // Response stream parse
  reg  [              RSP_W-1:0] owed_reg;
  reg  [              RSP_W-1:0] owed_mid_reg;
  reg  [              SLOTS-1:0] response_reg;
  reg  [                7*4-1:0] classes_reg;

  // Sequence and nak state
  reg  [              SEQ_W-1:0] expected_reg;
  reg                            nak_reg;
  reg                            nak_id_reg;
  reg                            ahead_valid_reg;
  reg  [              SEQ_W-2:0] ahead_reg;

  // Outputs
  reg                            ack_valid_reg;
  reg  [              SEQ_W-1:0] ack_seq_reg;
  reg                            ack_nak_reg;
  reg                            ack_nak_id_reg;
  reg                            flit_valid_reg;
  reg  [       `ABD_SLOTS_W-1:0] slots_reg;
  reg  [            SLOTS*4-1:0] types_reg;
  reg                            cr_valid_reg;
  reg  [                    2:0] cr_class_reg;
  reg  [                    4:0] cr_count_reg;
  reg                            det_valid_reg;
  reg  [         `ABD_DET_W-1:0] det_msg_reg;
  reg  [     `ABD_RELEASE_W-1:0] det_launch_reg;
  reg                            det_late_reg;
  reg                            time_valid_reg;
  reg  [`ABD_TIME_PAYLOAD_W-1:0] time_payload_reg;
  reg  [             TIME_W-1:0] time_stamp_reg;
  reg                            crc_err_reg;
  reg                            nak_sent_reg;

  abd_crc32 u_crc (
      .clk   (clk),
      .enable(lr_beat_valid),
      .data  (lr_beat_data[HALF_W-1:0]),
      .crc   (crc)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= lr_beat_valid;
    end
  end

  always @(posedge clk) begin
    if (lr_beat_valid) begin
      in_first_reg <= lr_beat_first;
      in_data_reg  <= lr_beat_data[HALF_W-1:0];
      in_crc_reg   <= lr_beat_data[`ABD_BEAT_W-1:HALF_W];
      in_stamp_reg <= lr_beat_stamp;
    end
  end

  // Half and flit checks
  wire half_ok = (crc == in_crc_reg);
  wire take_head = in_valid_reg && in_first_reg;
  wire complete = in_valid_reg && !in_first_reg && head_valid_reg;
  wire flit_ok = head_ok_reg && half_ok;
  wire [HDR_W-1:0] header = head_reg[HDR_W-1:0];
  wire [1:0] kind = header[`ABD_H_KIND];
  wire [SEQ_W-1:0] seq_delta = header[`ABD_H_SEQ] - expected_reg;
  wire is_seq = flit_ok && (kind == `ABD_KIND_SEQ);
  wire accept = complete && is_seq && (seq_delta == {SEQ_W{1'b0}});
  wire ahead = complete && is_seq && (seq_delta != {SEQ_W{1'b0}}) && !seq_delta[SEQ_W-1];
  wire bad = complete && !flit_ok;
  // While a nak is out, an ahead flit no further on than one seen before means the sender went
  // back to the expected flit and lost it again, so that is a new nak for the same number.
  wire rewound = ahead && nak_reg && ahead_valid_reg && (seq_delta[SEQ_W-2:0] <= ahead_reg);
  wire nak_start = ((bad || ahead) && !nak_reg) || rewound;
  wire restart = ls_link_init || ls_flush;

  // Sequence state
  always @(posedge clk) begin
    if (!rst_n || restart) begin
      expected_reg    <= {SEQ_W{1'b0}};
      nak_reg         <= 1'b0;
      nak_id_reg      <= 1'b0;
      ahead_valid_reg <= 1'b0;
      ahead_reg       <= {(SEQ_W - 1) {1'b0}};
    end else begin
      if (accept) begin
        expected_reg    <= expected_reg + {{(SEQ_W - 1) {1'b0}}, 1'b1};
        nak_reg         <= 1'b0;
        ahead_valid_reg <= 1'b0;
      end else if (nak_start) begin
        nak_reg         <= 1'b1;
        nak_id_reg      <= !nak_id_reg;
        ahead_valid_reg <= ahead;
        ahead_reg       <= seq_delta[SEQ_W-2:0];
      end else if (ahead) begin
        ahead_valid_reg <= 1'b1;
        ahead_reg       <= seq_delta[SEQ_W-2:0];
      end
    end
  end

  // First half held until the second arrives
  always @(posedge clk) begin
    if (!rst_n || restart) begin
      head_valid_reg <= 1'b0;
    end else if (take_head) begin
      head_valid_reg <= 1'b1;
    end else if (in_valid_reg) begin
      head_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (take_head) begin
      head_ok_reg    <= half_ok;
      head_reg       <= in_data_reg;
      head_stamp_reg <= in_stamp_reg;
    end
  end

  // Response run slots of a run map, header bits 62:46
  localparam integer MAP_LSB = 46;

  function automatic [SLOTS-1:0] response_slots;
    input [62-MAP_LSB:0] map;
    input outside;
    reg [2:0] run;
    integer j;
    begin
      for (j = 0; j < SLOTS; j = j + 1) begin
        if (j < map[49-MAP_LSB:46-MAP_LSB]) begin
          run = map[56-MAP_LSB:54-MAP_LSB];
        end else if (j < map[53-MAP_LSB:50-MAP_LSB]) begin
          run = map[59-MAP_LSB:57-MAP_LSB];
        end else begin
          run = map[62-MAP_LSB:60-MAP_LSB];
        end
        response_slots[j] = (run == `ABD_RUN_RSP);
      end
      if (outside) begin
        response_slots[`ABD_DET_SLOT] = 1'b0;
      end
    end
  endfunction

  // Response stream parse of up to eight slots. The running count is kept
  // one-hot and saturates at eight, because no slot of an eight-slot group
  // can see zero from there. The exact count out is picked from the
  // candidates of each descriptor, so the serial part is one AND-OR per slot.
  localparam integer GROUP = 8;

  function automatic [GROUP*4+RSP_W-1:0] parse_group;
    input [RSP_W-1:0] start;
    input [GROUP-1:0] response;
    input [GROUP*SLOT_W-1:0] group;
    reg [GROUP:0] level;
    reg [RSP_W-1:0] rest;
    reg [RSP_W-1:0] follow;
    reg [RSP_W-1:0] after;
    reg [GROUP*RSP_W-1:0] behind;
    reg [3:0] control;
    integer j;
    begin
      after = {RSP_W{1'b0}};
      for (j = GROUP - 1; j >= 0; j = j - 1) begin
        behind[RSP_W*j+:RSP_W] = after;
        after = after + {{(RSP_W - 1) {1'b0}}, response[j]};
      end
      rest = start - after;
      level = (start >= GROUP[RSP_W-1:0]) ? {1'b1, {GROUP{1'b0}}} : ({{GROUP{1'b0}}, 1'b1} << start);
      parse_group = {(GROUP * 4 + RSP_W) {1'b0}};
      for (j = 0; j < GROUP; j = j + 1) begin
        control = group[SLOT_W*j+:4];
        follow  = (control == `ABD_CT_RDESC) ? group[SLOT_W*j+116+:RSP_W] : {RSP_W{1'b0}};
        if (!response[j]) begin
          parse_group[4*j+:4] = `ABD_SC_IDLE;
        end else if (level[0]) begin
          if (control == `ABD_CT_BDESC) begin
            parse_group[4*j+:4] = `ABD_SC_BDESC;
          end else if (control == `ABD_CT_RDESC) begin
            parse_group[4*j+:4] = `ABD_SC_RDESC;
          end else begin
            parse_group[4*j+:4] = `ABD_SC_IDLE;
          end
          level = (follow >= GROUP[RSP_W-1:0]) ? {1'b1, {GROUP{1'b0}}} : ({{GROUP{1'b0}}, 1'b1} << follow);
          rest = follow - behind[RSP_W*j+:RSP_W];
        end else begin
          parse_group[4*j+:4] = `ABD_SC_RDATA;
          level = level >> 1;
        end
      end
      parse_group[GROUP*4+:RSP_W] = rest;
    end
  endfunction

  // First group, slots 0 to 6, parsed while the first half waits
  // slot 14 is outside the map when it holds a message or is reserved
  wire head_outside = in_data_reg[`ABD_H_DETP] || (in_data_reg[3:2] == 2'b00);
  wire [SLOTS-1:0] head_response = response_slots(in_data_reg[62:MAP_LSB], head_outside);
  wire [GROUP*4+RSP_W-1:0] head_parse = parse_group(
      owed_reg, {1'b0, head_response[GROUP-2:0]}, {{SLOT_W{1'b0}}, in_data_reg[HALF_W-33:HDR_W]}
  );

  always @(posedge clk) begin
    if (take_head) begin
      response_reg <= head_response;
      classes_reg  <= head_parse[(GROUP-1)*4-1:0];
      owed_mid_reg <= head_parse[GROUP*4+:RSP_W];
    end
  end

  // Second group, slots 7 to 14, when the flit completes
  wire [`ABD_SLOTS_W-1:0] slots = {in_data_reg, head_reg[HALF_W-1:HDR_W]};
  wire [GROUP*4+RSP_W-1:0] tail_parse = parse_group(
      owed_mid_reg, response_reg[SLOTS-1:GROUP-1], slots[`ABD_SLOTS_W-1:SLOT_W*(GROUP-1)]
  );
  wire [SLOTS*4-1:0] parsed = {tail_parse[GROUP*4-1:0], classes_reg};
  wire [RSP_W-1:0] owed_end = tail_parse[GROUP*4+:RSP_W];
  wire unused_parse = ^head_parse[GROUP*4-1:(GROUP-1)*4];

  // R data slots still owed, moved only by accepted flits
  always @(posedge clk) begin
    if (!rst_n || restart) begin
      owed_reg <= {RSP_W{1'b0}};
    end else if (accept) begin
      owed_reg <= owed_end;
    end
  end

  // Slot classes of the other runs
  function automatic [3:0] slot_class;
    input [2:0] run;
    input [3:0] control;
    begin
      case (run)
        `ABD_RUN_CTRL: begin
          if (control == `ABD_CT_AW || control == `ABD_CT_AR) begin
            slot_class = control;
          end else begin
            slot_class = `ABD_SC_IDLE;
          end
        end
        `ABD_RUN_WRITE: slot_class = `ABD_SC_WDATA;
        `ABD_RUN_ST0:   slot_class = `ABD_SC_ST0;
        `ABD_RUN_ST1:   slot_class = `ABD_SC_ST1;
        `ABD_RUN_ST2:   slot_class = `ABD_SC_ST2;
        `ABD_RUN_ST3:   slot_class = `ABD_SC_ST3;
        default:        slot_class = `ABD_SC_IDLE;
      endcase
    end
  endfunction

  wire                  det_present = header[`ABD_H_DETP];
  wire                  det_reserved = (header[3:2] == 2'b00);
  // Slot 14 is outside the run map when it holds a message or is reserved
  wire                  slot14_out = det_present || det_reserved;
  wire    [        3:0] bound0 = header[`ABD_H_RB0];
  wire    [        3:0] bound1 = header[`ABD_H_RB1];
  reg     [SLOTS*4-1:0] types;

  integer               s;
  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (s == `ABD_DET_SLOT && slot14_out) begin
        types[4*s+:4] = det_present ? `ABD_SC_DET : `ABD_SC_IDLE;
      end else if (response_reg[s]) begin
        types[4*s+:4] = parsed[4*s+:4];
      end else if (s < bound0) begin
        types[4*s+:4] = slot_class(header[`ABD_H_RT0], slots[SLOT_W*s+:4]);
      end else if (s < bound1) begin
        types[4*s+:4] = slot_class(header[`ABD_H_RT1], slots[SLOT_W*s+:4]);
      end else begin
        types[4*s+:4] = slot_class(header[`ABD_H_RT2], slots[SLOT_W*s+:4]);
      end
    end
  end

  // Output pulses
  always @(posedge clk) begin
    if (!rst_n || restart) begin
      ack_valid_reg  <= 1'b0;
      flit_valid_reg <= 1'b0;
      cr_valid_reg   <= 1'b0;
      det_valid_reg  <= 1'b0;
      time_valid_reg <= 1'b0;
      crc_err_reg    <= 1'b0;
      nak_sent_reg   <= 1'b0;
    end else begin
      ack_valid_reg  <= take_head && half_ok;
      flit_valid_reg <= accept;
      cr_valid_reg   <= accept && (header[`ABD_H_CRCNT] != 5'd0);
      det_valid_reg  <= accept && det_present;
      time_valid_reg <= complete && flit_ok && (kind == `ABD_KIND_TIME);
      crc_err_reg    <= bad;
      nak_sent_reg   <= nak_start;
    end
  end

  // Output fields
  always @(posedge clk) begin
    if (take_head) begin
      ack_seq_reg    <= in_data_reg[`ABD_H_ACK];
      ack_nak_reg    <= in_data_reg[`ABD_H_NAK];
      ack_nak_id_reg <= in_data_reg[`ABD_H_NAKID];
    end
    if (complete) begin
      slots_reg        <= slots;
      types_reg        <= types;
      cr_class_reg     <= header[`ABD_H_CRCLS];
      cr_count_reg     <= header[`ABD_H_CRCNT];
      det_msg_reg      <= in_data_reg[DET_LSB+:`ABD_DET_W];
      det_launch_reg   <= header[`ABD_H_RELEASE];
      det_late_reg     <= header[`ABD_H_DETL];
      time_payload_reg <= head_reg[HDR_W+:`ABD_TIME_PAYLOAD_W];
      time_stamp_reg   <= head_stamp_reg;
    end
  end

  // The replay unit takes ack and nak from the head as it arrives. Beats are checked whatever
  // the link state, because lane receive only delivers them in DATA mode.
  wire unused_inputs = ^{header[`ABD_H_RSVD], header[`ABD_H_ACK], header[`ABD_H_NAK],
                         header[`ABD_H_NAKID], ls_active};

  assign rx_ack_valid    = ack_valid_reg;
  assign rx_ack_seq      = ack_seq_reg;
  assign rx_nak          = ack_nak_reg;
  assign rx_nak_id       = ack_nak_id_reg;
  assign rx_my_ack_seq   = expected_reg;
  assign rx_my_nak       = nak_reg;
  assign rx_my_nak_id    = nak_id_reg;
  assign rx_cr_ret_valid = cr_valid_reg;
  assign rx_cr_ret_class = cr_class_reg;
  assign rx_cr_ret_count = cr_count_reg;
  assign rx_flit_valid   = flit_valid_reg;
  assign rx_flit_slots   = slots_reg;
  assign rx_flit_types   = types_reg;
  assign rx_det_valid    = det_valid_reg;
  assign rx_det_msg      = det_msg_reg;
  assign rx_det_release  = det_launch_reg;
  assign rx_det_late     = det_late_reg;
  assign rx_time_valid   = time_valid_reg;
  assign rx_time_payload = time_payload_reg;
  assign rx_time_stamp   = time_stamp_reg;
  assign ev_crc_err      = crc_err_reg;
  assign ev_nak_sent     = nak_sent_reg;

endmodule
