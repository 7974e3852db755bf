// Credit manager: send-side counters and receive-side return accounting
//
// The send side keeps one counter per class, raised by returns from accepted
// flits and lowered by the units the packer reports at hand-over. The receive
// side collects freed units per class and offers the class with the most units
// waiting, at most 31 a flit, for the next sequenced flit.
`include "abd_defines.vh"
module abd_credit (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire                                  ls_link_init,
    input  wire                                  ls_flush,
    // send side
    output wire [     `ABD_CC_NUM*`ABD_CR_W-1:0] cr_avail,
    input  wire                                  pk_cr_use_valid,
    input  wire [ `ABD_CC_NUM*`ABD_CR_USE_W-1:0] pk_cr_use,
    input  wire                                  rx_cr_ret_valid,
    input  wire [                           2:0] rx_cr_ret_class,
    input  wire [                           4:0] rx_cr_ret_count,
    // receive side
    input  wire [`ABD_CC_NUM*`ABD_CR_FREE_W-1:0] rcv_free,
    input  wire [     `ABD_CC_NUM*`ABD_CR_W-1:0] rcv_used,
    output wire                                  cr_ret_valid,
    output wire [                           2:0] cr_ret_class,
    output wire [                           4:0] cr_ret_count,
    input  wire                                  pk_cr_ret_take
);

  localparam integer CLASSES = `ABD_CC_NUM;
  localparam integer RW = `ABD_CR_W;
  localparam integer UW = `ABD_CR_USE_W;
  localparam integer FW = `ABD_CR_FREE_W;
  localparam [RW-1:0] SIZE_AW = `ABD_AWQ_DEPTH;
  localparam [RW-1:0] SIZE_AR = `ABD_ARQ_DEPTH;
  localparam [RW-1:0] SIZE_DATA = `ABD_WBUF_SLOTS;
  localparam [RW-1:0] SIZE_RSP = `ABD_RSP_SLOTS;
  localparam [RW-1:0] SIZE_ST = `ABD_STQ_MSGS;
  localparam [RW-1:0] RETURN_MAX = 10'd31;

  reg     [CLASSES*RW-1:0] avail_reg;
  reg     [CLASSES*RW-1:0] pending_reg;
  reg                      offer_valid_reg;
  reg     [           2:0] offer_class_reg;
  reg     [           4:0] offer_count_reg;

  reg     [        RW-1:0] buffer_size     [0:CLASSES-1];
  integer                  c;
  always @* begin
    for (c = 0; c < CLASSES; c = c + 1) begin
      buffer_size[c] = SIZE_ST;
    end
    buffer_size[`ABD_CC_AW]   = SIZE_AW;
    buffer_size[`ABD_CC_AR]   = SIZE_AR;
    buffer_size[`ABD_CC_DATA] = SIZE_DATA;
    buffer_size[`ABD_CC_RSP]  = SIZE_RSP;
  end

  // Send counters
  reg [CLASSES*RW-1:0] avail_next;
  reg [        RW-1:0] returned;
  reg [        RW-1:0] spent;
  always @* begin
    for (c = 0; c < CLASSES; c = c + 1) begin
      returned = (rx_cr_ret_valid && rx_cr_ret_class == c[2:0]) ? {5'd0, rx_cr_ret_count} : {RW{1'b0}};
      spent = pk_cr_use_valid ? {{(RW - UW) {1'b0}}, pk_cr_use[UW*c+:UW]} : {RW{1'b0}};
      avail_next[RW*c+:RW] = avail_reg[RW*c+:RW] + returned - spent;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || ls_flush || ls_link_init) begin
      avail_reg <= {(CLASSES * RW) {1'b0}};
    end else begin
      avail_reg <= avail_next;
    end
  end

  assign cr_avail = avail_reg;

  // Pending returns; after link initialisation only free entries are returned
  reg [CLASSES*RW-1:0] pending_next;
  reg [        RW-1:0] freed;
  reg [        RW-1:0] taken;
  always @* begin
    for (c = 0; c < CLASSES; c = c + 1) begin
      freed = {{(RW - FW) {1'b0}}, rcv_free[FW*c+:FW]};
      taken = (pk_cr_ret_take && offer_class_reg == c[2:0]) ? {5'd0, offer_count_reg} : {RW{1'b0}};
      if (ls_link_init) begin
        pending_next[RW*c+:RW] = buffer_size[c] - rcv_used[RW*c+:RW] + freed;
      end else begin
        pending_next[RW*c+:RW] = pending_reg[RW*c+:RW] + freed - taken;
      end
    end
  end

  // A link initialisation in the same cycle as a flush wins, so the buffers
  // are always offered back
  always @(posedge clk) begin
    if (!rst_n || (ls_flush && !ls_link_init)) begin
      pending_reg <= {(CLASSES * RW) {1'b0}};
    end else begin
      pending_reg <= pending_next;
    end
  end

  // Most units waiting, lowest class on a tie, as a three-level tree
  reg [RW-1:0] level1_count[0:3];
  reg [   2:0] level1_class[0:3];
  reg [RW-1:0] level2_count[0:1];
  reg [   2:0] level2_class[0:1];
  reg [RW-1:0] best_count;
  reg [   2:0] best_class;
  reg [RW-1:0] left_count;
  reg [RW-1:0] right_count;
  always @* begin
    for (c = 0; c < 4; c = c + 1) begin
      left_count  = pending_reg[RW*(2*c)+:RW];
      right_count = pending_reg[RW*(2*c+1)+:RW];
      if (right_count > left_count) begin
        level1_count[c] = right_count;
        level1_class[c] = 3'd1 + c[2:0] + c[2:0];
      end else begin
        level1_count[c] = left_count;
        level1_class[c] = c[2:0] + c[2:0];
      end
    end
    for (c = 0; c < 2; c = c + 1) begin
      if (level1_count[2*c+1] > level1_count[2*c]) begin
        level2_count[c] = level1_count[2*c+1];
        level2_class[c] = level1_class[2*c+1];
      end else begin
        level2_count[c] = level1_count[2*c];
        level2_class[c] = level1_class[2*c];
      end
    end
    if (level2_count[1] > level2_count[0]) begin
      best_count = level2_count[1];
      best_class = level2_class[1];
    end else begin
      best_count = level2_count[0];
      best_class = level2_class[0];
    end
  end

  // The offer is rebuilt from the counters every cycle. It is dropped for one
  // cycle after a take, so the units just taken are never offered twice.
  always @(posedge clk) begin
    if (!rst_n || ls_flush) begin
      offer_valid_reg <= 1'b0;
      offer_class_reg <= 3'd0;
      offer_count_reg <= 5'd0;
    end else begin
      offer_valid_reg <= (best_count != {RW{1'b0}}) && !pk_cr_ret_take && !ls_link_init;
      offer_class_reg <= best_class;
      offer_count_reg <= (best_count > RETURN_MAX) ? 5'd31 : best_count[4:0];
    end
  end

  assign cr_ret_valid = offer_valid_reg;
  assign cr_ret_class = offer_class_reg;
  assign cr_ret_count = offer_count_reg;

endmodule
