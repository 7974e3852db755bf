// Response staging buffer of the slave-side bridge.
// Response slots (B descriptors, R descriptors and R data) of every accepted
// flit are compacted and written in arrival order into a 320-slot ring of 16
// register-file banks, so a whole flit lands in one cycle. The head of the
// ring is split, still in order, into a small descriptor queue and a small R
// data queue. A slot's credit is returned when it leaves the ring.
`include "abd_defines.vh"
module abd_axi_slave_stage (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      flush,
    // accepted flits
    input  wire                      rx_flit_valid,
    input  wire [  `ABD_SLOTS_W-1:0] rx_flit_slots,
    input  wire [  `ABD_SLOTS*4-1:0] rx_flit_types,
    // descriptor slots
    output wire                      desc_valid,
    output wire [   `ABD_SLOT_W-1:0] desc_slot,
    output wire                      desc_is_r,
    input  wire                      desc_ready,
    // R data slots
    output wire [               2:0] data_count,
    output wire [  `ABD_WORD4_W-1:0] data_slots,
    input  wire [               2:0] data_take,
    // credits
    output wire [`ABD_CR_FREE_W-1:0] rcv_free,
    output wire [     `ABD_CR_W-1:0] rcv_used
);

  localparam integer BANKS = 16;
  localparam integer ROWS = 20;
  localparam integer ROW_AW = 5;
  localparam integer DISPATCH = 4;
  localparam integer DESC_DEPTH = 4;
  localparam integer DATA_DEPTH = 8;
  localparam [1:0] KIND_B = 2'd0;
  localparam [1:0] KIND_R = 2'd1;
  localparam [1:0] KIND_D = 2'd2;
  localparam integer LAST_ROW_INDEX = ROWS - 1;
  localparam [ROW_AW-1:0] LAST_ROW = LAST_ROW_INDEX[ROW_AW-1:0];

  integer i;
  integer j;

  // Ring pointers
  reg [ROW_AW-1:0] wrow_reg;
  reg [3:0] wbank_reg;
  reg [ROW_AW-1:0] hrow_reg;
  reg [3:0] hbank_reg;
  reg [8:0] used_reg;
  wire [ROW_AW-1:0] wrow_inc = (wrow_reg == LAST_ROW) ? {ROW_AW{1'b0}} : wrow_reg + 1'b1;
  wire [ROW_AW-1:0] hrow_inc = (hrow_reg == LAST_ROW) ? {ROW_AW{1'b0}} : hrow_reg + 1'b1;

  // Arrival: compact the response slots of the flit
  reg [`ABD_SLOTS-1:0] is_resp;
  reg [1:0] in_kind[0:`ABD_SLOTS-1];
  reg [3:0] in_pos[0:`ABD_SLOTS-1];
  reg [3:0] in_count;
  always @(*) begin
    in_count = 4'd0;
    for (i = 0; i < `ABD_SLOTS; i = i + 1) begin
      in_pos[i]  = in_count;
      is_resp[i] = 1'b0;
      in_kind[i] = KIND_D;
      case (rx_flit_types[4*i+:4])
        `ABD_SC_BDESC: begin
          is_resp[i] = rx_flit_valid && !flush;
          in_kind[i] = KIND_B;
        end
        `ABD_SC_RDESC: begin
          is_resp[i] = rx_flit_valid && !flush;
          in_kind[i] = KIND_R;
        end
        `ABD_SC_RDATA: begin
          is_resp[i] = rx_flit_valid && !flush;
          in_kind[i] = KIND_D;
        end
        default: begin
          is_resp[i] = 1'b0;
        end
      endcase
      in_count = in_count + {3'd0, is_resp[i]};
    end
  end

  reg [BANKS-1:0] bank_we;
  reg [`ABD_SLOT_W-1:0] bank_wdata[0:BANKS-1];
  reg [1:0] bank_wkind[0:BANKS-1];
  always @(*) begin
    for (j = 0; j < BANKS; j = j + 1) begin
      bank_we[j]    = 1'b0;
      bank_wdata[j] = {`ABD_SLOT_W{1'b0}};
      bank_wkind[j] = KIND_D;
      for (i = 0; i < `ABD_SLOTS; i = i + 1) begin
        if (is_resp[i] && ((wbank_reg + in_pos[i]) == j[3:0])) begin
          bank_we[j]    = 1'b1;
          bank_wdata[j] = rx_flit_slots[128*i+:128];
          bank_wkind[j] = in_kind[i];
        end
      end
    end
  end

  // Kind of every stored slot, kept in flops so dispatch can plan ahead
  reg [1:0] kind_reg[0:BANKS-1][0:ROWS-1];

  // Dispatch: the next slots that fit in the two queues
  reg [2:0] desc_count_reg;
  reg [3:0] data_count_reg;
  reg [DISPATCH-1:0] fly_desc_reg;
  reg [2:0] fly_n_reg;
  reg [3:0] fly_bank_reg;
  reg [DISPATCH-1:0] fly_is_r_reg;
  reg [2:0] fly_desc_n_reg;
  reg [2:0] fly_data_n_reg;
  wire [3:0] desc_space = DESC_DEPTH[3:0] - {1'b0, desc_count_reg} - {1'b0, fly_desc_n_reg};
  wire [4:0] data_space = DATA_DEPTH[4:0] - {1'b0, data_count_reg} - {2'b0, fly_data_n_reg};

  reg [3:0] head_bank[0:DISPATCH-1];
  reg [ROW_AW-1:0] head_row[0:DISPATCH-1];
  reg [1:0] head_kind[0:DISPATCH-1];
  reg [2:0] rd_n;
  reg [2:0] rd_desc_n;
  reg [2:0] rd_data_n;
  reg [DISPATCH-1:0] rd_is_desc;
  reg [DISPATCH-1:0] rd_is_r;
  reg fits;
  always @(*) begin
    rd_n       = 3'd0;
    rd_desc_n  = 3'd0;
    rd_data_n  = 3'd0;
    rd_is_desc = {DISPATCH{1'b0}};
    rd_is_r    = {DISPATCH{1'b0}};
    fits       = !flush;
    for (j = 0; j < DISPATCH; j = j + 1) begin
      head_bank[j] = hbank_reg + j[3:0];
      head_row[j]  = (head_bank[j] < hbank_reg) ? hrow_inc : hrow_reg;
      head_kind[j] = kind_reg[head_bank[j]][head_row[j]];
      if (used_reg <= j[8:0]) begin
        fits = 1'b0;
      end
      if (head_kind[j] == KIND_D) begin
        if ({2'd0, rd_data_n} + 5'd1 > data_space) begin
          fits = 1'b0;
        end
      end else begin
        if ({1'b0, rd_desc_n} + 4'd1 > desc_space) begin
          fits = 1'b0;
        end
      end
      if (fits) begin
        rd_n = rd_n + 3'd1;
        rd_is_desc[j] = (head_kind[j] != KIND_D);
        rd_is_r[j] = (head_kind[j] == KIND_R);
        if (head_kind[j] == KIND_D) begin
          rd_data_n = rd_data_n + 3'd1;
        end else begin
          rd_desc_n = rd_desc_n + 3'd1;
        end
      end
    end
  end

  reg [ BANKS-1:0] bank_re;
  reg [ROW_AW-1:0] bank_raddr[0:BANKS-1];
  always @(*) begin
    for (j = 0; j < BANKS; j = j + 1) begin
      bank_re[j]    = 1'b0;
      bank_raddr[j] = hrow_reg;
      for (i = 0; i < DISPATCH; i = i + 1) begin
        if ((i < rd_n) && (head_bank[i] == j[3:0])) begin
          bank_re[j]    = 1'b1;
          bank_raddr[j] = head_row[i];
        end
      end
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
  wire [4:0] wbank_sum = {1'b0, wbank_reg} + {1'b0, in_count};
  wire [4:0] hbank_sum = {1'b0, hbank_reg} + {2'b0, rd_n};
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      wrow_reg       <= {ROW_AW{1'b0}};
      wbank_reg      <= 4'd0;
      hrow_reg       <= {ROW_AW{1'b0}};
      hbank_reg      <= 4'd0;
      used_reg       <= 9'd0;
      fly_n_reg      <= 3'd0;
      fly_desc_n_reg <= 3'd0;
      fly_data_n_reg <= 3'd0;
    end else begin
      wbank_reg <= wbank_sum[3:0];
      if (wbank_sum[4]) begin
        wrow_reg <= wrow_inc;
      end
      hbank_reg <= hbank_sum[3:0];
      if (hbank_sum[4]) begin
        hrow_reg <= hrow_inc;
      end
      used_reg       <= used_reg + {5'd0, in_count} - {6'd0, rd_n};
      fly_n_reg      <= rd_n;
      fly_desc_n_reg <= rd_desc_n;
      fly_data_n_reg <= rd_data_n;
    end
  end

  always @(posedge clk) begin
    fly_bank_reg <= hbank_reg;
    fly_desc_reg <= rd_is_desc;
    fly_is_r_reg <= rd_is_r;
  end

  assign rcv_free = rst_n ? {1'b0, rd_n} : {`ABD_CR_FREE_W{1'b0}};
  assign rcv_used = {1'b0, used_reg};

  // Slots read last cycle, split into the two queues in order
  reg [`ABD_SLOT_W-1:0] fly_slot[0:DISPATCH-1];
  reg [2:0] fly_desc_pos[0:DISPATCH-1];
  reg [2:0] fly_data_pos[0:DISPATCH-1];
  reg [2:0] desc_acc;
  reg [2:0] data_acc;
  always @(*) begin
    desc_acc = 3'd0;
    data_acc = 3'd0;
    for (j = 0; j < DISPATCH; j = j + 1) begin
      fly_slot[j]     = bank_rdata[fly_bank_reg+j[3:0]];
      fly_desc_pos[j] = desc_acc;
      fly_data_pos[j] = data_acc;
      if (j < fly_n_reg) begin
        if (fly_desc_reg[j]) begin
          desc_acc = desc_acc + 3'd1;
        end else begin
          data_acc = data_acc + 3'd1;
        end
      end
    end
  end

  // Descriptor queue
  reg  [`ABD_SLOT_W-1:0] desc_mem_reg                        [0:DESC_DEPTH-1];
  reg  [ DESC_DEPTH-1:0] desc_r_reg;
  reg  [            1:0] desc_rd_reg;
  reg  [            1:0] desc_wr_reg;
  wire                   desc_pop = desc_valid && desc_ready;

  assign desc_valid = rst_n && (desc_count_reg != 3'd0);
  assign desc_slot  = desc_mem_reg[desc_rd_reg];
  assign desc_is_r  = desc_r_reg[desc_rd_reg];

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      desc_count_reg <= 3'd0;
      desc_rd_reg    <= 2'd0;
      desc_wr_reg    <= 2'd0;
    end else begin
      desc_count_reg <= desc_count_reg + fly_desc_n_reg - {2'd0, desc_pop};
      desc_rd_reg    <= desc_rd_reg + {1'b0, desc_pop};
      desc_wr_reg    <= desc_wr_reg + fly_desc_n_reg[1:0];
    end
  end

  always @(posedge clk) begin
    for (j = 0; j < DISPATCH; j = j + 1) begin
      if ((j < fly_n_reg) && fly_desc_reg[j]) begin
        desc_mem_reg[desc_wr_reg+fly_desc_pos[j][1:0]] <= fly_slot[j];
        desc_r_reg[desc_wr_reg+fly_desc_pos[j][1:0]]   <= fly_is_r_reg[j];
      end
    end
  end

  // R data queue
  reg [`ABD_SLOT_W-1:0] data_mem_reg[0:DATA_DEPTH-1];
  reg [2:0] data_rd_reg;
  reg [2:0] data_wr_reg;
  wire [2:0] data_offer = (data_count_reg > 4'd4) ? 3'd4 : data_count_reg[2:0];

  assign data_count = rst_n ? data_offer : 3'd0;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_data_offer
      assign data_slots[128*g+:128] = data_mem_reg[data_rd_reg+g[2:0]];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      data_count_reg <= 4'd0;
      data_rd_reg    <= 3'd0;
      data_wr_reg    <= 3'd0;
    end else begin
      data_count_reg <= data_count_reg + {1'b0, fly_data_n_reg} - {1'b0, data_take};
      data_rd_reg    <= data_rd_reg + data_take;
      data_wr_reg    <= data_wr_reg + fly_data_n_reg;
    end
  end

  always @(posedge clk) begin
    for (j = 0; j < DISPATCH; j = j + 1) begin
      if ((j < fly_n_reg) && !fly_desc_reg[j]) begin
        data_mem_reg[data_wr_reg+fly_data_pos[j]] <= fly_slot[j];
      end
    end
  end

endmodule
