// One physical lane of the receiver: the descrambler and the lane test counter.
// The descrambler is reseeded at every marker, with the lane number it should
// carry in DATA and ALIGN and with the lane number read from its first marker
// in TEST. In TEST mode the one bits of every descrambled word are added into
// a saturating 16-bit error count, over a three-stage pipeline.
`include "abd_defines.vh"
module abd_lane_rx_lane #(
    parameter integer LANE = 0
) (
    input  wire                   clk,
    input  wire                   rst_n,
    // aligned word of this lane
    input  wire                   dk_valid,
    input  wire                   marker,
    input  wire [`ABD_LANE_W-1:0] data,
    // mode
    input  wire                   mode_test,
    input  wire                   reverse,
    input  wire                   test_clear,
    // descrambled word
    output wire [`ABD_LANE_W-1:0] plain,
    // lane test, with the load of the one count shared by all lanes
    input  wire                   ones_load,
    output wire                   test_word_valid,
    output wire [           15:0] test_err
);

  localparam integer LANE_W = `ABD_LANE_W;
  localparam integer STATE_W = 31;
  localparam integer ID_W = 5;
  localparam integer ERR_W = 16;
  localparam integer ONES_W = 7;
  localparam [30:0] SEED_BASE = 31'h4B3C_2D1E;
  localparam [ID_W-1:0] LANE_LAST = 5'd17;
  localparam [ID_W-1:0] LANE_ID = LANE[4:0];
  localparam [ERR_W-1:0] ERR_SAT = 16'hFFFF;

  `include "lane/abd_lane_prbs.vh"

  reg  [STATE_W-1:0] state_reg;
  reg  [   ID_W-1:0] test_id_reg;
  reg                test_id_valid_reg;

  // Lane test pipeline
  reg  [ LANE_W-1:0] test_word_reg;
  reg                test_word_valid_reg;
  reg  [ ONES_W-1:0] ones_reg;
  reg                ones_valid_reg;
  reg  [  ERR_W-1:0] err_reg;

  reg  [ LANE_W-1:0] keystream;
  reg  [STATE_W-1:0] state_step;
  reg  [STATE_W-1:0] state_next;
  reg  [   ID_W-1:0] seed_id;
  reg  [ ONES_W-1:0] ones_count;
  wire [    ERR_W:0] err_sum;

  // Descrambler
  always @(*) begin
    {state_step, keystream} = prbs31_step(state_reg);
    if (mode_test) begin
      seed_id = test_id_valid_reg ? test_id_reg : data[16+:ID_W];
    end else begin
      seed_id = reverse ? LANE_LAST - LANE_ID : LANE_ID;
    end
    if (marker) begin
      state_next = SEED_BASE ^ {1'b0, {6{seed_id}}};
    end else begin
      state_next = state_step;
    end
  end

  always @(posedge clk) begin
    if (dk_valid) begin
      state_reg <= state_next;
    end
  end

  assign plain = data ^ keystream;

  // Lane number seen in TEST mode
  always @(posedge clk) begin
    if (!rst_n || !mode_test) begin
      test_id_valid_reg <= 1'b0;
      test_id_reg       <= {ID_W{1'b0}};
    end else if (dk_valid) begin
      if (marker && !test_id_valid_reg) begin
        test_id_valid_reg <= 1'b1;
        test_id_reg       <= data[16+:ID_W];
      end
    end
  end

  // Lane test: descrambled word, one count, saturating sum
  always @(*) begin : ones_count_calc
    integer b;

    ones_count = {ONES_W{1'b0}};
    for (b = 0; b < LANE_W; b = b + 1) begin
      ones_count = ones_count + {{(ONES_W - 1) {1'b0}}, test_word_reg[b]};
    end
  end

  assign err_sum = {1'b0, err_reg} + {{(ERR_W + 1 - ONES_W) {1'b0}}, ones_reg};

  always @(posedge clk) begin
    if (!rst_n || test_clear) begin
      test_word_valid_reg <= 1'b0;
      ones_valid_reg      <= 1'b0;
      err_reg             <= {ERR_W{1'b0}};
    end else begin
      test_word_valid_reg <= dk_valid && mode_test && test_id_valid_reg && !marker;
      ones_valid_reg <= test_word_valid_reg;
      if (ones_valid_reg) begin
        err_reg <= err_sum[ERR_W] ? ERR_SAT : err_sum[ERR_W-1:0];
      end
    end
    if (dk_valid && mode_test) begin
      test_word_reg <= plain;
    end
    if (ones_load) begin
      ones_reg <= ones_count;
    end
  end

  assign test_word_valid = test_word_valid_reg;
  assign test_err        = err_reg;

endmodule
