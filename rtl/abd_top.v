// Abha-D2D adapter top level
`include "abd_defines.vh"
module abd_top (
    input  wire                                  clk,
    input  wire                                  rst_n,
    // PHY
    output wire [                `ABD_PHY_W-1:0] phy_tx_data,
    input  wire                                  phy_tx_ready,
    input  wire [                `ABD_PHY_W-1:0] phy_rx_data,
    input  wire                                  phy_rx_valid,
    // sideband
    output wire                                  sb_tx,
    input  wire                                  sb_rx,
    // AXI4 slave
    input  wire [             `ABD_AXI_ID_W-1:0] s_axi_awid,
    input  wire [           `ABD_AXI_ADDR_W-1:0] s_axi_awaddr,
    input  wire [                           7:0] s_axi_awlen,
    input  wire [                           2:0] s_axi_awsize,
    input  wire [                           1:0] s_axi_awburst,
    input  wire                                  s_axi_awlock,
    input  wire [                           3:0] s_axi_awcache,
    input  wire [                           2:0] s_axi_awprot,
    input  wire [                           3:0] s_axi_awqos,
    input  wire [                           3:0] s_axi_awregion,
    input  wire                                  s_axi_awvalid,
    output wire                                  s_axi_awready,
    input  wire [           `ABD_AXI_DATA_W-1:0] s_axi_wdata,
    input  wire [           `ABD_AXI_STRB_W-1:0] s_axi_wstrb,
    input  wire                                  s_axi_wlast,
    input  wire                                  s_axi_wvalid,
    output wire                                  s_axi_wready,
    output wire [             `ABD_AXI_ID_W-1:0] s_axi_bid,
    output wire [                           1:0] s_axi_bresp,
    output wire                                  s_axi_bvalid,
    input  wire                                  s_axi_bready,
    input  wire [             `ABD_AXI_ID_W-1:0] s_axi_arid,
    input  wire [           `ABD_AXI_ADDR_W-1:0] s_axi_araddr,
    input  wire [                           7:0] s_axi_arlen,
    input  wire [                           2:0] s_axi_arsize,
    input  wire [                           1:0] s_axi_arburst,
    input  wire                                  s_axi_arlock,
    input  wire [                           3:0] s_axi_arcache,
    input  wire [                           2:0] s_axi_arprot,
    input  wire [                           3:0] s_axi_arqos,
    input  wire [                           3:0] s_axi_arregion,
    input  wire                                  s_axi_arvalid,
    output wire                                  s_axi_arready,
    output wire [             `ABD_AXI_ID_W-1:0] s_axi_rid,
    output wire [           `ABD_AXI_DATA_W-1:0] s_axi_rdata,
    output wire [                           1:0] s_axi_rresp,
    output wire                                  s_axi_rlast,
    output wire                                  s_axi_rvalid,
    input  wire                                  s_axi_rready,
    // AXI4 master
    output wire [             `ABD_AXI_ID_W-1:0] m_axi_awid,
    output wire [           `ABD_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [                           7:0] m_axi_awlen,
    output wire [                           2:0] m_axi_awsize,
    output wire [                           1:0] m_axi_awburst,
    output wire                                  m_axi_awlock,
    output wire [                           3:0] m_axi_awcache,
    output wire [                           2:0] m_axi_awprot,
    output wire [                           3:0] m_axi_awqos,
    output wire [                           3:0] m_axi_awregion,
    output wire                                  m_axi_awvalid,
    input  wire                                  m_axi_awready,
    output wire [           `ABD_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [           `ABD_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire                                  m_axi_wlast,
    output wire                                  m_axi_wvalid,
    input  wire                                  m_axi_wready,
    input  wire [             `ABD_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                           1:0] m_axi_bresp,
    input  wire                                  m_axi_bvalid,
    output wire                                  m_axi_bready,
    output wire [             `ABD_AXI_ID_W-1:0] m_axi_arid,
    output wire [           `ABD_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [                           7:0] m_axi_arlen,
    output wire [                           2:0] m_axi_arsize,
    output wire [                           1:0] m_axi_arburst,
    output wire                                  m_axi_arlock,
    output wire [                           3:0] m_axi_arcache,
    output wire [                           2:0] m_axi_arprot,
    output wire [                           3:0] m_axi_arqos,
    output wire [                           3:0] m_axi_arregion,
    output wire                                  m_axi_arvalid,
    input  wire                                  m_axi_arready,
    input  wire [             `ABD_AXI_ID_W-1:0] m_axi_rid,
    input  wire [           `ABD_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                           1:0] m_axi_rresp,
    input  wire                                  m_axi_rlast,
    input  wire                                  m_axi_rvalid,
    output wire                                  m_axi_rready,
    // stream classes
    input  wire [              `ABD_STREAMS-1:0] s_stream_valid,
    output wire [              `ABD_STREAMS-1:0] s_stream_ready,
    input  wire [`ABD_STREAMS*`ABD_STREAM_W-1:0] s_stream_data,
    output wire [              `ABD_STREAMS-1:0] m_stream_valid,
    input  wire [              `ABD_STREAMS-1:0] m_stream_ready,
    output wire [`ABD_STREAMS*`ABD_STREAM_W-1:0] m_stream_data,
    // deterministic class
    input  wire                                  s_det_valid,
    output wire                                  s_det_ready,
    input  wire [                `ABD_DET_W-1:0] s_det_data,
    output wire                                  m_det_valid,
    output wire [                `ABD_DET_W-1:0] m_det_data,
    output wire                                  m_det_late,
    // timing port
    output wire [               `ABD_TIME_W-1:0] tp_time,
    output wire                                  tp_locked,
    input  wire                                  tp_sched_valid,
    output wire                                  tp_sched_ready,
    input  wire [                           2:0] tp_sched_idx,
    input  wire [               `ABD_TIME_W-1:0] tp_sched_time,
    output wire [               `ABD_EVENTS-1:0] tp_event,
    // APB4 slave
    input  wire                                  s_apb_psel,
    input  wire                                  s_apb_penable,
    input  wire                                  s_apb_pwrite,
    input  wire [               `ABD_APB_AW-1:0] s_apb_paddr,
    input  wire [               `ABD_APB_DW-1:0] s_apb_pwdata,
    input  wire [                           3:0] s_apb_pstrb,
    input  wire [                           2:0] s_apb_pprot,
    output wire                                  s_apb_pready,
    output wire [               `ABD_APB_DW-1:0] s_apb_prdata,
    output wire                                  s_apb_pslverr,
    output wire                                  irq
);

  // Configuration
  wire                                    cfg_time_master;
  wire                                    cfg_retrain_req;
  wire [                             7:0] cfg_det_l;
  wire                                    cfg_det_l_commit;
  wire [                            27:0] cfg_arb_weight;
  wire [                            15:0] cfg_marker_period;
  wire [                             7:0] cfg_sb_bit_time;
  wire [                            15:0] cfg_replay_timeout;
  wire [                             7:0] cfg_replay_limit;
  wire [                             3:0] cfg_retrain_limit;
  wire [                            15:0] cfg_sync_interval;
  wire [                             7:0] cfg_servo_gain;
  wire [                            31:0] cfg_servo_step;
  wire [                             3:0] cfg_lane_fail_limit;
  wire [                            31:0] cfg_time_inc;
  wire                                    cfg_time_set;
  wire                                    cfg_time_step;
  wire [                 `ABD_TIME_W-1:0] cfg_time_value;
  wire                                    cfg_evt_wr;
  wire [                             2:0] cfg_evt_idx;
  wire [                 `ABD_TIME_W-1:0] cfg_evt_time;
  wire                                    cfg_evt_cancel;

  // Link control
  wire [                             1:0] ls_tx_mode;
  wire [                  `ABD_LANES-1:0] ls_tx_map;
  wire                                    ls_tx_reverse;
  wire                                    ls_tx_width8;
  wire [                             1:0] ls_rx_mode;
  wire [                  `ABD_LANES-1:0] ls_rx_map;
  wire                                    ls_rx_reverse;
  wire                                    ls_rx_width8;
  wire                                    ls_test_clear;
  wire                                    ls_active;
  wire                                    ls_link_up;
  wire                                    ls_link_init;
  wire                                    ls_flush;
  wire                                    ls_failed;
  wire                                    ls_retrain;
  wire [                             3:0] ls_state;

  // Lanes
  wire                                    lt_beat_ready;
  wire                                    lt_time_stamp_valid;
  wire [                 `ABD_TIME_W-1:0] lt_time_stamp;
  wire                                    dk_valid;
  wire [                  `ABD_LANES-1:0] dk_marker;
  wire [                  `ABD_PHY_W-1:0] dk_data;
  wire [                 `ABD_TIME_W-1:0] dk_stamp;
  wire                                    dk_aligned;
  wire [                  `ABD_LANES-1:0] dk_lane_seen;
  wire [              `ABD_LANES*5-1:0]   dk_lane_id;
  wire [                  `ABD_LANES-1:0] dk_lane_failed;
  wire                                    lr_beat_valid;
  wire [                 `ABD_BEAT_W-1:0] lr_beat_data;
  wire                                    lr_beat_first;
  wire [                 `ABD_TIME_W-1:0] lr_beat_stamp;
  wire [             `ABD_LANES*16-1:0]   lr_test_err;

  // Sideband register windows
  wire                                    rg_rw_req_valid;
  wire                                    sb_rw_req_ready;
  wire                                    rg_rw_req_write;
  wire [                 `ABD_APB_AW-1:0] rg_rw_req_addr;
  wire [                 `ABD_APB_DW-1:0] rg_rw_req_wdata;
  wire                                    sb_rw_rsp_valid;
  wire [                 `ABD_APB_DW-1:0] sb_rw_rsp_rdata;
  wire                                    sb_rw_rsp_err;
  wire                                    sb_ra_req_valid;
  wire                                    sb_ra_req_write;
  wire [                 `ABD_APB_AW-1:0] sb_ra_req_addr;
  wire [                 `ABD_APB_DW-1:0] sb_ra_req_wdata;
  wire                                    rg_ra_rsp_valid;
  wire [                 `ABD_APB_DW-1:0] rg_ra_rsp_rdata;
  wire                                    rg_ra_rsp_err;

  // Packer sources
  wire                                    as_aw_valid;
  wire [                 `ABD_SLOT_W-1:0] as_aw_slot;
  wire                                    pk_aw_ready;
  wire                                    as_ar_valid;
  wire [                 `ABD_SLOT_W-1:0] as_ar_slot;
  wire                                    pk_ar_ready;
  wire [                             3:0] as_w_count;
  wire [                `ABD_WORD8_W-1:0] as_w_slots;
  wire [             `ABD_WIDE_SLOTS-1:0] as_w_strobe;
  wire [                             3:0] pk_w_take;
  wire [                             3:0] am_rsp_count;
  wire [                `ABD_WORD8_W-1:0] am_rsp_slots;
  wire [             `ABD_WIDE_SLOTS-1:0] am_rsp_rdata;
  wire [                             3:0] pk_rsp_take;
  wire [              `ABD_STREAMS*3-1:0] st_tx_count;
  wire [`ABD_STREAMS*`ABD_WORD4_W-1:0]    st_tx_slots;
  wire [              `ABD_STREAMS*3-1:0] pk_st_take;
  wire                                    dt_valid;
  wire [                  `ABD_DET_W-1:0] dt_msg;
  wire [               `ABD_RELEASE_W-1:0] dt_release;
  wire [             `ABD_DEADLINE_W-1:0] dt_deadline;
  wire                                    pk_dt_ready;
  wire                                    tm_tx_req;
  wire [         `ABD_TIME_PAYLOAD_W-1:0] tm_tx_payload;
  wire                                    pk_tm_ack;

  // Credits
  wire [      `ABD_CC_NUM*`ABD_CR_W-1:0]  cr_avail;
  wire                                    pk_cr_use_valid;
  wire [  `ABD_CC_NUM*`ABD_CR_USE_W-1:0]  pk_cr_use;
  wire                                    cr_ret_valid;
  wire [                             2:0] cr_ret_class;
  wire [                             4:0] cr_ret_count;
  wire                                    pk_cr_ret_take;
  wire [                `ABD_CR_FREE_W-1:0] as_rcv_free;
  wire [                     `ABD_CR_W-1:0] as_rcv_used;
  wire                                    as_rsp_err;
  wire [              3*`ABD_CR_FREE_W-1:0] am_rcv_free;
  wire [                   3*`ABD_CR_W-1:0] am_rcv_used;
  wire [   `ABD_STREAMS*`ABD_CR_FREE_W-1:0] st_rcv_free;
  wire [        `ABD_STREAMS*`ABD_CR_W-1:0] st_rcv_used;
  wire [    `ABD_CC_NUM*`ABD_CR_FREE_W-1:0] rcv_free;
  wire [         `ABD_CC_NUM*`ABD_CR_W-1:0] rcv_used;

  // Flits and beats
  wire                                    pk_flit_valid;
  wire [                             1:0] pk_flit_kind;
  wire [              `ABD_CONTENT_W-1:0] pk_flit_data;
  wire [             `ABD_DEADLINE_W-1:0] pk_flit_deadline;
  wire                                    rp_flit_ready;
  wire                                    rp_full;
  wire                                    rp_beat_valid;
  wire [                 `ABD_BEAT_W-1:0] rp_beat_data;
  wire                                    rp_beat_first;
  wire                                    rp_beat_time;
  wire                                    rp_retrain_req;
  wire                                    rp_no_progress;

  // Receive check outputs
  wire                                    rx_ack_valid;
  wire [                  `ABD_SEQ_W-1:0] rx_ack_seq;
  wire                                    rx_nak;
  wire                                    rx_nak_id;
  wire [                  `ABD_SEQ_W-1:0] rx_my_ack_seq;
  wire                                    rx_my_nak;
  wire                                    rx_my_nak_id;
  wire                                    rx_cr_ret_valid;
  wire [                             2:0] rx_cr_ret_class;
  wire [                             4:0] rx_cr_ret_count;
  wire                                    rx_flit_valid;
  wire [                `ABD_SLOTS_W-1:0] rx_flit_slots;
  wire [                `ABD_SLOTS*4-1:0] rx_flit_types;
  wire                                    rx_det_valid;
  wire [                  `ABD_DET_W-1:0] rx_det_msg;
  wire [               `ABD_RELEASE_W-1:0] rx_det_release;
  wire                                    rx_det_late;
  wire                                    rx_time_valid;
  wire [         `ABD_TIME_PAYLOAD_W-1:0] rx_time_payload;
  wire [                 `ABD_TIME_W-1:0] rx_time_stamp;

  // Time and deterministic status
  wire [                 `ABD_TIME_W-1:0] tm_mono;
  wire [                 `ABD_TIME_W-1:0] tm_time;
  wire                                    tm_locked;
  wire                                    tm_far_locked;
  wire [                            31:0] tm_offset;
  wire [                 `ABD_EVENTS-1:0] st_evt_pending;
  wire [                             7:0] st_det_l_active;
  wire [                            15:0] st_det_slack_min;
  wire                                    tm_mono_step;
  wire [                             2:0] st_det_drop;
  wire                                    ev_det_overflow;
  wire                                    dl_det_valid;
  wire [                             3:0] ev_det_drop;
  wire                                    dl_report_known;
  wire [                  `ABD_SEQ_W-1:0] dl_report_seq;
  wire                                    ls_far_report;
  wire                                    ls_far_known;
  wire [                  `ABD_SEQ_W-1:0] ls_far_seq;

  // Events
  wire                                    ev_crc_err;
  wire                                    ev_nak_sent;
  wire                                    ev_replay;
  wire                                    ev_timeout;
  wire                                    ev_retrain;
  wire                                    ev_repair;
  wire                                    ev_sb_err;
  wire                                    ev_det_late;
  wire                                    ev_flit_sent;
  wire [                             3:0] ev_payload_slots;
  wire                                    ev_marker_err;
  wire                                    ev_beat_drop;
  wire                                    ev_retrain_drop;
  wire                                    ev_link_fail;
  wire                                    ev_train_fail;

  // Receive buffer credits in class order
  assign rcv_free = {st_rcv_free, as_rcv_free, am_rcv_free};
  assign rcv_used = {st_rcv_used, as_rcv_used, am_rcv_used};

  // Lane transmit
  abd_lane_tx u_lane_tx (
      .clk                (clk),
      .rst_n              (rst_n),
      .ls_tx_mode         (ls_tx_mode),
      .ls_tx_map          (ls_tx_map),
      .ls_tx_reverse      (ls_tx_reverse),
      .ls_tx_width8       (ls_tx_width8),
      .cfg_marker_period  (cfg_marker_period),
      .rp_beat_valid      (rp_beat_valid),
      .rp_beat_data       (rp_beat_data),
      .rp_beat_first      (rp_beat_first),
      .rp_beat_time       (rp_beat_time),
      .lt_beat_ready      (lt_beat_ready),
      .phy_tx_data        (phy_tx_data),
      .phy_tx_ready       (phy_tx_ready),
      .tm_mono            (tm_mono),
      .lt_time_stamp_valid(lt_time_stamp_valid),
      .lt_time_stamp      (lt_time_stamp)
  );

  // Deskew
  abd_deskew u_deskew (
      .clk                (clk),
      .rst_n              (rst_n),
      .phy_rx_data        (phy_rx_data),
      .phy_rx_valid       (phy_rx_valid),
      .ls_rx_mode         (ls_rx_mode),
      .ls_rx_map          (ls_rx_map),
      .ls_rx_reverse      (ls_rx_reverse),
      .cfg_marker_period  (cfg_marker_period),
      .cfg_lane_fail_limit(cfg_lane_fail_limit),
      .tm_mono            (tm_mono),
      .dk_valid           (dk_valid),
      .dk_marker          (dk_marker),
      .dk_data            (dk_data),
      .dk_stamp           (dk_stamp),
      .dk_aligned         (dk_aligned),
      .dk_lane_seen       (dk_lane_seen),
      .dk_lane_id         (dk_lane_id),
      .dk_lane_failed     (dk_lane_failed),
      .ev_marker_err      (ev_marker_err)
  );

  // Lane receive
  abd_lane_rx u_lane_rx (
      .clk          (clk),
      .rst_n        (rst_n),
      .dk_valid     (dk_valid),
      .dk_marker    (dk_marker),
      .dk_data      (dk_data),
      .dk_stamp     (dk_stamp),
      .ls_rx_mode   (ls_rx_mode),
      .ls_rx_map    (ls_rx_map),
      .ls_rx_reverse(ls_rx_reverse),
      .ls_rx_width8 (ls_rx_width8),
      .ls_test_clear(ls_test_clear),
      .lr_beat_valid(lr_beat_valid),
      .lr_beat_data (lr_beat_data),
      .lr_beat_first(lr_beat_first),
      .lr_beat_stamp(lr_beat_stamp),
      .lr_test_err  (lr_test_err),
      .ev_beat_drop (ev_beat_drop)
  );

  // Link training, management and sideband
  abd_link u_link (
      .clk            (clk),
      .rst_n          (rst_n),
      .sb_tx          (sb_tx),
      .sb_rx          (sb_rx),
      .cfg_sb_bit_time(cfg_sb_bit_time),
      .cfg_retrain_req(cfg_retrain_req),
      .ls_tx_mode     (ls_tx_mode),
      .ls_tx_map      (ls_tx_map),
      .ls_tx_reverse  (ls_tx_reverse),
      .ls_tx_width8   (ls_tx_width8),
      .ls_rx_mode     (ls_rx_mode),
      .ls_rx_map      (ls_rx_map),
      .ls_rx_reverse  (ls_rx_reverse),
      .ls_rx_width8   (ls_rx_width8),
      .ls_test_clear  (ls_test_clear),
      .lr_test_err    (lr_test_err),
      .dk_aligned     (dk_aligned),
      .dk_lane_seen   (dk_lane_seen),
      .dk_lane_id     (dk_lane_id),
      .dk_lane_failed (dk_lane_failed),
      .ls_active      (ls_active),
      .ls_link_up     (ls_link_up),
      .ls_link_init   (ls_link_init),
      .ls_flush       (ls_flush),
      .ls_failed      (ls_failed),
      .ls_retrain     (ls_retrain),
      .rp_retrain_req (rp_retrain_req),
      .rp_no_progress (rp_no_progress),
      .as_rsp_err     (as_rsp_err),
      .dl_report_known(dl_report_known),
      .dl_report_seq  (dl_report_seq),
      .ls_far_report  (ls_far_report),
      .ls_far_known   (ls_far_known),
      .ls_far_seq     (ls_far_seq),
      .rg_rw_req_valid(rg_rw_req_valid),
      .sb_rw_req_ready(sb_rw_req_ready),
      .rg_rw_req_write(rg_rw_req_write),
      .rg_rw_req_addr (rg_rw_req_addr),
      .rg_rw_req_wdata(rg_rw_req_wdata),
      .sb_rw_rsp_valid(sb_rw_rsp_valid),
      .sb_rw_rsp_rdata(sb_rw_rsp_rdata),
      .sb_rw_rsp_err  (sb_rw_rsp_err),
      .sb_ra_req_valid(sb_ra_req_valid),
      .sb_ra_req_write(sb_ra_req_write),
      .sb_ra_req_addr (sb_ra_req_addr),
      .sb_ra_req_wdata(sb_ra_req_wdata),
      .rg_ra_rsp_valid(rg_ra_rsp_valid),
      .rg_ra_rsp_rdata(rg_ra_rsp_rdata),
      .rg_ra_rsp_err  (rg_ra_rsp_err),
      .ls_state       (ls_state),
      .ev_retrain     (ev_retrain),
      .ev_repair      (ev_repair),
      .ev_train_fail  (ev_train_fail),
      .ev_sb_err      (ev_sb_err),
      .ev_retrain_drop(ev_retrain_drop),
      .ev_link_fail   (ev_link_fail)
  );

  // Packer
  abd_packer u_packer (
      .clk             (clk),
      .rst_n           (rst_n),
      .ls_active       (ls_active),
      .ls_link_init    (ls_link_init),
      .ls_flush        (ls_flush),
      .ls_tx_width8    (ls_tx_width8),
      .cfg_arb_weight  (cfg_arb_weight),
      .as_aw_valid     (as_aw_valid),
      .as_aw_slot      (as_aw_slot),
      .pk_aw_ready     (pk_aw_ready),
      .as_ar_valid     (as_ar_valid),
      .as_ar_slot      (as_ar_slot),
      .pk_ar_ready     (pk_ar_ready),
      .as_w_count      (as_w_count),
      .as_w_slots      (as_w_slots),
      .as_w_strobe     (as_w_strobe),
      .pk_w_take       (pk_w_take),
      .am_rsp_count    (am_rsp_count),
      .am_rsp_slots    (am_rsp_slots),
      .am_rsp_rdata    (am_rsp_rdata),
      .pk_rsp_take     (pk_rsp_take),
      .st_tx_count     (st_tx_count),
      .st_tx_slots     (st_tx_slots),
      .pk_st_take      (pk_st_take),
      .dt_valid        (dt_valid),
      .dt_msg          (dt_msg),
      .dt_release       (dt_release),
      .dt_deadline     (dt_deadline),
      .pk_dt_ready     (pk_dt_ready),
      .tm_tx_req       (tm_tx_req),
      .tm_tx_payload   (tm_tx_payload),
      .pk_tm_ack       (pk_tm_ack),
      .cr_avail        (cr_avail),
      .pk_cr_use_valid (pk_cr_use_valid),
      .pk_cr_use       (pk_cr_use),
      .cr_ret_valid    (cr_ret_valid),
      .cr_ret_class    (cr_ret_class),
      .cr_ret_count    (cr_ret_count),
      .pk_cr_ret_take  (pk_cr_ret_take),
      .pk_flit_valid   (pk_flit_valid),
      .pk_flit_kind    (pk_flit_kind),
      .pk_flit_data    (pk_flit_data),
      .pk_flit_deadline(pk_flit_deadline),
      .rp_flit_ready   (rp_flit_ready),
      .rp_full         (rp_full),
      .ev_payload_slots(ev_payload_slots)
  );

  // Replay
  abd_replay u_replay (
      .clk               (clk),
      .rst_n             (rst_n),
      .ls_active         (ls_active),
      .ls_link_init      (ls_link_init),
      .ls_flush          (ls_flush),
      .ls_retrain        (ls_retrain),
      .cfg_replay_timeout(cfg_replay_timeout),
      .cfg_replay_limit  (cfg_replay_limit),
      .cfg_retrain_limit (cfg_retrain_limit),
      .pk_flit_valid     (pk_flit_valid),
      .pk_flit_kind      (pk_flit_kind),
      .pk_flit_data      (pk_flit_data),
      .pk_flit_deadline  (pk_flit_deadline),
      .rp_flit_ready     (rp_flit_ready),
      .rp_full           (rp_full),
      .rx_ack_valid      (rx_ack_valid),
      .rx_ack_seq        (rx_ack_seq),
      .rx_nak            (rx_nak),
      .rx_nak_id         (rx_nak_id),
      .rx_my_ack_seq     (rx_my_ack_seq),
      .rx_my_nak         (rx_my_nak),
      .rx_my_nak_id      (rx_my_nak_id),
      .tm_mono           (tm_mono),
      .rp_beat_valid     (rp_beat_valid),
      .rp_beat_data      (rp_beat_data),
      .rp_beat_first     (rp_beat_first),
      .rp_beat_time      (rp_beat_time),
      .lt_beat_ready     (lt_beat_ready),
      .rp_retrain_req    (rp_retrain_req),
      .rp_no_progress    (rp_no_progress),
      .ev_replay         (ev_replay),
      .ev_timeout        (ev_timeout),
      .ev_flit_sent      (ev_flit_sent)
  );

  // Receive check
  abd_rxcheck u_rxcheck (
      .clk            (clk),
      .rst_n          (rst_n),
      .ls_active      (ls_active),
      .ls_link_init   (ls_link_init),
      .ls_flush       (ls_flush),
      .lr_beat_valid  (lr_beat_valid),
      .lr_beat_data   (lr_beat_data),
      .lr_beat_first  (lr_beat_first),
      .lr_beat_stamp  (lr_beat_stamp),
      .rx_ack_valid   (rx_ack_valid),
      .rx_ack_seq     (rx_ack_seq),
      .rx_nak         (rx_nak),
      .rx_nak_id      (rx_nak_id),
      .rx_my_ack_seq  (rx_my_ack_seq),
      .rx_my_nak      (rx_my_nak),
      .rx_my_nak_id   (rx_my_nak_id),
      .rx_cr_ret_valid(rx_cr_ret_valid),
      .rx_cr_ret_class(rx_cr_ret_class),
      .rx_cr_ret_count(rx_cr_ret_count),
      .rx_flit_valid  (rx_flit_valid),
      .rx_flit_slots  (rx_flit_slots),
      .rx_flit_types  (rx_flit_types),
      .rx_det_valid   (rx_det_valid),
      .rx_det_msg     (rx_det_msg),
      .rx_det_release  (rx_det_release),
      .rx_det_late    (rx_det_late),
      .rx_time_valid  (rx_time_valid),
      .rx_time_payload(rx_time_payload),
      .rx_time_stamp  (rx_time_stamp),
      .ev_crc_err     (ev_crc_err),
      .ev_nak_sent    (ev_nak_sent)
  );

  // Credit manager
  abd_credit u_credit (
      .clk            (clk),
      .rst_n          (rst_n),
      .ls_link_init   (ls_link_init),
      .ls_flush       (ls_flush),
      .cr_avail       (cr_avail),
      .pk_cr_use_valid(pk_cr_use_valid),
      .pk_cr_use      (pk_cr_use),
      .rx_cr_ret_valid(rx_cr_ret_valid),
      .rx_cr_ret_class(rx_cr_ret_class),
      .rx_cr_ret_count(rx_cr_ret_count),
      .rcv_free       (rcv_free),
      .rcv_used       (rcv_used),
      .cr_ret_valid   (cr_ret_valid),
      .cr_ret_class   (cr_ret_class),
      .cr_ret_count   (cr_ret_count),
      .pk_cr_ret_take (pk_cr_ret_take)
  );

  // AXI slave-side bridge
  abd_axi_slave u_axi_slave (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axi_awid    (s_axi_awid),
      .s_axi_awaddr  (s_axi_awaddr),
      .s_axi_awlen   (s_axi_awlen),
      .s_axi_awsize  (s_axi_awsize),
      .s_axi_awburst (s_axi_awburst),
      .s_axi_awlock  (s_axi_awlock),
      .s_axi_awcache (s_axi_awcache),
      .s_axi_awprot  (s_axi_awprot),
      .s_axi_awqos   (s_axi_awqos),
      .s_axi_awregion(s_axi_awregion),
      .s_axi_awvalid (s_axi_awvalid),
      .s_axi_awready (s_axi_awready),
      .s_axi_wdata   (s_axi_wdata),
      .s_axi_wstrb   (s_axi_wstrb),
      .s_axi_wlast   (s_axi_wlast),
      .s_axi_wvalid  (s_axi_wvalid),
      .s_axi_wready  (s_axi_wready),
      .s_axi_bid     (s_axi_bid),
      .s_axi_bresp   (s_axi_bresp),
      .s_axi_bvalid  (s_axi_bvalid),
      .s_axi_bready  (s_axi_bready),
      .s_axi_arid    (s_axi_arid),
      .s_axi_araddr  (s_axi_araddr),
      .s_axi_arlen   (s_axi_arlen),
      .s_axi_arsize  (s_axi_arsize),
      .s_axi_arburst (s_axi_arburst),
      .s_axi_arlock  (s_axi_arlock),
      .s_axi_arcache (s_axi_arcache),
      .s_axi_arprot  (s_axi_arprot),
      .s_axi_arqos   (s_axi_arqos),
      .s_axi_arregion(s_axi_arregion),
      .s_axi_arvalid (s_axi_arvalid),
      .s_axi_arready (s_axi_arready),
      .s_axi_rid     (s_axi_rid),
      .s_axi_rdata   (s_axi_rdata),
      .s_axi_rresp   (s_axi_rresp),
      .s_axi_rlast   (s_axi_rlast),
      .s_axi_rvalid  (s_axi_rvalid),
      .s_axi_rready  (s_axi_rready),
      .ls_link_up    (ls_link_up),
      .ls_failed     (ls_failed),
      .ls_retrain    (ls_retrain),
      .ls_flush      (ls_flush),
      .as_aw_valid   (as_aw_valid),
      .as_aw_slot    (as_aw_slot),
      .pk_aw_ready   (pk_aw_ready),
      .as_ar_valid   (as_ar_valid),
      .as_ar_slot    (as_ar_slot),
      .pk_ar_ready   (pk_ar_ready),
      .as_w_count    (as_w_count),
      .as_w_slots    (as_w_slots),
      .as_w_strobe   (as_w_strobe),
      .pk_w_take     (pk_w_take),
      .rx_flit_valid (rx_flit_valid),
      .rx_flit_slots (rx_flit_slots),
      .rx_flit_types (rx_flit_types),
      .as_rcv_free   (as_rcv_free),
      .as_rcv_used   (as_rcv_used),
      .as_rsp_err    (as_rsp_err)
  );

  // AXI master-side bridge
  abd_axi_master u_axi_master (
      .clk           (clk),
      .rst_n         (rst_n),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awlock  (m_axi_awlock),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awqos   (m_axi_awqos),
      .m_axi_awregion(m_axi_awregion),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arlock  (m_axi_arlock),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_arqos   (m_axi_arqos),
      .m_axi_arregion(m_axi_arregion),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .ls_link_up    (ls_link_up),
      .ls_flush      (ls_flush),
      .rx_flit_valid (rx_flit_valid),
      .rx_flit_slots (rx_flit_slots),
      .rx_flit_types (rx_flit_types),
      .am_rsp_count  (am_rsp_count),
      .am_rsp_slots  (am_rsp_slots),
      .am_rsp_rdata  (am_rsp_rdata),
      .pk_rsp_take   (pk_rsp_take),
      .am_rcv_free   (am_rcv_free),
      .am_rcv_used   (am_rcv_used)
  );

  // Stream bridge
  abd_stream u_stream (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_stream_valid(s_stream_valid),
      .s_stream_ready(s_stream_ready),
      .s_stream_data (s_stream_data),
      .m_stream_valid(m_stream_valid),
      .m_stream_ready(m_stream_ready),
      .m_stream_data (m_stream_data),
      .ls_flush      (ls_flush),
      .st_tx_count   (st_tx_count),
      .st_tx_slots   (st_tx_slots),
      .pk_st_take    (pk_st_take),
      .rx_flit_valid (rx_flit_valid),
      .rx_flit_slots (rx_flit_slots),
      .rx_flit_types (rx_flit_types),
      .st_rcv_free   (st_rcv_free),
      .st_rcv_used   (st_rcv_used)
  );

  // Deterministic send queue, open while both dies are locked
  abd_det_tx u_det_tx (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_det_valid     (s_det_valid),
      .s_det_ready     (s_det_ready),
      .s_det_data      (s_det_data),
      .ls_active       (ls_active),
      .ls_width8       (ls_tx_width8),
      .ls_flush        (ls_flush),
      .tm_locked       (tm_locked && tm_far_locked),
      .tm_mono         (tm_mono),
      .cfg_det_l       (cfg_det_l),
      .cfg_det_l_commit(cfg_det_l_commit),
      .st_det_l_active (st_det_l_active),
      .st_det_drop     (st_det_drop),
      .dt_valid        (dt_valid),
      .dt_msg          (dt_msg),
      .dt_release       (dt_release),
      .dt_deadline     (dt_deadline),
      .pk_dt_ready     (pk_dt_ready)
  );

  // Deterministic release buffer
  abd_det_release u_det_release (
      .clk             (clk),
      .rst_n           (rst_n),
      .rx_det_valid    (dl_det_valid),
      .rx_det_msg      (rx_det_msg),
      .rx_det_release   (rx_det_release),
      .rx_det_late     (rx_det_late),
      .tm_mono         (tm_mono),
      .tm_mono_step    (tm_mono_step),
      .m_det_valid     (m_det_valid),
      .m_det_data      (m_det_data),
      .m_det_late      (m_det_late),
      .st_det_slack_min(st_det_slack_min),
      .ev_det_late     (ev_det_late),
      .ev_det_overflow (ev_det_overflow)
  );

  // Deterministic messages lost at a link loss
  abd_det_loss u_det_loss (
      .clk            (clk),
      .rst_n          (rst_n),
      .ls_flush       (ls_flush),
      .ls_link_init   (ls_link_init),
      .ls_state       (ls_state),
      .st_det_drop    (st_det_drop),
      .dt_valid       (dt_valid),
      .pk_dt_ready    (pk_dt_ready),
      .pk_flit_valid  (pk_flit_valid),
      .pk_flit_kind   (pk_flit_kind),
      .pk_flit_det    (pk_flit_data[`ABD_H_DETP]),
      .rp_flit_ready  (rp_flit_ready),
      .rx_ack_valid   (rx_ack_valid),
      .rx_ack_seq     (rx_ack_seq),
      .rx_my_ack_seq  (rx_my_ack_seq),
      .rx_det_valid   (rx_det_valid),
      .dl_det_valid   (dl_det_valid),
      .ls_far_report  (ls_far_report),
      .ls_far_known   (ls_far_known),
      .ls_far_seq     (ls_far_seq),
      .dl_report_known(dl_report_known),
      .dl_report_seq  (dl_report_seq),
      .ev_det_overflow(ev_det_overflow),
      .ev_det_drop    (ev_det_drop)
  );

  // Time unit
  abd_time u_time (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_time_master    (cfg_time_master),
      .cfg_time_inc       (cfg_time_inc),
      .cfg_sync_interval  (cfg_sync_interval),
      .cfg_servo_gain     (cfg_servo_gain),
      .cfg_servo_step     (cfg_servo_step),
      .cfg_time_set       (cfg_time_set),
      .cfg_time_step      (cfg_time_step),
      .cfg_time_value     (cfg_time_value),
      .cfg_evt_wr         (cfg_evt_wr),
      .cfg_evt_idx        (cfg_evt_idx),
      .cfg_evt_time       (cfg_evt_time),
      .cfg_evt_cancel     (cfg_evt_cancel),
      .ls_active          (ls_active),
      .ls_retrain         (ls_retrain),
      .tm_tx_req          (tm_tx_req),
      .tm_tx_payload      (tm_tx_payload),
      .pk_tm_ack          (pk_tm_ack),
      .lt_time_stamp_valid(lt_time_stamp_valid),
      .lt_time_stamp      (lt_time_stamp),
      .rx_time_valid      (rx_time_valid),
      .rx_time_payload    (rx_time_payload),
      .rx_time_stamp      (rx_time_stamp),
      .tm_mono            (tm_mono),
      .tm_mono_step       (tm_mono_step),
      .tm_time            (tm_time),
      .tm_locked          (tm_locked),
      .tm_far_locked      (tm_far_locked),
      .tm_offset          (tm_offset),
      .tp_time            (tp_time),
      .tp_locked          (tp_locked),
      .tp_sched_valid     (tp_sched_valid),
      .tp_sched_ready     (tp_sched_ready),
      .tp_sched_idx       (tp_sched_idx),
      .tp_sched_time      (tp_sched_time),
      .tp_event           (tp_event),
      .st_evt_pending     (st_evt_pending)
  );

  // Registers
  abd_regs u_regs (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_apb_psel         (s_apb_psel),
      .s_apb_penable      (s_apb_penable),
      .s_apb_pwrite       (s_apb_pwrite),
      .s_apb_paddr        (s_apb_paddr),
      .s_apb_pwdata       (s_apb_pwdata),
      .s_apb_pstrb        (s_apb_pstrb),
      .s_apb_pprot        (s_apb_pprot),
      .s_apb_pready       (s_apb_pready),
      .s_apb_prdata       (s_apb_prdata),
      .s_apb_pslverr      (s_apb_pslverr),
      .irq                (irq),
      .cfg_time_master    (cfg_time_master),
      .cfg_retrain_req    (cfg_retrain_req),
      .cfg_det_l          (cfg_det_l),
      .cfg_det_l_commit   (cfg_det_l_commit),
      .cfg_arb_weight     (cfg_arb_weight),
      .cfg_marker_period  (cfg_marker_period),
      .cfg_sb_bit_time    (cfg_sb_bit_time),
      .cfg_replay_timeout (cfg_replay_timeout),
      .cfg_replay_limit   (cfg_replay_limit),
      .cfg_retrain_limit  (cfg_retrain_limit),
      .cfg_sync_interval  (cfg_sync_interval),
      .cfg_servo_gain     (cfg_servo_gain),
      .cfg_servo_step     (cfg_servo_step),
      .cfg_lane_fail_limit(cfg_lane_fail_limit),
      .cfg_time_inc       (cfg_time_inc),
      .cfg_time_set       (cfg_time_set),
      .cfg_time_step      (cfg_time_step),
      .cfg_time_value     (cfg_time_value),
      .cfg_evt_wr         (cfg_evt_wr),
      .cfg_evt_idx        (cfg_evt_idx),
      .cfg_evt_time       (cfg_evt_time),
      .cfg_evt_cancel     (cfg_evt_cancel),
      .ls_state           (ls_state),
      .ls_tx_map          (ls_tx_map),
      .ls_tx_reverse      (ls_tx_reverse),
      .ls_tx_width8       (ls_tx_width8),
      .ls_rx_map          (ls_rx_map),
      .ls_rx_reverse      (ls_rx_reverse),
      .ls_rx_width8       (ls_rx_width8),
      .ls_link_up         (ls_link_up),
      .ls_failed          (ls_failed),
      .lr_test_err        (lr_test_err),
      .tm_locked          (tm_locked),
      .tm_time            (tm_time),
      .tm_offset          (tm_offset),
      .st_evt_pending     (st_evt_pending),
      .st_det_l_active    (st_det_l_active),
      .st_det_slack_min   (st_det_slack_min),
      .ev_crc_err         (ev_crc_err),
      .ev_nak_sent        (ev_nak_sent),
      .ev_replay          (ev_replay),
      .ev_timeout         (ev_timeout),
      .ev_retrain         (ev_retrain),
      .ev_repair          (ev_repair),
      .ev_sb_err          (ev_sb_err),
      .ev_det_late        (ev_det_late),
      .ev_det_drop        (ev_det_drop),
      .ev_flit_sent       (ev_flit_sent),
      .ev_payload_slots   (ev_payload_slots),
      .ev_marker_err      (ev_marker_err),
      .ev_train_fail      (ev_train_fail),
      .ev_rsp_err         (as_rsp_err),
      .ev_beat_drop       (ev_beat_drop),
      .ev_retrain_drop    (ev_retrain_drop),
      .ev_link_fail       (ev_link_fail),
      .rg_rw_req_valid    (rg_rw_req_valid),
      .sb_rw_req_ready    (sb_rw_req_ready),
      .rg_rw_req_write    (rg_rw_req_write),
      .rg_rw_req_addr     (rg_rw_req_addr),
      .rg_rw_req_wdata    (rg_rw_req_wdata),
      .sb_rw_rsp_valid    (sb_rw_rsp_valid),
      .sb_rw_rsp_rdata    (sb_rw_rsp_rdata),
      .sb_rw_rsp_err      (sb_rw_rsp_err),
      .sb_ra_req_valid    (sb_ra_req_valid),
      .sb_ra_req_write    (sb_ra_req_write),
      .sb_ra_req_addr     (sb_ra_req_addr),
      .sb_ra_req_wdata    (sb_ra_req_wdata),
      .rg_ra_rsp_valid    (rg_ra_rsp_valid),
      .rg_ra_rsp_rdata    (rg_ra_rsp_rdata),
      .rg_ra_rsp_err      (rg_ra_rsp_err)
  );

endmodule
