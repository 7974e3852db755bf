// Two dies of link and lane units; the lanes meet in the testbench and the sideband lines are crossed
`include "abd_defines.vh"
module tb_link_lanes (
    input  wire                  clk,
    input  wire                  a_rst_n,
    input  wire                  b_rst_n,
    input  wire                  a_cfg_retrain_req,
    input  wire                  b_cfg_retrain_req,
    input  wire                  a_as_rsp_err,
    input  wire                  b_as_rsp_err,
    output wire [`ABD_PHY_W-1:0] a_phy_tx_data,
    input  wire [`ABD_PHY_W-1:0] a_phy_rx_data,
    output wire [`ABD_PHY_W-1:0] b_phy_tx_data,
    input  wire [`ABD_PHY_W-1:0] b_phy_rx_data,
    output wire [          31:0] a_status,
    output wire [          31:0] b_status,
    output wire [`ABD_LANES-1:0] a_ls_tx_map,
    output wire                  a_ls_tx_reverse,
    output wire                  a_ls_tx_width8,
    output wire [`ABD_LANES-1:0] a_ls_rx_map,
    output wire                  a_ls_rx_reverse,
    output wire                  a_ls_rx_width8,
    output wire [`ABD_LANES-1:0] b_ls_tx_map,
    output wire                  b_ls_tx_reverse,
    output wire                  b_ls_tx_width8,
    output wire [`ABD_LANES-1:0] b_ls_rx_map,
    output wire                  b_ls_rx_reverse,
    output wire                  b_ls_rx_width8,
    output wire                  a_lr_beat_valid,
    output wire                  b_lr_beat_valid
);

  wire a_sb_tx;
  wire b_sb_tx;

  tb_link_die u_a (
      .clk            (clk),
      .rst_n          (a_rst_n),
      .sb_tx          (a_sb_tx),
      .sb_rx          (b_sb_tx),
      .cfg_retrain_req(a_cfg_retrain_req),
      .as_rsp_err     (a_as_rsp_err),
      .phy_tx_data    (a_phy_tx_data),
      .phy_rx_data    (a_phy_rx_data),
      .status         (a_status),
      .tx_map         (a_ls_tx_map),
      .tx_reverse     (a_ls_tx_reverse),
      .tx_width8      (a_ls_tx_width8),
      .rx_map         (a_ls_rx_map),
      .rx_reverse     (a_ls_rx_reverse),
      .rx_width8      (a_ls_rx_width8),
      .lr_beat_valid  (a_lr_beat_valid)
  );

  tb_link_die u_b (
      .clk            (clk),
      .rst_n          (b_rst_n),
      .sb_tx          (b_sb_tx),
      .sb_rx          (a_sb_tx),
      .cfg_retrain_req(b_cfg_retrain_req),
      .as_rsp_err     (b_as_rsp_err),
      .phy_tx_data    (b_phy_tx_data),
      .phy_rx_data    (b_phy_rx_data),
      .status         (b_status),
      .tx_map         (b_ls_tx_map),
      .tx_reverse     (b_ls_tx_reverse),
      .tx_width8      (b_ls_tx_width8),
      .rx_map         (b_ls_rx_map),
      .rx_reverse     (b_ls_rx_reverse),
      .rx_width8      (b_ls_rx_width8),
      .lr_beat_valid  (b_lr_beat_valid)
  );

endmodule
