// AXI master-side bridge: issue with original ID, byte-lane rebuild and response return
`include "abd_defines.vh"
// AW, AR and W data slots arrive from the receive flit bus and wait in the
// request queues and the W buffer. An AW is issued once all its W data is
// in the buffer. Responses map back to their tags through per-ID lists of
// outstanding transactions and leave as one ordered response stream.
module abd_axi_master (
    input  wire                        clk,
    input  wire                        rst_n,
    // AXI4 master, write address
    output wire [   `ABD_AXI_ID_W-1:0] m_axi_awid,
    output wire [ `ABD_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [                 7:0] m_axi_awlen,
    output wire [                 2:0] m_axi_awsize,
    output wire [                 1:0] m_axi_awburst,
    output wire                        m_axi_awlock,
    output wire [                 3:0] m_axi_awcache,
    output wire [                 2:0] m_axi_awprot,
    output wire [                 3:0] m_axi_awqos,
    output wire [                 3:0] m_axi_awregion,
    output wire                        m_axi_awvalid,
    input  wire                        m_axi_awready,
    // write data
    output wire [ `ABD_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [ `ABD_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire                        m_axi_wlast,
    output wire                        m_axi_wvalid,
    input  wire                        m_axi_wready,
    // write response
    input  wire [   `ABD_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                 1:0] m_axi_bresp,
    input  wire                        m_axi_bvalid,
    output wire                        m_axi_bready,
    // read address
    output wire [   `ABD_AXI_ID_W-1:0] m_axi_arid,
    output wire [ `ABD_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [                 7:0] m_axi_arlen,
    output wire [                 2:0] m_axi_arsize,
    output wire [                 1:0] m_axi_arburst,
    output wire                        m_axi_arlock,
    output wire [                 3:0] m_axi_arcache,
    output wire [                 2:0] m_axi_arprot,
    output wire [                 3:0] m_axi_arqos,
    output wire [                 3:0] m_axi_arregion,
    output wire                        m_axi_arvalid,
    input  wire                        m_axi_arready,
    // read data
    input  wire [   `ABD_AXI_ID_W-1:0] m_axi_rid,
    input  wire [ `ABD_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                 1:0] m_axi_rresp,
    input  wire                        m_axi_rlast,
    input  wire                        m_axi_rvalid,
    output wire                        m_axi_rready,
    // link state
    input  wire                        ls_link_up,
    input  wire                        ls_flush,
    // requests and write data from rxcheck
    input  wire                        rx_flit_valid,
    input  wire [    `ABD_SLOTS_W-1:0] rx_flit_slots,
    input  wire [    `ABD_SLOTS*4-1:0] rx_flit_types,
    // response stream to packer
    output wire [                 3:0] am_rsp_count,
    output wire [    `ABD_WORD8_W-1:0] am_rsp_slots,
    output wire [ `ABD_WIDE_SLOTS-1:0] am_rsp_rdata,
    input  wire [                 3:0] pk_rsp_take,
    // AW queue, AR queue and W buffer credits
    output wire [3*`ABD_CR_FREE_W-1:0] am_rcv_free,
    output wire [     3*`ABD_CR_W-1:0] am_rcv_used
);

  localparam integer SLOT_W = `ABD_SLOT_W;
  localparam integer SLOTS = `ABD_SLOTS;
  localparam integer CNT_W = 11;
  localparam integer AWQ_W = 129;
  // low address bits inside an AW or AR slot, for the beat walk
  localparam integer ADDR_LO = 18;
  localparam integer ARQ_W = 107;
  localparam [8:0] BUF_SLOTS = `ABD_WBUF_SLOTS;

  // Flush sequence
  localparam [1:0] FL_IDLE = 2'd0;
  localparam [1:0] FL_DRAIN = 2'd1;
  localparam [1:0] FL_COUNT = 2'd2;
  localparam [1:0] FL_APPLY = 2'd3;

  integer j;

  // Packed data slots of a write burst
  function [4:0] data_slots;
    input [5:0] addr;
    input [7:0] len;
    input [2:0] size;
    input [1:0] burst;
    reg [ 6:0] beat_size;
    reg [ 6:0] offset;
    reg [15:0] total;
    begin
      beat_size = 7'd1 << size;
      offset = {1'b0, addr} & (beat_size - 1'b1);
      if (burst == `ABD_BURST_FIXED) begin
        total = ({8'd0, len} + 16'd1) * {9'd0, beat_size - offset};
      end else begin
        total = (({8'd0, len} + 16'd1) << size) - {9'd0, offset};
      end
      total = total + 16'd15;
      data_slots = total[8:4];
    end
  endfunction

  function [4:0] all_slots;
    input [4:0] data;
    input strobe;
    begin
      all_slots = data + (!strobe ? 5'd0 : (data > 5'd8) ? 5'd2 : 5'd1);
    end
  endfunction

  function [8:0] ring_sub;
    input [8:0] base;
    input [CNT_W-1:0] step;
    reg [CNT_W-1:0] diff;
    begin
      diff = {2'd0, base} - step;
      ring_sub = diff[CNT_W-1] ? diff[8:0] + BUF_SLOTS : diff[8:0];
    end
  endfunction

  reg [             1:0] flush_state_reg;

  // Stage 1: flit from rxcheck
  reg                    in_valid_reg;
  reg [`ABD_SLOTS_W-1:0] in_slots_reg;
  reg [     SLOTS*4-1:0] in_types_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= rx_flit_valid && (flush_state_reg == FL_IDLE);
    end
  end

  always @(posedge clk) begin
    if (rx_flit_valid) begin
      in_slots_reg <= rx_flit_slots;
      in_types_reg <= rx_flit_types;
    end
  end

  // Stage 2: requests to their queues, W data slots to their buffer banks.
  // wr_pos_reg is already final here, because flits come two cycles apart.
  reg [       8:0] wr_pos_reg;
  reg [SLOT_W-1:0] aw_slot    [      0:1];
  reg [SLOT_W-1:0] ar_slot    [      0:1];
  reg [       1:0] aw_found;
  reg [       1:0] ar_found;
  reg [       3:0] w_before   [0:SLOTS-1];
  reg [       3:0] w_total;

  always @(*) begin
    aw_slot[0] = {SLOT_W{1'b0}};
    aw_slot[1] = {SLOT_W{1'b0}};
    ar_slot[0] = {SLOT_W{1'b0}};
    ar_slot[1] = {SLOT_W{1'b0}};
    aw_found   = 2'd0;
    ar_found   = 2'd0;
    w_total    = 4'd0;
    for (j = 0; j < SLOTS; j = j + 1) begin
      w_before[j] = w_total;
      if (in_types_reg[4*j+:4] == `ABD_SC_WDATA) begin
        w_total = w_total + 1'b1;
      end
      if (in_types_reg[4*j+:4] == `ABD_SC_AW) begin
        if (!aw_found[0]) begin
          aw_slot[0]  = in_slots_reg[SLOT_W*j+:SLOT_W];
          aw_found[0] = 1'b1;
        end else if (!aw_found[1]) begin
          aw_slot[1]  = in_slots_reg[SLOT_W*j+:SLOT_W];
          aw_found[1] = 1'b1;
        end
      end
      if (in_types_reg[4*j+:4] == `ABD_SC_AR) begin
        if (!ar_found[0]) begin
          ar_slot[0]  = in_slots_reg[SLOT_W*j+:SLOT_W];
          ar_found[0] = 1'b1;
        end else if (!ar_found[1]) begin
          ar_slot[1]  = in_slots_reg[SLOT_W*j+:SLOT_W];
          ar_found[1] = 1'b1;
        end
      end
    end
  end

  // W data slots are compacted in four shift steps, smallest first, and then
  // rotated onto their banks. Slot j moves down by the number of other slots
  // before it, and taking that distance bit by bit never lets two W slots
  // meet in one place.
  localparam integer STEPS = 4;
  wire [SLOTS*SLOT_W-1:0] pack_data[0:STEPS];
  wire [     SLOTS*4-1:0] pack_gap [0:STEPS];
  wire [       SLOTS-1:0] pack_live[0:STEPS];

  genvar stage;
  genvar place;
  generate
    for (place = 0; place < SLOTS; place = place + 1) begin : gen_pack_in
      assign pack_gap[0][4*place+:4] = place[3:0] - w_before[place];
      assign pack_live[0][place] = (in_types_reg[4*place+:4] == `ABD_SC_WDATA);
    end
    assign pack_data[0] = in_slots_reg;

    for (stage = 0; stage < STEPS; stage = stage + 1) begin : gen_pack_stage
      for (place = 0; place < SLOTS; place = place + 1) begin : gen_place
        wire stay = pack_live[stage][place] && !pack_gap[stage][4*place+stage];
        wire from_above;

        if (place + (1 << stage) < SLOTS) begin : gen_above
          localparam integer ABOVE = place + (1 << stage);
          assign from_above = pack_live[stage][ABOVE] && pack_gap[stage][4*ABOVE+stage];
          assign pack_data[stage+1][SLOT_W*place+:SLOT_W] = from_above ?
              pack_data[stage][SLOT_W*ABOVE+:SLOT_W] : pack_data[stage][SLOT_W*place+:SLOT_W];
          assign pack_gap[stage+1][4*place+:4] = from_above ?
              pack_gap[stage][4*ABOVE+:4] : pack_gap[stage][4*place+:4];
        end else begin : gen_top
          assign from_above = 1'b0;
          assign pack_data[stage+1][SLOT_W*place+:SLOT_W] = pack_data[stage][SLOT_W*place+:SLOT_W];
          assign pack_gap[stage+1][4*place+:4] = pack_gap[stage][4*place+:4];
        end
        assign pack_live[stage+1][place] = from_above || stay;
      end
    end
  endgenerate

  wire [16*SLOT_W-1:0] w_packed = {{SLOT_W{1'b0}}, pack_data[STEPS]};
  wire [32*SLOT_W-1:0] w_rotated = {w_packed, w_packed} << {wr_pos_reg[3:0], 7'd0};
  wire [16*SLOT_W-1:0] w_banked = w_rotated[32*SLOT_W-1:16*SLOT_W];
  wire [16*SLOT_W-1:0] unused_rotated = w_rotated[16*SLOT_W-1:0];
  wire [SLOTS*4-1:0] unused_pack_gap = pack_gap[STEPS];
  wire [SLOTS-1:0] unused_pack_live = pack_live[STEPS];

  // Claims on the W data stream
  reg [CNT_W-1:0] claim_reg;
  wire [4:0] aw0_data = data_slots(
      aw_slot[0][ADDR_LO+5:ADDR_LO],
      aw_slot[0][`ABD_CS_LEN],
      aw_slot[0][`ABD_CS_SIZE],
      aw_slot[0][`ABD_CS_BURST]
  );
  wire [4:0] aw1_data = data_slots(
      aw_slot[1][ADDR_LO+5:ADDR_LO],
      aw_slot[1][`ABD_CS_LEN],
      aw_slot[1][`ABD_CS_SIZE],
      aw_slot[1][`ABD_CS_BURST]
  );
  wire [CNT_W-1:0] aw0_end = claim_reg + {6'd0, all_slots(aw0_data, aw_slot[0][`ABD_CS_STRB])};
  wire [CNT_W-1:0] aw1_end = aw0_end + {6'd0, all_slots(aw1_data, aw_slot[1][`ABD_CS_STRB])};
  wire aw_push0 = in_valid_reg && aw_found[0];
  wire aw_push1 = in_valid_reg && aw_found[1];
  wire ar_push0 = in_valid_reg && ar_found[0];
  wire ar_push1 = in_valid_reg && ar_found[1];

  // Stage 3: W data into the buffer
  reg wr_valid_reg;
  reg [3:0] wr_count_reg;
  reg [16*SLOT_W-1:0] wr_slots_reg;
  reg [CNT_W-1:0] written_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_valid_reg <= 1'b0;
      wr_count_reg <= 4'd0;
    end else begin
      wr_valid_reg <= in_valid_reg && (w_total != 4'd0);
      wr_count_reg <= w_total;
    end
  end

  always @(posedge clk) begin
    if (in_valid_reg) begin
      wr_slots_reg <= w_banked;
    end
  end

  // Queues
  wire             awq_valid;
  wire [AWQ_W-1:0] awq_data;
  wire [CNT_W-1:0] awq_end;
  wire             awq_old;
  wire [      5:0] awq_count;
  wire [      5:0] awq_done;
  wire [CNT_W-1:0] awq_done_end;
  wire             awq_pop;
  wire             arq_valid;
  wire [ARQ_W-1:0] arq_data;
  wire             arq_old;
  wire [      5:0] arq_count;
  wire             arq_pop;
  wire [CNT_W-1:0] unused_arq_end;
  wire [      5:0] unused_arq_done;
  wire [CNT_W-1:0] unused_arq_done_end;
  reg  [      1:0] drain_reg;
  reg  [      5:0] keep_reg;
  reg  [CNT_W-1:0] keep_end_reg;
  wire             queue_mark = (flush_state_reg == FL_COUNT);
  wire             queue_cut = (flush_state_reg == FL_APPLY);

  abd_axi_master_reqq #(
      .WIDTH(AWQ_W),
      .DEPTH(`ABD_AWQ_DEPTH),
      .AW   (5),
      .CNT_W(CNT_W)
  ) u_awq (
      .clk           (clk),
      .rst_n         (rst_n),
      .push0         (aw_push0),
      .push0_data    ({aw0_data, aw_slot[0][SLOT_W-1:4]}),
      .push0_end     (aw0_end),
      .push1         (aw_push1),
      .push1_data    ({aw1_data, aw_slot[1][SLOT_W-1:4]}),
      .push1_end     (aw1_end),
      .pop           (awq_pop),
      .head_valid    (awq_valid),
      .head_data     (awq_data),
      .head_end      (awq_end),
      .head_old      (awq_old),
      .count         (awq_count),
      .mark_old      (queue_mark),
      .written       (written_reg),
      .complete_count(awq_done),
      .complete_end  (awq_done_end),
      .truncate      (queue_cut),
      .truncate_keep (keep_reg)
  );

  abd_axi_master_reqq #(
      .WIDTH(ARQ_W),
      .DEPTH(`ABD_ARQ_DEPTH),
      .AW   (5),
      .CNT_W(CNT_W),
      .ENDS (0)
  ) u_arq (
      .clk           (clk),
      .rst_n         (rst_n),
      .push0         (ar_push0),
      .push0_data    (ar_slot[0][ARQ_W+3:4]),
      .push0_end     ({CNT_W{1'b0}}),
      .push1         (ar_push1),
      .push1_data    (ar_slot[1][ARQ_W+3:4]),
      .push1_end     ({CNT_W{1'b0}}),
      .pop           (arq_pop),
      .head_valid    (arq_valid),
      .head_data     (arq_data),
      .head_end      (unused_arq_end),
      .head_old      (arq_old),
      .count         (arq_count),
      .mark_old      (queue_mark),
      .written       ({CNT_W{1'b0}}),
      .complete_count(unused_arq_done),
      .complete_end  (unused_arq_done_end),
      .truncate      (1'b0),
      .truncate_keep (6'd0)
  );

  // Flush: keep the AWs whose data is complete, drop the rest with their slots
  reg  [CNT_W-1:0] issued_end_reg;
  wire [CNT_W-1:0] cut_end = (keep_reg != 6'd0) ? keep_end_reg : issued_end_reg;
  wire [CNT_W-1:0] cut_slots = written_reg - cut_end;

  always @(posedge clk) begin
    if (!rst_n) begin
      flush_state_reg <= FL_IDLE;
      drain_reg       <= 2'd0;
      keep_reg        <= 6'd0;
      keep_end_reg    <= {CNT_W{1'b0}};
    end else if (ls_flush) begin
      flush_state_reg <= FL_DRAIN;
      drain_reg       <= 2'd3;
    end else begin
      case (flush_state_reg)
        FL_DRAIN: begin
          drain_reg <= drain_reg - 1'b1;
          if (drain_reg == 2'd1) begin
            flush_state_reg <= FL_COUNT;
          end
        end
        FL_COUNT: begin
          keep_reg        <= awq_done;
          keep_end_reg    <= awq_done_end;
          flush_state_reg <= FL_APPLY;
        end
        FL_APPLY: flush_state_reg <= FL_IDLE;
        default:  flush_state_reg <= FL_IDLE;
      endcase
    end
  end

  // W stream pointers
  always @(posedge clk) begin
    if (!rst_n) begin
      claim_reg   <= {CNT_W{1'b0}};
      written_reg <= {CNT_W{1'b0}};
      wr_pos_reg  <= 9'd0;
    end else if (queue_cut) begin
      claim_reg   <= cut_end;
      written_reg <= cut_end;
      wr_pos_reg  <= ring_sub(wr_pos_reg, cut_slots);
    end else begin
      if (aw_push1) begin
        claim_reg <= aw1_end;
      end else if (aw_push0) begin
        claim_reg <= aw0_end;
      end
      if (wr_valid_reg) begin
        written_reg <= written_reg + {7'd0, wr_count_reg};
        wr_pos_reg  <= ring_add(wr_pos_reg, wr_count_reg);
      end
    end
  end

  function [8:0] ring_add;
    input [8:0] base;
    input [3:0] step;
    reg [9:0] sum;
    begin
      sum = {1'b0, base} + {6'd0, step};
      ring_add = (sum >= {1'b0, BUF_SLOTS}) ? sum[8:0] - BUF_SLOTS : sum[8:0];
    end
  endfunction

  // W buffer
  wire                      buf_rd_en;
  wire [               8:0] buf_rd_base;
  wire [               4:0] buf_rd_count;
  wire [16*`ABD_SLOT_W-1:0] buf_rd_slots;
  wire [               4:0] buf_free;

  abd_axi_master_wbuf #(
      .ROWS(`ABD_WBUF_SLOTS / 16)
  ) u_wbuf (
      .clk     (clk),
      .wr_en   (wr_valid_reg),
      .wr_base (wr_pos_reg),
      .wr_count(wr_count_reg),
      .wr_slots(wr_slots_reg),
      .rd_en   (buf_rd_en),
      .rd_base (buf_rd_base),
      .rd_count(buf_rd_count),
      .rd_slots(buf_rd_slots)
  );

  // AW issue
  wire [SLOT_W-1:4] aw_head = awq_data[SLOT_W-5:0];
  wire [4:0] aw_head_data = awq_data[AWQ_W-1:AWQ_W-5];
  wire [CNT_W-1:0] aw_behind = written_reg - awq_end;
  wire flushing = ls_flush || (flush_state_reg != FL_IDLE);
  wire job_ready;
  wire wpool_ready;
  wire [5:0] unused_wpool_index;
  reg awvalid_reg;
  wire aw_free = !awvalid_reg || m_axi_awready;
  wire                  aw_issue = !flushing && awq_valid && !aw_behind[CNT_W-1] && job_ready &&
      wpool_ready && aw_free;
  reg [110:10] aw_out_reg;

  assign awq_pop = aw_issue;

  always @(posedge clk) begin
    if (!rst_n) begin
      awvalid_reg    <= 1'b0;
      issued_end_reg <= {CNT_W{1'b0}};
    end else begin
      if (aw_issue) begin
        awvalid_reg    <= 1'b1;
        issued_end_reg <= awq_end;
      end else if (m_axi_awready) begin
        awvalid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (aw_issue) begin
      aw_out_reg <= aw_head[110:10];
    end
  end

  // AR issue
  wire [ARQ_W+3:4] ar_head = arq_data;
  wire             rpool_ready;
  wire [      5:0] rpool_index;
  reg              arvalid_reg;
  wire             ar_free = !arvalid_reg || m_axi_arready;
  wire             ar_issue = !flushing && arq_valid && rpool_ready && ar_free;
  reg  [   110:10] ar_out_reg;

  assign arq_pop = ar_issue;

  always @(posedge clk) begin
    if (!rst_n) begin
      arvalid_reg <= 1'b0;
    end else if (ar_issue) begin
      arvalid_reg <= 1'b1;
    end else if (m_axi_arready) begin
      arvalid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (ar_issue) begin
      ar_out_reg <= ar_head[110:10];
    end
  end

  // W data
  abd_axi_master_w #(
      .BUF_SLOTS(`ABD_WBUF_SLOTS),
      .CNT_W    (CNT_W)
  ) u_w (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (ls_flush),
      .job_valid     (aw_issue),
      .job_ready     (job_ready),
      .job_addr      (aw_head[ADDR_LO+11:ADDR_LO]),
      .job_len       (aw_head[`ABD_CS_LEN]),
      .job_size      (aw_head[`ABD_CS_SIZE]),
      .job_burst     (aw_head[`ABD_CS_BURST]),
      .job_data_slots(aw_head_data),
      .job_strobe    (aw_head[`ABD_CS_STRB]),
      .job_first     (aw_head[`ABD_CS_FIRST]),
      .job_last      (aw_head[`ABD_CS_LAST]),
      .written       (written_reg),
      .buf_busy      (wr_valid_reg),
      .buf_rd_en     (buf_rd_en),
      .buf_rd_base   (buf_rd_base),
      .buf_rd_count  (buf_rd_count),
      .buf_rd_slots  (buf_rd_slots),
      .buf_free      (buf_free),
      .flushing      (flushing),
      .cut           (queue_cut),
      .cut_end       (cut_end),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready)
  );

  // Write responses
  wire                  b_valid;
  wire [           9:0] b_head;
  wire                  b_take;
  wire                  b_in_ready;
  wire [           1:0] unused_b_count;
  wire                  whit;
  wire [           5:0] whit_index;
  wire [`ABD_TAG_W-1:0] whit_tag;
  wire                  whit_drop;
  wire [           6:0] unused_wpool_used;
  wire                  rsp_b_ready;

  abd_fifo #(
      .WIDTH(10),
      .DEPTH(2),
      .AW   (1)
  ) u_bq (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (1'b0),
      .s_valid(m_axi_bvalid),
      .s_ready(b_in_ready),
      .s_data ({m_axi_bid, m_axi_bresp}),
      .m_valid(b_valid),
      .m_ready(b_take),
      .m_data (b_head),
      .count  (unused_b_count)
  );

  wire b_keep = whit && !whit_drop;
  assign b_take = b_valid && (!b_keep || rsp_b_ready);

  abd_axi_master_idq #(
      .ENTRIES(`ABD_TAGS),
      .IDX_W  (6),
      .ID_W   (`ABD_AXI_ID_W),
      .TAG_W  (`ABD_TAG_W)
  ) u_wpool (
      .clk         (clk),
      .rst_n       (rst_n),
      .alloc_valid (aw_issue),
      .alloc_id    (aw_head[`ABD_CS_ID]),
      .alloc_tag   (aw_head[`ABD_CS_TAG]),
      .alloc_drop  (awq_old),
      .alloc_ready (wpool_ready),
      .alloc_index (unused_wpool_index),
      .lookup_id   (b_head[9:2]),
      .lookup_hit  (whit),
      .lookup_index(whit_index),
      .lookup_tag  (whit_tag),
      .lookup_drop (whit_drop),
      .retire_valid(b_take && whit),
      .retire_index(whit_index),
      .mark_drop   (ls_flush),
      .used        (unused_wpool_used)
  );

  // Read data
  localparam integer RQ_W = `ABD_AXI_ID_W + `ABD_AXI_DATA_W + 3;
  wire                  r_valid;
  wire [      RQ_W-1:0] r_head;
  wire                  r_take;
  wire                  r_in_ready;
  wire [           1:0] unused_r_count;
  wire                  rhit;
  wire [           5:0] rhit_index;
  wire [`ABD_TAG_W-1:0] rhit_tag;
  wire                  rhit_drop;
  wire                  r_retire;
  wire [           5:0] r_retire_index;
  wire [           6:0] unused_rpool_used;

  abd_fifo #(
      .WIDTH(RQ_W),
      .DEPTH(2),
      .AW   (1)
  ) u_rq (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (1'b0),
      .s_valid(m_axi_rvalid),
      .s_ready(r_in_ready),
      .s_data ({m_axi_rid, m_axi_rresp, m_axi_rlast, m_axi_rdata}),
      .m_valid(r_valid),
      .m_ready(r_take),
      .m_data (r_head),
      .count  (unused_r_count)
  );

  abd_axi_master_idq #(
      .ENTRIES(`ABD_TAGS),
      .IDX_W  (6),
      .ID_W   (`ABD_AXI_ID_W),
      .TAG_W  (`ABD_TAG_W)
  ) u_rpool (
      .clk         (clk),
      .rst_n       (rst_n),
      .alloc_valid (ar_issue),
      .alloc_id    (ar_head[`ABD_CS_ID]),
      .alloc_tag   (ar_head[`ABD_CS_TAG]),
      .alloc_drop  (arq_old),
      .alloc_ready (rpool_ready),
      .alloc_index (rpool_index),
      .lookup_id   (r_head[RQ_W-1-:`ABD_AXI_ID_W]),
      .lookup_hit  (rhit),
      .lookup_index(rhit_index),
      .lookup_tag  (rhit_tag),
      .lookup_drop (rhit_drop),
      .retire_valid(r_retire),
      .retire_index(r_retire_index),
      .mark_drop   (ls_flush),
      .used        (unused_rpool_used)
  );

  // Response stream
  wire [              5:0] rsp_data_used;
  wire [              3:0] rsp_desc_used;
  wire                     rb_valid;
  wire [   `ABD_TAG_W-1:0] rb_tag;
  wire [              1:0] rb_resp;
  wire                     rb_last;
  wire [              2:0] rb_count;
  wire [5*`ABD_SLOT_W-1:0] rb_slots;

  abd_axi_master_r u_r (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (ls_flush),
      .alloc_valid  (ar_issue),
      .alloc_index  (rpool_index),
      .alloc_addr   (ar_head[ADDR_LO+11:ADDR_LO]),
      .alloc_len    (ar_head[`ABD_CS_LEN]),
      .alloc_size   (ar_head[`ABD_CS_SIZE]),
      .alloc_burst  (ar_head[`ABD_CS_BURST]),
      .beat_valid   (r_valid),
      .beat_take    (r_take),
      .beat_data    (r_head[`ABD_AXI_DATA_W-1:0]),
      .beat_resp    (r_head[`ABD_AXI_DATA_W+2:`ABD_AXI_DATA_W+1]),
      .beat_last    (r_head[`ABD_AXI_DATA_W]),
      .lookup_hit   (rhit),
      .lookup_index (rhit_index),
      .lookup_tag   (rhit_tag),
      .lookup_drop  (rhit_drop),
      .retire_valid (r_retire),
      .retire_index (r_retire_index),
      .rsp_data_used(rsp_data_used),
      .rsp_desc_used(rsp_desc_used),
      .out_valid    (rb_valid),
      .out_tag      (rb_tag),
      .out_resp     (rb_resp),
      .out_last     (rb_last),
      .out_count    (rb_count),
      .out_slots    (rb_slots)
  );

  abd_axi_master_rsp u_rsp (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (ls_flush),
      .r_valid     (rb_valid),
      .r_tag       (rb_tag),
      .r_resp      (rb_resp),
      .r_last      (rb_last),
      .r_count     (rb_count),
      .r_slots     (rb_slots),
      .b_valid     (b_valid && b_keep),
      .b_ready     (rsp_b_ready),
      .b_tag       (whit_tag),
      .b_resp      (b_head[1:0]),
      .data_used   (rsp_data_used),
      .desc_used   (rsp_desc_used),
      .am_rsp_count(am_rsp_count),
      .am_rsp_slots(am_rsp_slots),
      .am_rsp_rdata(am_rsp_rdata),
      .pk_rsp_take (pk_rsp_take)
  );

  // Credits: units freed this cycle and units held
  reg  [      9:0] free_pend_reg;
  reg  [CNT_W-1:0] freed_reg;
  wire [      9:0] free_total = free_pend_reg + {5'd0, buf_free};
  wire [      3:0] free_now = (free_total > 10'd15) ? 4'd15 : free_total[3:0];
  wire [      9:0] data_used = written_reg[9:0] - freed_reg[9:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      free_pend_reg <= 10'd0;
      freed_reg     <= {CNT_W{1'b0}};
    end else begin
      free_pend_reg <= free_total - {6'd0, free_now};
      freed_reg     <= freed_reg + {7'd0, free_now};
    end
  end

  assign am_rcv_free    = {free_now, 3'd0, arq_pop, 3'd0, awq_pop};
  assign am_rcv_used    = {data_used, 4'd0, arq_count, 4'd0, awq_count};

  // AXI outputs
  assign m_axi_awid     = aw_out_reg[`ABD_CS_ID];
  assign m_axi_awaddr   = aw_out_reg[`ABD_CS_ADDR];
  assign m_axi_awlen    = aw_out_reg[`ABD_CS_LEN];
  assign m_axi_awsize   = aw_out_reg[`ABD_CS_SIZE];
  assign m_axi_awburst  = aw_out_reg[`ABD_CS_BURST];
  assign m_axi_awlock   = aw_out_reg[`ABD_CS_LOCK];
  assign m_axi_awcache  = aw_out_reg[`ABD_CS_CACHE];
  assign m_axi_awprot   = aw_out_reg[`ABD_CS_PROT];
  assign m_axi_awqos    = aw_out_reg[`ABD_CS_QOS];
  assign m_axi_awregion = aw_out_reg[`ABD_CS_REGION];
  assign m_axi_awvalid  = awvalid_reg && rst_n;
  assign m_axi_bready   = b_in_ready && rst_n;
  assign m_axi_arid     = ar_out_reg[`ABD_CS_ID];
  assign m_axi_araddr   = ar_out_reg[`ABD_CS_ADDR];
  assign m_axi_arlen    = ar_out_reg[`ABD_CS_LEN];
  assign m_axi_arsize   = ar_out_reg[`ABD_CS_SIZE];
  assign m_axi_arburst  = ar_out_reg[`ABD_CS_BURST];
  assign m_axi_arlock   = ar_out_reg[`ABD_CS_LOCK];
  assign m_axi_arcache  = ar_out_reg[`ABD_CS_CACHE];
  assign m_axi_arprot   = ar_out_reg[`ABD_CS_PROT];
  assign m_axi_arqos    = ar_out_reg[`ABD_CS_QOS];
  assign m_axi_arregion = ar_out_reg[`ABD_CS_REGION];
  assign m_axi_arvalid  = arvalid_reg && rst_n;
  assign m_axi_rready   = r_in_ready && rst_n;

  wire unused_link_up = ls_link_up;

endmodule
