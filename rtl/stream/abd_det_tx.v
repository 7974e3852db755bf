// Deterministic-class send queue with launch stamp and deadline
`include "abd_defines.vh"
// The unit is not built yet, so its inputs are ignored and its outputs held idle
/* verilator lint_off UNUSEDSIGNAL */
module abd_det_tx (
    input  wire                          clk,
    input  wire                          rst_n,
    // deterministic slave port
    input  wire                          s_det_valid,
    output wire                          s_det_ready,
    input  wire [        `ABD_DET_W-1:0] s_det_data,
    // link, time and L
    input  wire                          ls_active,
    input  wire                          ls_width8,
    input  wire                          ls_flush,
    input  wire                          tm_locked,
    input  wire [       `ABD_TIME_W-1:0] tm_mono,
    input  wire [                   7:0] cfg_det_l,
    input  wire                          cfg_det_l_commit,
    // message to packer
    output wire                          dt_valid,
    output wire [        `ABD_DET_W-1:0] dt_msg,
    output wire [     `ABD_LAUNCH_W-1:0] dt_launch,
    output wire [   `ABD_DEADLINE_W-1:0] dt_deadline,
    input  wire                          pk_dt_ready
);

  assign s_det_ready = 1'b0;
  assign dt_valid    = 1'b0;
  assign dt_msg      = {`ABD_DET_W{1'b0}};
  assign dt_launch   = {`ABD_LAUNCH_W{1'b0}};
  assign dt_deadline = {`ABD_DEADLINE_W{1'b0}};

/* verilator lint_on UNUSEDSIGNAL */
endmodule
