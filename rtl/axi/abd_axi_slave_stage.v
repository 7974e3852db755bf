// Response staging buffer of the slave-side bridge.
// Response slots (B descriptors, R descriptors and R data) of every accepted
// flit are compacted and written in arrival order into a 320-slot ring of 8
// register-file banks, the first eight in one cycle and the rest in the next,
// which is never taken by another flit. Up to eight slots a cycle leave the
// head of the ring, with at most one descriptor among them, into a B
// descriptor queue, an R descriptor queue and an R data queue. A slot's
// credit is returned when it leaves the ring.
`include "abd_defines.vh"
module abd_axi_slave_stage (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      flush,
    // accepted flits
    input  wire                      rx_flit_valid,
    input  wire [  `ABD_SLOTS_W-1:0] rx_flit_slots,
    input  wire [  `ABD_SLOTS*4-1:0] rx_flit_types,
    // B descriptor slots
    output wire                      bdesc_valid,
    output wire [   `ABD_SLOT_W-1:0] bdesc_slot,
    input  wire                      bdesc_ready,
    // R descriptor slots
    output wire                      rdesc_valid,
    output wire [   `ABD_SLOT_W-1:0] rdesc_slot,
    input  wire                      rdesc_ready,
    // R data slots
    output wire [               3:0] data_count,
    output wire [  `ABD_WORD8_W-1:0] data_slots,
    input  wire [               3:0] data_take,
    // credits
    output wire [`ABD_CR_FREE_W-1:0] rcv_free,
    output wire [     `ABD_CR_W-1:0] rcv_used
);

  localparam integer BANKS = 8;
  localparam integer ROWS = 40;
  localparam integer ROW_AW = 6;
  localparam integer LANES = 16;
  localparam integer REST = `ABD_SLOTS - BANKS;
  localparam integer DISPATCH = 8;
  localparam integer DESC_DEPTH = 2;
  localparam integer DATA_DEPTH = 16;
  localparam [1:0] KIND_B = 2'd0;
  localparam [1:0] KIND_R = 2'd1;
  localparam [1:0] KIND_D = 2'd2;
  localparam integer LAST_ROW_INDEX = ROWS - 1;
  localparam [ROW_AW-1:0] LAST_ROW = LAST_ROW_INDEX[ROW_AW-1:0];

  integer i;
  integer j;

  // Ring pointers
  reg [ROW_AW-1:0] wrow_reg;
  reg [2:0] wbank_reg;
  reg [ROW_AW-1:0] hrow_reg;
  reg [2:0] hbank_reg;
  reg [8:0] used_reg;
  wire [ROW_AW-1:0] wrow_inc = (wrow_reg == LAST_ROW) ? {ROW_AW{1'b0}} : wrow_reg + 1'b1;
  wire [ROW_AW-1:0] hrow_inc = (hrow_reg == LAST_ROW) ? {ROW_AW{1'b0}} : hrow_reg + 1'b1;

  // Arrival. The flit is registered, and in the next cycle its response
  // slots are compressed to the bottom (each moves down by the number of
  // other slots below it, one bit of that distance per stage). The first
  // eight are rotated to the write bank and written, and the rest are held
  // and written in the cycle after. Accepted flits are at least two cycles
  // apart, so that cycle never brings a new flit.
  localparam integer EW = `ABD_SLOT_W + 2;

  reg                    flit_valid_reg;
  reg [`ABD_SLOTS_W-1:0] flit_slots_reg;
  reg [`ABD_SLOTS*4-1:0] flit_types_reg;

  // Response slots of the arriving flit, counted as held from the next cycle
  reg [             3:0] arrive_count;
  reg [             3:0] pend_count_reg;
  always @(*) begin
    arrive_count = 4'd0;
    for (i = 0; i < `ABD_SLOTS; i = i + 1) begin
      if ((rx_flit_types[4*i+:4] == `ABD_SC_BDESC) || (rx_flit_types[4*i+:4] == `ABD_SC_RDESC) ||
          (rx_flit_types[4*i+:4] == `ABD_SC_RDATA)) begin
        arrive_count = arrive_count + 4'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      flit_valid_reg <= 1'b0;
      pend_count_reg <= 4'd0;
    end else begin
      flit_valid_reg <= rx_flit_valid && !flush;
      pend_count_reg <= (rx_flit_valid && !flush) ? arrive_count : 4'd0;
    end
  end

  always @(posedge clk) begin
    if (rx_flit_valid) begin
      flit_slots_reg <= rx_flit_slots;
      flit_types_reg <= rx_flit_types;
    end
  end

  reg [`ABD_SLOTS-1:0] is_resp;
  reg [4*`ABD_SLOTS-1:0] in_gap;
  reg [EW*LANES-1:0] in_elem;
  reg [3:0] in_count;
  reg [3:0] in_others;
  always @(*) begin
    in_count  = 4'd0;
    in_others = 4'd0;
    in_elem   = {(EW * LANES) {1'b0}};
    for (i = 0; i < `ABD_SLOTS; i = i + 1) begin
      in_gap[4*i+:4] = in_others;
      is_resp[i] = 1'b0;
      in_elem[EW*i+:EW] = {KIND_D, flit_slots_reg[128*i+:128]};
      case (flit_types_reg[4*i+:4])
        `ABD_SC_BDESC: begin
          is_resp[i] = flit_valid_reg && !flush;
          in_elem[EW*i+`ABD_SLOT_W+:2] = KIND_B;
        end
        `ABD_SC_RDESC: begin
          is_resp[i] = flit_valid_reg && !flush;
          in_elem[EW*i+`ABD_SLOT_W+:2] = KIND_R;
        end
        `ABD_SC_RDATA: begin
          is_resp[i] = flit_valid_reg && !flush;
        end
        default: begin
          is_resp[i] = 1'b0;
        end
      endcase
      in_count  = in_count + {3'd0, is_resp[i]};
      in_others = in_others + {3'd0, !is_resp[i]};
    end
  end

  reg [EW*LANES-1:0] squeezed;
  reg [4*`ABD_SLOTS-1:0] squeezed_gap;
  reg [`ABD_SLOTS-1:0] squeezed_mask;
  integer k;
  always @(*) begin
    squeezed      = in_elem;
    squeezed_gap  = in_gap;
    squeezed_mask = is_resp;
    for (k = 0; k < 4; k = k + 1) begin
      for (i = 0; i < `ABD_SLOTS; i = i + 1) begin
        if (i + (1 << k) < `ABD_SLOTS && squeezed_mask[i+(1<<k)] &&
            squeezed_gap[4*(i+(1<<k))+k]) begin
          squeezed[EW*i+:EW]   = squeezed[EW*(i+(1<<k))+:EW];
          squeezed_gap[4*i+:4] = squeezed_gap[4*(i+(1<<k))+:4];
          squeezed_mask[i]     = 1'b1;
        end else if (squeezed_gap[4*i+k]) begin
          squeezed_mask[i] = 1'b0;
        end
      end
    end
  end

  // Second half of the flit, written in the next cycle
  reg [EW*REST-1:0] rest_reg;
  reg [3:0] rest_count_reg;
  wire [3:0] first_count = (in_count > BANKS[3:0]) ? BANKS[3:0] : in_count;
  wire [3:0] write_count = flush ? 4'd0 : (flit_valid_reg ? first_count : rest_count_reg);
  wire [EW*BANKS-1:0] write_elem = flit_valid_reg ? squeezed[EW*BANKS-1:0] : {{EW{1'b0}}, rest_reg};

  always @(posedge clk) begin
    if (!rst_n || flush || !flit_valid_reg) begin
      rest_count_reg <= 4'd0;
    end else begin
      rest_count_reg <= in_count - first_count;
    end
  end

  always @(posedge clk) begin
    if (flit_valid_reg) begin
      rest_reg <= squeezed[EW*BANKS+:EW*REST];
    end
  end

  // Compressed slot k goes to bank wbank + k
  reg [EW*BANKS-1:0] in_rot;
  always @(*) begin
    in_rot = write_elem;
    if (wbank_reg[0]) in_rot = {in_rot[EW*(BANKS-1)-1:0], in_rot[EW*BANKS-1-:EW]};
    if (wbank_reg[1]) in_rot = {in_rot[EW*(BANKS-2)-1:0], in_rot[EW*BANKS-1-:2*EW]};
    if (wbank_reg[2]) in_rot = {in_rot[EW*(BANKS-4)-1:0], in_rot[EW*BANKS-1-:4*EW]};
  end

  reg [BANKS-1:0] bank_we;
  reg [`ABD_SLOT_W-1:0] bank_wdata[0:BANKS-1];
  reg [1:0] bank_wkind[0:BANKS-1];
  reg [2:0] bank_lane;
  always @(*) begin
    for (j = 0; j < BANKS; j = j + 1) begin
      bank_lane     = j[2:0] - wbank_reg;
      bank_we[j]    = {1'b0, bank_lane} < write_count;
      bank_wdata[j] = in_rot[EW*j+:`ABD_SLOT_W];
      bank_wkind[j] = in_rot[EW*j+`ABD_SLOT_W+:2];
    end
  end

  // Kind of every stored slot, kept in flops so dispatch can plan ahead
  reg [1:0] kind_reg[0:BANKS-1][0:ROWS-1];

  // Dispatch: the longest run of head slots that fits the queues, with at
  // most one descriptor in it
  reg [1:0] bq_count_reg;
  reg [1:0] rq_count_reg;
  reg [4:0] dq_count_reg;
  reg fly_b_reg;
  reg fly_r_reg;
  reg [3:0] fly_d_n_reg;
  reg fly_desc_reg;
  reg [2:0] fly_desc_at_reg;
  reg [2:0] fly_bank_reg;
  wire bq_space = ({1'b0, bq_count_reg} + {1'b0, fly_b_reg}) < DESC_DEPTH[2:0];
  wire rq_space = ({1'b0, rq_count_reg} + {1'b0, fly_r_reg}) < DESC_DEPTH[2:0];
  wire [4:0] dq_space = DATA_DEPTH[4:0] - dq_count_reg - {1'b0, fly_d_n_reg};

  reg [1:0] head_kind[0:DISPATCH-1];

  // Kinds at the head, each bank read at its own head row and rotated down
  // to the head bank
  reg [2*BANKS-1:0] bank_kind;
  reg [2*BANKS-1:0] kind_rot;
  always @(*) begin
    for (j = 0; j < BANKS; j = j + 1) begin
      bank_kind[2*j+:2] = (j < hbank_reg) ? kind_reg[j][hrow_inc] : kind_reg[j][hrow_reg];
    end
    kind_rot = bank_kind;
    if (hbank_reg[2]) kind_rot = {kind_rot[7:0], kind_rot[15:8]};
    if (hbank_reg[1]) kind_rot = {kind_rot[3:0], kind_rot[15:4]};
    if (hbank_reg[0]) kind_rot = {kind_rot[1:0], kind_rot[15:2]};
  end
  reg [3:0] rd_n;
  reg [3:0] rd_d_n;
  reg rd_desc;
  reg rd_b;
  reg rd_r;
  reg [2:0] rd_desc_at;
  reg [DISPATCH-1:0] fits;
  reg [3:0] descs_upto;
  reg [3:0] data_upto;
  always @(*) begin
    descs_upto = 4'd0;
    data_upto  = 4'd0;
    for (j = 0; j < DISPATCH; j = j + 1) begin
      head_kind[j] = kind_rot[2*j+:2];
      if (head_kind[j] == KIND_D) begin
        data_upto = data_upto + 4'd1;
      end else begin
        descs_upto = descs_upto + 4'd1;
      end
      fits[j] = !flush && (used_reg > j[8:0]) && (descs_upto <= 4'd1) &&
          ({1'b0, data_upto} <= dq_space) &&
          ((head_kind[j] != KIND_B) || bq_space) && ((head_kind[j] != KIND_R) || rq_space);
    end
  end

  // The run ends at the first slot that does not fit
  reg run;
  always @(*) begin
    rd_n       = 4'd0;
    rd_d_n     = 4'd0;
    rd_desc    = 1'b0;
    rd_b       = 1'b0;
    rd_r       = 1'b0;
    rd_desc_at = 3'd0;
    run        = 1'b1;
    for (j = 0; j < DISPATCH; j = j + 1) begin
      run  = run && fits[j];
      rd_n = rd_n + {3'd0, run};
    end
    for (j = 0; j < DISPATCH; j = j + 1) begin
      if (j < rd_n) begin
        if (head_kind[j] == KIND_D) begin
          rd_d_n = rd_d_n + 4'd1;
        end else begin
          rd_desc    = 1'b1;
          rd_desc_at = j[2:0];
          rd_b       = (head_kind[j] == KIND_B);
          rd_r       = (head_kind[j] == KIND_R);
        end
      end
    end
  end

  // Every bank holds exactly one of the eight head slots
  reg [ BANKS-1:0] bank_re;
  reg [ROW_AW-1:0] bank_raddr[0:BANKS-1];
  reg [       2:0] head_lane;
  always @(*) begin
    for (j = 0; j < BANKS; j = j + 1) begin
      head_lane     = j[2:0] - hbank_reg;
      bank_re[j]    = {1'b0, head_lane} < rd_n;
      bank_raddr[j] = (j < hbank_reg) ? hrow_inc : hrow_reg;
    end
  end

  wire [`ABD_SLOT_W-1:0] bank_rdata[0:BANKS-1];
  genvar g;
  generate
    for (g = 0; g < BANKS; g = g + 1) begin : g_bank
      abd_ram_1r1w #(
          .DEPTH(ROWS),
          .WIDTH(`ABD_SLOT_W),
          .AW   (ROW_AW)
      ) u_bank (
          .clk  (clk),
          .we   (bank_we[g]),
          .waddr((g < wbank_reg) ? wrow_inc : wrow_reg),
          .wdata(bank_wdata[g]),
          .re   (bank_re[g]),
          .raddr(bank_raddr[g]),
          .rdata(bank_rdata[g])
      );
    end
  endgenerate

  always @(posedge clk) begin
    for (j = 0; j < BANKS; j = j + 1) begin
      if (bank_we[j]) begin
        kind_reg[j][(j<wbank_reg)?wrow_inc : wrow_reg] <= bank_wkind[j];
      end
    end
  end

  // Ring and in-flight state
  wire [3:0] wbank_sum = {1'b0, wbank_reg} + write_count;
  wire [3:0] hbank_sum = {1'b0, hbank_reg} + rd_n;
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      wrow_reg     <= {ROW_AW{1'b0}};
      wbank_reg    <= 3'd0;
      hrow_reg     <= {ROW_AW{1'b0}};
      hbank_reg    <= 3'd0;
      used_reg     <= 9'd0;
      fly_d_n_reg  <= 4'd0;
      fly_desc_reg <= 1'b0;
      fly_b_reg    <= 1'b0;
      fly_r_reg    <= 1'b0;
    end else begin
      wbank_reg <= wbank_sum[2:0];
      if (wbank_sum[3]) begin
        wrow_reg <= wrow_inc;
      end
      hbank_reg <= hbank_sum[2:0];
      if (hbank_sum[3]) begin
        hrow_reg <= hrow_inc;
      end
      used_reg     <= used_reg + {5'd0, write_count} - {5'd0, rd_n};
      fly_d_n_reg  <= rd_d_n;
      fly_desc_reg <= rd_desc;
      fly_b_reg    <= rd_b;
      fly_r_reg    <= rd_r;
    end
  end

  always @(posedge clk) begin
    fly_bank_reg    <= hbank_reg;
    fly_desc_at_reg <= rd_desc_at;
  end

  assign rcv_free = rst_n ? rd_n : {`ABD_CR_FREE_W{1'b0}};
  assign rcv_used = {1'b0, used_reg} + {6'd0, pend_count_reg} + {6'd0, rest_count_reg};

  // Slots read last cycle, rotated down to the first bank read
  reg [BANKS*`ABD_SLOT_W-1:0] fly_rot;
  always @(*) begin
    for (j = 0; j < BANKS; j = j + 1) begin
      fly_rot[128*j+:128] = bank_rdata[j];
    end
    if (fly_bank_reg[2]) fly_rot = {fly_rot[511:0], fly_rot[1023:512]};
    if (fly_bank_reg[1]) fly_rot = {fly_rot[255:0], fly_rot[1023:256]};
    if (fly_bank_reg[0]) fly_rot = {fly_rot[127:0], fly_rot[1023:128]};
  end
  wire [`ABD_WORD8_W-1:0] fly_slots = fly_rot;

  // The descriptor leaves a hole that the data slots behind it close
  wire [ `ABD_SLOT_W-1:0] fly_desc_slot = fly_slots[128*fly_desc_at_reg+:128];
  reg  [`ABD_WORD8_W-1:0] fly_data;
  always @(*) begin
    for (j = 0; j < DISPATCH; j = j + 1) begin
      if (fly_desc_reg && (j[2:0] >= fly_desc_at_reg)) begin
        fly_data[128*j+:128] = (j < DISPATCH - 1) ? fly_slots[128*(j+1)+:128] : {`ABD_SLOT_W{1'b0}};
      end else begin
        fly_data[128*j+:128] = fly_slots[128*j+:128];
      end
    end
  end

  // Descriptor queues
  reg [`ABD_SLOT_W-1:0] bq_mem_reg[0:DESC_DEPTH-1];
  reg [`ABD_SLOT_W-1:0] rq_mem_reg[0:DESC_DEPTH-1];
  reg bq_rd_reg;
  reg bq_wr_reg;
  reg rq_rd_reg;
  reg rq_wr_reg;
  wire bq_pop = bdesc_valid && bdesc_ready;
  wire rq_pop = rdesc_valid && rdesc_ready;

  // R descriptors ahead of each queued B descriptor. A B descriptor is only
  // offered once those have left, because a malformed R descriptor makes
  // everything behind it in the stream worthless.
  reg [1:0] bq_ahead_reg[0:DESC_DEPTH-1];
  wire [1:0] rq_left = rq_count_reg - {1'b0, rq_pop};

  always @(posedge clk) begin
    for (j = 0; j < DESC_DEPTH; j = j + 1) begin
      if (!rst_n) begin
        bq_ahead_reg[j] <= 2'd0;
      end else if (fly_b_reg && (bq_wr_reg == j[0])) begin
        bq_ahead_reg[j] <= rq_left;
      end else if (rq_pop && (bq_ahead_reg[j] != 2'd0)) begin
        bq_ahead_reg[j] <= bq_ahead_reg[j] - 2'd1;
      end
    end
  end

  assign bdesc_valid = rst_n && (bq_count_reg != 2'd0) && (bq_ahead_reg[bq_rd_reg] == 2'd0);
  assign bdesc_slot  = bq_mem_reg[bq_rd_reg];
  assign rdesc_valid = rst_n && (rq_count_reg != 2'd0);
  assign rdesc_slot  = rq_mem_reg[rq_rd_reg];

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      bq_count_reg <= 2'd0;
      bq_rd_reg    <= 1'b0;
      bq_wr_reg    <= 1'b0;
      rq_count_reg <= 2'd0;
      rq_rd_reg    <= 1'b0;
      rq_wr_reg    <= 1'b0;
    end else begin
      bq_count_reg <= bq_count_reg + {1'b0, fly_b_reg} - {1'b0, bq_pop};
      bq_rd_reg    <= bq_rd_reg ^ bq_pop;
      bq_wr_reg    <= bq_wr_reg ^ fly_b_reg;
      rq_count_reg <= rq_count_reg + {1'b0, fly_r_reg} - {1'b0, rq_pop};
      rq_rd_reg    <= rq_rd_reg ^ rq_pop;
      rq_wr_reg    <= rq_wr_reg ^ fly_r_reg;
    end
  end

  always @(posedge clk) begin
    if (fly_b_reg) begin
      bq_mem_reg[bq_wr_reg] <= fly_desc_slot;
    end
    if (fly_r_reg) begin
      rq_mem_reg[rq_wr_reg] <= fly_desc_slot;
    end
  end

  // R data queue, written and offered through rotations
  reg [`ABD_SLOT_W-1:0] dq_mem_reg[0:DATA_DEPTH-1];
  reg [3:0] dq_rd_reg;
  reg [3:0] dq_wr_reg;
  reg [`ABD_WORD8_W-1:0] push_rot;
  always @(*) begin
    push_rot = fly_data;
    if (dq_wr_reg[0]) push_rot = {push_rot[895:0], push_rot[1023:896]};
    if (dq_wr_reg[1]) push_rot = {push_rot[767:0], push_rot[1023:768]};
    if (dq_wr_reg[2]) push_rot = {push_rot[511:0], push_rot[1023:512]};
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      dq_count_reg <= 5'd0;
      dq_rd_reg    <= 4'd0;
      dq_wr_reg    <= 4'd0;
    end else begin
      dq_count_reg <= dq_count_reg + {1'b0, fly_d_n_reg} - {1'b0, data_take};
      dq_rd_reg    <= dq_rd_reg + data_take;
      dq_wr_reg    <= dq_wr_reg + fly_d_n_reg;
    end
  end

  wire [3:0] push_index[0:DATA_DEPTH-1];
  generate
    for (g = 0; g < DATA_DEPTH; g = g + 1) begin : g_push
      assign push_index[g] = g[3:0] - dq_wr_reg;

      always @(posedge clk) begin
        if (push_index[g] < fly_d_n_reg) begin
          dq_mem_reg[g] <= push_rot[128*(g%8)+:128];
        end
      end
    end
  endgenerate

  reg [DATA_DEPTH*`ABD_SLOT_W-1:0] offer_rot;
  always @(*) begin
    for (j = 0; j < DATA_DEPTH; j = j + 1) begin
      offer_rot[128*j+:128] = dq_mem_reg[j];
    end
    if (dq_rd_reg[3]) offer_rot = {offer_rot[1023:0], offer_rot[2047:1024]};
    if (dq_rd_reg[2]) offer_rot = {offer_rot[511:0], offer_rot[2047:512]};
    if (dq_rd_reg[1]) offer_rot = {offer_rot[255:0], offer_rot[2047:256]};
    if (dq_rd_reg[0]) offer_rot = {offer_rot[127:0], offer_rot[2047:128]};
  end

  assign data_count = rst_n ? ((dq_count_reg > 5'd8) ? 4'd8 : dq_count_reg[3:0]) : 4'd0;
  assign data_slots = offer_rot[`ABD_WORD8_W-1:0];

endmodule
