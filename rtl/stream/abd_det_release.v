// Deterministic release buffer
`include "abd_defines.vh"
// The unit is not built yet, so its inputs are ignored and its outputs held idle
/* verilator lint_off UNUSEDSIGNAL */
module abd_det_release (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          ls_flush,
    // from rxcheck
    input  wire                          rx_det_valid,
    input  wire [        `ABD_DET_W-1:0] rx_det_msg,
    input  wire [     `ABD_LAUNCH_W-1:0] rx_det_launch,
    input  wire                          rx_det_late,
    // time and L
    input  wire [       `ABD_TIME_W-1:0] tm_mono,
    input  wire [                   7:0] cfg_det_l,
    input  wire                          cfg_det_l_commit,
    // deterministic master port, no ready
    output wire                          m_det_valid,
    output wire [        `ABD_DET_W-1:0] m_det_data,
    output wire                          m_det_late,
    // status and events
    output wire [                   7:0] st_det_l_active,
    output wire [                  15:0] st_det_slack_min,
    output wire                          ev_det_late
);

  assign m_det_valid      = 1'b0;
  assign m_det_data       = {`ABD_DET_W{1'b0}};
  assign m_det_late       = 1'b0;
  assign st_det_l_active  = `ABD_DET_L_DEF;
  assign st_det_slack_min = 16'hFFFF;
  assign ev_det_late      = 1'b0;

/* verilator lint_on UNUSEDSIGNAL */
endmodule
