// One physical lane of the transmitter. The lane scrambles its mapped beat
// word (or sends bare keystream as filler), builds the marker word at the start
// of a frame and holds the PHY word in word_reg. LANE is the physical lane
// number, which goes into the marker and sets the scrambler seed.
`include "abd_defines.vh"
module abd_lane_tx_lane #(
    parameter integer LANE = 0
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   phy_tx_ready,
    input  wire                   mode_off,
    // frame control
    input  wire                   marker_next,
    input  wire [            7:0] marker_count,
    input  wire                   send,
    input  wire [`ABD_LANE_W-1:0] data,
    // PHY word
    output wire [`ABD_LANE_W-1:0] word
);

  localparam integer LANE_W = `ABD_LANE_W;
  localparam integer STATE_W = 31;
  localparam [30:0] SEED_BASE = 31'h4B3C_2D1E;
  localparam [4:0] LANE_ID = LANE[4:0];

  `include "lane/abd_lane_prbs.vh"

  reg  [ LANE_W-1:0] word_reg;
  reg  [STATE_W-1:0] state_reg;
  reg  [STATE_W-1:0] state_next;
  reg  [ LANE_W-1:0] keystream;
  reg  [ LANE_W-1:0] word_next;
  wire [STATE_W-1:0] seed;

  assign seed = SEED_BASE ^ {1'b0, {6{LANE_ID}}};

  // Next word
  always @(*) begin
    {state_next, keystream} = prbs31_step(state_reg);
    if (marker_next) begin
      word_next = {`ABD_MK_MAGIC_HI, marker_count, 3'b000, LANE_ID, `ABD_MK_MAGIC_LO};
    end else if (send) begin
      word_next = data ^ keystream;
    end else begin
      word_next = keystream;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      word_reg <= {LANE_W{1'b0}};
    end else if (phy_tx_ready) begin
      word_reg <= mode_off ? {LANE_W{1'b0}} : word_next;
    end
  end

  // Scrambler state, reseeded with every marker
  always @(posedge clk) begin
    if (phy_tx_ready && !mode_off) begin
      state_reg <= marker_next ? seed : state_next;
    end
  end

  assign word = word_reg;

endmodule
