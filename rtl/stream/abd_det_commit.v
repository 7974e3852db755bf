// Committed L of the deterministic class
`include "abd_defines.vh"
module abd_det_commit (
    input  wire       clk,
    input  wire       rst_n,
    input  wire [7:0] cfg_det_l,
    input  wire       cfg_det_l_commit,
    output wire [7:0] l_active,
    output wire       l_apply
);

  // A commit is held back until 1,024 cycles after the previous one, so at most two values of L
  // ever apply to messages in flight.
  localparam integer HOLD_W = 10;

  reg  [       7:0] l_reg;
  reg  [       7:0] l_next;
  reg               apply_reg;
  reg  [HOLD_W-1:0] hold_reg;
  reg               pending_reg;
  reg  [       7:0] pending_l_reg;

  wire              holding = (hold_reg != {HOLD_W{1'b0}});
  wire [       7:0] shadow = (cfg_det_l < `ABD_DET_L_MIN) ? `ABD_DET_L_MIN : cfg_det_l;
  wire              take_shadow = cfg_det_l_commit && !holding;
  wire              take_pending = pending_reg && !holding && !cfg_det_l_commit;

  always @(*) begin
    l_next = l_reg;
    if (take_shadow) begin
      l_next = shadow;
    end else if (take_pending) begin
      l_next = pending_l_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      l_reg         <= `ABD_DET_L_DEF;
      apply_reg     <= 1'b0;
      hold_reg      <= {HOLD_W{1'b0}};
      pending_reg   <= 1'b0;
      pending_l_reg <= `ABD_DET_L_DEF;
    end else begin
      l_reg     <= l_next;
      apply_reg <= take_shadow || take_pending;

      if (take_shadow || take_pending) begin
        hold_reg <= {HOLD_W{1'b1}};
      end else if (holding) begin
        hold_reg <= hold_reg - 1'b1;
      end

      // Last commit wins while held
      if (take_shadow || take_pending) begin
        pending_reg <= 1'b0;
      end else if (cfg_det_l_commit) begin
        pending_reg   <= 1'b1;
        pending_l_reg <= shadow;
      end
    end
  end

  assign l_active = l_reg;
  assign l_apply  = apply_reg;

endmodule
