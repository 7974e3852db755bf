// Registers: APB slave, configuration, status, statistics and interrupts
`include "abd_defines.vh"
// One access is executed per cycle, from the APB access phase or from the far
// die. APB has priority and completes with no wait state. A far-die request is
// held for one cycle or two and answered exactly once, a cycle after it runs.
module abd_regs (
    input  wire                     clk,
    input  wire                     rst_n,
    // APB4 slave
    input  wire                     s_apb_psel,
    input  wire                     s_apb_penable,
    input  wire                     s_apb_pwrite,
    input  wire [  `ABD_APB_AW-1:0] s_apb_paddr,
    input  wire [  `ABD_APB_DW-1:0] s_apb_pwdata,
    input  wire [              3:0] s_apb_pstrb,
    input  wire [              2:0] s_apb_pprot,
    output wire                     s_apb_pready,
    output wire [  `ABD_APB_DW-1:0] s_apb_prdata,
    output wire                     s_apb_pslverr,
    output wire                     irq,
    // configuration
    output wire                     cfg_time_master,
    output wire                     cfg_retrain_req,
    output wire [              7:0] cfg_det_l,
    output wire                     cfg_det_l_commit,
    output wire [             27:0] cfg_arb_weight,
    output wire [             15:0] cfg_marker_period,
    output wire [              7:0] cfg_sb_bit_time,
    output wire [             15:0] cfg_replay_timeout,
    output wire [              7:0] cfg_replay_limit,
    output wire [              3:0] cfg_retrain_limit,
    output wire [             15:0] cfg_sync_interval,
    output wire [              7:0] cfg_servo_gain,
    output wire [             31:0] cfg_servo_step,
    output wire [              3:0] cfg_lane_fail_limit,
    output wire [             31:0] cfg_time_inc,
    output wire                     cfg_time_set,
    output wire                     cfg_time_step,
    output wire [  `ABD_TIME_W-1:0] cfg_time_value,
    output wire                     cfg_evt_wr,
    output wire [              2:0] cfg_evt_idx,
    output wire [  `ABD_TIME_W-1:0] cfg_evt_time,
    output wire                     cfg_evt_cancel,
    // status
    input  wire [              3:0] ls_state,
    input  wire [   `ABD_LANES-1:0] ls_tx_map,
    input  wire                     ls_tx_reverse,
    input  wire                     ls_tx_width8,
    input  wire [   `ABD_LANES-1:0] ls_rx_map,
    input  wire                     ls_rx_reverse,
    input  wire                     ls_rx_width8,
    input  wire                     ls_link_up,
    input  wire                     ls_failed,
    input  wire [`ABD_LANES*16-1:0] lr_test_err,
    input  wire                     tm_locked,
    input  wire [  `ABD_TIME_W-1:0] tm_time,
    input  wire [             31:0] tm_offset,
    input  wire [  `ABD_EVENTS-1:0] st_evt_pending,
    input  wire [              7:0] st_det_l_active,
    input  wire [             15:0] st_det_slack_min,
    // event pulses for the statistics counters
    input  wire                     ev_crc_err,
    input  wire                     ev_nak_sent,
    input  wire                     ev_replay,
    input  wire                     ev_timeout,
    input  wire                     ev_retrain,
    input  wire                     ev_repair,
    input  wire                     ev_sb_err,
    input  wire                     ev_det_late,
    input  wire [              3:0] ev_det_drop,
    input  wire                     ev_flit_sent,
    input  wire [              3:0] ev_payload_slots,
    input  wire                     ev_marker_err,
    input  wire                     ev_train_fail,
    input  wire                     ev_rsp_err,
    input  wire                     ev_beat_drop,
    input  wire                     ev_retrain_drop,
    input  wire                     ev_link_fail,
    // remote window to the far die
    output wire                     rg_rw_req_valid,
    input  wire                     sb_rw_req_ready,
    output wire                     rg_rw_req_write,
    output wire [  `ABD_APB_AW-1:0] rg_rw_req_addr,
    output wire [  `ABD_APB_DW-1:0] rg_rw_req_wdata,
    input  wire                     sb_rw_rsp_valid,
    input  wire [  `ABD_APB_DW-1:0] sb_rw_rsp_rdata,
    input  wire                     sb_rw_rsp_err,
    // register access by the far die
    input  wire                     sb_ra_req_valid,
    input  wire                     sb_ra_req_write,
    input  wire [  `ABD_APB_AW-1:0] sb_ra_req_addr,
    input  wire [  `ABD_APB_DW-1:0] sb_ra_req_wdata,
    output wire                     rg_ra_rsp_valid,
    output wire [  `ABD_APB_DW-1:0] rg_ra_rsp_rdata,
    output wire                     rg_ra_rsp_err
);

  localparam [31:0] BLOCK_ID = 32'hABD2_0100;
  localparam [`ABD_APB_AW-1:0] R_SCRATCH = `ABD_R_SCRATCH;
  localparam [`ABD_APB_AW-1:0] REMOTE_BASE = `ABD_R_REMOTE_ADDR;
  localparam [7:0] REMOTE_PAGE = REMOTE_BASE[11:4];
  localparam [`ABD_APB_AW-1:0] LANE_BASE = `ABD_R_LANE_ERR_BASE;
  localparam [4:0] LANE_PAGE = LANE_BASE[11:7];
  localparam integer STATS = 17;
  localparam integer IRQS = 11;

  // Interrupt sources
  localparam integer IRQ_LINK_UP = 0;
  localparam integer IRQ_LINK_LOST = 1;
  localparam integer IRQ_TRAIN_FAIL = 2;
  localparam integer IRQ_RETRAIN = 3;
  localparam integer IRQ_TIMEOUT = 4;
  localparam integer IRQ_DET_LATE = 5;
  localparam integer IRQ_REPAIR = 6;
  localparam integer IRQ_REMOTE = 7;
  localparam integer IRQ_RSP_ERR = 8;
  localparam integer IRQ_LINK_FAIL = 9;
  localparam integer IRQ_DET_DROP = 10;

  // Statistics counter index
  localparam integer ST_CRC_ERR = 0;
  localparam integer ST_NAK_SENT = 1;
  localparam integer ST_REPLAY = 2;
  localparam integer ST_TIMEOUT = 3;
  localparam integer ST_RETRAIN = 4;
  localparam integer ST_REPAIR = 5;
  localparam integer ST_SB_ERR = 6;
  localparam integer ST_DET_LATE = 7;
  localparam integer ST_FLITS = 8;
  localparam integer ST_PAYLOAD = 9;
  localparam integer ST_MARKER_ERR = 10;
  localparam integer ST_TRAIN_FAIL = 11;
  localparam integer ST_RSP_ERR = 12;
  localparam integer ST_BEAT_DROP = 13;
  localparam integer ST_RETRAIN_DROP = 14;
  localparam integer ST_LINK_FAIL = 15;
  localparam integer ST_DET_DROP = 16;

  // REMOTE_CTRL bits
  localparam integer RC_GO = 0;
  localparam integer RC_WRITE = 1;

  // Configuration registers
  reg time_master_reg;
  reg [7:0] det_l_reg;
  reg [27:0] arb_weight_reg;
  reg [15:0] marker_period_reg;
  reg [7:0] sb_bit_time_reg;
  reg [15:0] replay_timeout_reg;
  reg [7:0] replay_limit_reg;
  reg [3:0] retrain_limit_reg;
  reg [15:0] sync_interval_reg;
  reg [7:0] servo_gain_reg;
  reg [31:0] servo_step_reg;
  reg [3:0] lane_fail_limit_reg;
  reg [31:0] time_inc_reg;
  reg [`ABD_TIME_W-1:0] time_value_reg;
  reg [`ABD_TIME_W-1:0] evt_time_reg;
  reg [31:0] scratch_reg;
  reg [31:0] now_hi_reg;
  reg [IRQS-1:0] irq_status_reg;
  reg [IRQS-1:0] irq_enable_reg;
  reg irq_reg;
  reg link_up_reg;

  // Pulses
  reg retrain_req_reg;
  reg det_commit_reg;
  reg time_set_reg;
  reg time_step_reg;
  reg evt_wr_reg;
  reg evt_cancel_reg;
  reg [2:0] evt_idx_reg;

  // Statistics
  reg [31:0] stat_reg[0:STATS-1];

  // Remote window
  reg [`ABD_APB_AW-1:0] remote_addr_reg;
  reg [`ABD_APB_DW-1:0] remote_wdata_reg;
  reg [`ABD_APB_DW-1:0] remote_rdata_reg;
  reg remote_write_reg;
  reg remote_req_reg;
  reg remote_busy_reg;
  reg remote_done_reg;
  reg remote_err_reg;

  // Far-die request and its answer
  reg far_pend_reg;
  reg far_write_reg;
  reg [`ABD_APB_AW-1:0] far_addr_reg;
  reg [`ABD_APB_DW-1:0] far_wdata_reg;
  reg far_rsp_valid_reg;
  reg [`ABD_APB_DW-1:0] far_rsp_rdata_reg;
  reg far_rsp_err_reg;

  // Access selection
  wire apb_access = rst_n && s_apb_psel && s_apb_penable;
  wire far_access = far_pend_reg && !apb_access;
  wire acc_valid = apb_access || far_access;
  wire acc_write = apb_access ? s_apb_pwrite : far_write_reg;
  wire [`ABD_APB_AW-1:0] acc_addr = apb_access ? s_apb_paddr : far_addr_reg;
  wire [`ABD_APB_DW-1:0] acc_wdata = apb_access ? s_apb_pwdata : far_wdata_reg;
  wire [3:0] acc_strb = apb_access ? s_apb_pstrb : 4'hF;
  wire [31:0] acc_mask = {{8{acc_strb[3]}}, {8{acc_strb[2]}}, {8{acc_strb[1]}}, {8{acc_strb[0]}}};
  wire [31:0] wbits = acc_wdata & acc_mask;
  wire acc_wr = acc_valid && acc_write;
  wire acc_rd = acc_valid && !acc_write;

  reg [`ABD_APB_DW-1:0] read_data;
  reg read_hit;
  reg acc_bad;

  // Lane test error counts, one word per lane
  wire [4:0] lane_index = acc_addr[6:2];
  wire        lane_hit = (acc_addr[11:7] == LANE_PAGE) && (acc_addr[1:0] == 2'd0) &&
      (lane_index < `ABD_LANES);
  wire [15:0] lane_err = lane_hit ? lr_test_err[16*lane_index+:16] : 16'd0;

  // Read mux and address decode
  always @(*) begin
    read_data = 32'd0;
    read_hit  = 1'b1;
    case (acc_addr)
      `ABD_R_ID: read_data = BLOCK_ID;
      `ABD_R_CTRL: read_data = {31'd0, time_master_reg};
      `ABD_R_STATUS:
      read_data = {
        21'd0,
        tm_locked,
        ls_rx_reverse,
        ls_tx_reverse,
        ls_rx_width8,
        ls_tx_width8,
        ls_failed,
        ls_link_up,
        ls_state
      };
      `ABD_R_TX_MAP: read_data = {14'd0, ls_tx_map};
      `ABD_R_RX_MAP: read_data = {14'd0, ls_rx_map};
      `ABD_R_DET_L: read_data = {16'd0, st_det_l_active, det_l_reg};
      `ABD_R_DET_COMMIT: read_data = 32'd0;
      `ABD_R_ARB_WEIGHT: read_data = {4'd0, arb_weight_reg};
      `ABD_R_MARKER_PERIOD: read_data = {16'd0, marker_period_reg};
      `ABD_R_SB_BIT_TIME: read_data = {24'd0, sb_bit_time_reg};
      `ABD_R_REPLAY_TIMEOUT: read_data = {16'd0, replay_timeout_reg};
      `ABD_R_REPLAY_LIMIT: read_data = {20'd0, retrain_limit_reg, replay_limit_reg};
      `ABD_R_SYNC_INTERVAL: read_data = {16'd0, sync_interval_reg};
      `ABD_R_SERVO_GAIN: read_data = {24'd0, servo_gain_reg};
      `ABD_R_SERVO_STEP: read_data = servo_step_reg;
      `ABD_R_LANE_FAIL_LIMIT: read_data = {28'd0, lane_fail_limit_reg};
      `ABD_R_IRQ_STATUS: read_data = {21'd0, irq_status_reg};
      `ABD_R_IRQ_ENABLE: read_data = {21'd0, irq_enable_reg};
      `ABD_R_TIME_INC: read_data = time_inc_reg;
      `ABD_R_TIME_CTRL: read_data = 32'd0;
      `ABD_R_TIME_VALUE_LO: read_data = time_value_reg[31:0];
      `ABD_R_TIME_VALUE_HI: read_data = time_value_reg[63:32];
      `ABD_R_TIME_NOW_LO: read_data = tm_time[31:0];
      `ABD_R_TIME_NOW_HI: read_data = now_hi_reg;
      `ABD_R_TIME_OFFSET: read_data = tm_offset;
      `ABD_R_EVT_CTRL: read_data = {29'd0, evt_idx_reg};
      `ABD_R_EVT_STATUS: read_data = {24'd0, st_evt_pending};
      `ABD_R_EVT_TIME_LO: read_data = evt_time_reg[31:0];
      `ABD_R_EVT_TIME_HI: read_data = evt_time_reg[63:32];
      R_SCRATCH: read_data = scratch_reg;
      `ABD_R_STAT_CRC_ERR: read_data = stat_reg[ST_CRC_ERR];
      `ABD_R_STAT_NAK_SENT: read_data = stat_reg[ST_NAK_SENT];
      `ABD_R_STAT_REPLAY: read_data = stat_reg[ST_REPLAY];
      `ABD_R_STAT_TIMEOUT: read_data = stat_reg[ST_TIMEOUT];
      `ABD_R_STAT_RETRAIN: read_data = stat_reg[ST_RETRAIN];
      `ABD_R_STAT_REPAIR: read_data = stat_reg[ST_REPAIR];
      `ABD_R_STAT_SB_ERR: read_data = stat_reg[ST_SB_ERR];
      `ABD_R_STAT_DET_LATE: read_data = stat_reg[ST_DET_LATE];
      `ABD_R_STAT_DET_SLACK: read_data = {16'd0, st_det_slack_min};
      `ABD_R_STAT_FLITS: read_data = stat_reg[ST_FLITS];
      `ABD_R_STAT_PAYLOAD: read_data = stat_reg[ST_PAYLOAD];
      `ABD_R_STAT_MARKER_ERR: read_data = stat_reg[ST_MARKER_ERR];
      `ABD_R_STAT_TRAIN_FAIL: read_data = stat_reg[ST_TRAIN_FAIL];
      `ABD_R_STAT_RSP_ERR: read_data = stat_reg[ST_RSP_ERR];
      `ABD_R_STAT_BEAT_DROP: read_data = stat_reg[ST_BEAT_DROP];
      `ABD_R_STAT_RETRAIN_DROP: read_data = stat_reg[ST_RETRAIN_DROP];
      `ABD_R_STAT_LINK_FAIL: read_data = stat_reg[ST_LINK_FAIL];
      `ABD_R_STAT_DET_DROP: read_data = stat_reg[ST_DET_DROP];
      `ABD_R_STAT_CLEAR: read_data = 32'd0;
      `ABD_R_REMOTE_ADDR: read_data = {20'd0, remote_addr_reg};
      `ABD_R_REMOTE_WDATA: read_data = remote_wdata_reg;
      `ABD_R_REMOTE_CTRL:
      read_data = {27'd0, remote_err_reg, remote_done_reg, remote_busy_reg, 2'b00};
      `ABD_R_REMOTE_RDATA: read_data = remote_rdata_reg;
      default: begin
        read_hit  = lane_hit;
        read_data = {16'd0, lane_err};
      end
    endcase
  end

  // Errors: unmapped, short L, busy window, window from the far die
  wire remote_range = (acc_addr[11:4] == REMOTE_PAGE);
  wire det_l_short = acc_wr && (acc_addr == `ABD_R_DET_L) && acc_strb[0] &&
      (acc_wdata[7:0] < `ABD_DET_L_MIN);
  wire remote_go_busy = acc_wr && (acc_addr == `ABD_R_REMOTE_CTRL) && acc_strb[0] &&
      acc_wdata[RC_GO] && remote_busy_reg;

  wire remote_args_busy = acc_wr && remote_busy_reg &&
      ((acc_addr == `ABD_R_REMOTE_ADDR) || (acc_addr == `ABD_R_REMOTE_WDATA));

  always @(*) begin
    acc_bad = !read_hit || det_l_short || remote_go_busy || remote_args_busy ||
        (far_access && remote_range);
  end

  wire wr_ok = acc_wr && !acc_bad;
  wire rd_ok = acc_rd && !acc_bad;

  // Byte strobes merge the write into the current value
  wire [31:0] wr_value = (read_data & ~acc_mask) | (acc_wdata & acc_mask);

  // Configuration writes
  always @(posedge clk) begin
    if (!rst_n) begin
      time_master_reg     <= 1'b0;
      det_l_reg           <= `ABD_DET_L_DEF;
      arb_weight_reg      <= {7{4'd1}};
      marker_period_reg   <= `ABD_MARKER_PERIOD_DEF;
      sb_bit_time_reg     <= 8'd4;
      replay_timeout_reg  <= 16'd256;
      replay_limit_reg    <= 8'd8;
      retrain_limit_reg   <= 4'd3;
      sync_interval_reg   <= 16'd256;
      servo_gain_reg      <= 8'h42;
      servo_step_reg      <= 32'd0;
      lane_fail_limit_reg <= 4'd3;
      time_inc_reg        <= `ABD_TIME_INC_DEF;
      time_value_reg      <= {`ABD_TIME_W{1'b0}};
      evt_time_reg        <= {`ABD_TIME_W{1'b0}};
      evt_idx_reg         <= 3'd0;
      scratch_reg         <= 32'd0;
      irq_enable_reg      <= {IRQS{1'b0}};
      remote_addr_reg     <= {`ABD_APB_AW{1'b0}};
      remote_wdata_reg    <= {`ABD_APB_DW{1'b0}};
    end else if (wr_ok) begin
      case (acc_addr)
        `ABD_R_CTRL: time_master_reg <= wr_value[0];
        `ABD_R_DET_L: det_l_reg <= wr_value[7:0];
        `ABD_R_ARB_WEIGHT: arb_weight_reg <= wr_value[27:0];
        `ABD_R_MARKER_PERIOD: marker_period_reg <= {wr_value[15:2], 2'b00};
        `ABD_R_SB_BIT_TIME: sb_bit_time_reg <= wr_value[7:0];
        `ABD_R_REPLAY_TIMEOUT: replay_timeout_reg <= wr_value[15:0];
        `ABD_R_REPLAY_LIMIT: begin
          replay_limit_reg  <= wr_value[7:0];
          retrain_limit_reg <= wr_value[11:8];
        end
        `ABD_R_SYNC_INTERVAL: sync_interval_reg <= wr_value[15:0];
        `ABD_R_SERVO_GAIN: servo_gain_reg <= wr_value[7:0];
        `ABD_R_SERVO_STEP: servo_step_reg <= wr_value;
        `ABD_R_LANE_FAIL_LIMIT: lane_fail_limit_reg <= wr_value[3:0];
        `ABD_R_IRQ_ENABLE: irq_enable_reg <= wr_value[IRQS-1:0];
        `ABD_R_TIME_INC: time_inc_reg <= wr_value;
        `ABD_R_TIME_VALUE_LO: time_value_reg[31:0] <= wr_value;
        `ABD_R_TIME_VALUE_HI: time_value_reg[63:32] <= wr_value;
        `ABD_R_EVT_CTRL: evt_idx_reg <= wr_value[2:0];
        `ABD_R_EVT_TIME_LO: evt_time_reg[31:0] <= wr_value;
        `ABD_R_EVT_TIME_HI: evt_time_reg[63:32] <= wr_value;
        R_SCRATCH: scratch_reg <= wr_value;
        `ABD_R_REMOTE_ADDR: remote_addr_reg <= wr_value[`ABD_APB_AW-1:0];
        `ABD_R_REMOTE_WDATA: remote_wdata_reg <= wr_value;
        default: ;
      endcase
    end
  end

  // Command pulses
  wire wr_ctrl = wr_ok && (acc_addr == `ABD_R_CTRL);
  wire wr_commit = wr_ok && (acc_addr == `ABD_R_DET_COMMIT);
  wire wr_time_ctrl = wr_ok && (acc_addr == `ABD_R_TIME_CTRL);
  wire wr_evt_ctrl = wr_ok && (acc_addr == `ABD_R_EVT_CTRL);

  always @(posedge clk) begin
    if (!rst_n) begin
      retrain_req_reg <= 1'b0;
      det_commit_reg  <= 1'b0;
      time_set_reg    <= 1'b0;
      time_step_reg   <= 1'b0;
      evt_wr_reg      <= 1'b0;
      evt_cancel_reg  <= 1'b0;
    end else begin
      retrain_req_reg <= wr_ctrl && wbits[1];
      det_commit_reg  <= wr_commit && wbits[0];
      time_set_reg    <= wr_time_ctrl && wbits[0];
      time_step_reg   <= wr_time_ctrl && wbits[1] && !wbits[0];
      evt_wr_reg      <= wr_evt_ctrl && wbits[8] && !wbits[9];
      evt_cancel_reg  <= wr_evt_ctrl && wbits[9];
    end
  end

  // Time snapshot: reading TIME_NOW_LO freezes the upper half for TIME_NOW_HI
  always @(posedge clk) begin
    if (!rst_n) begin
      now_hi_reg <= 32'd0;
    end else if (rd_ok && (acc_addr == `ABD_R_TIME_NOW_LO)) begin
      now_hi_reg <= tm_time[63:32];
    end
  end

  // Interrupts
  wire [IRQS-1:0] irq_set;
  wire remote_finish = remote_busy_reg && !remote_req_reg && sb_rw_rsp_valid;

  assign irq_set[IRQ_LINK_UP]    = ls_link_up && !link_up_reg;
  assign irq_set[IRQ_LINK_LOST]  = !ls_link_up && link_up_reg;
  assign irq_set[IRQ_TRAIN_FAIL] = ev_train_fail;
  assign irq_set[IRQ_RETRAIN]    = ev_retrain;
  assign irq_set[IRQ_TIMEOUT]    = ev_timeout;
  assign irq_set[IRQ_DET_LATE]   = ev_det_late;
  assign irq_set[IRQ_REPAIR]     = ev_repair;
  assign irq_set[IRQ_REMOTE]     = remote_finish;
  assign irq_set[IRQ_RSP_ERR]    = ev_rsp_err;
  assign irq_set[IRQ_LINK_FAIL]  = ev_link_fail;
  assign irq_set[IRQ_DET_DROP]   = (ev_det_drop != 4'd0);

  wire [IRQS-1:0] irq_clear = (wr_ok && (acc_addr == `ABD_R_IRQ_STATUS)) ? wbits[IRQS-1:0] :
      {IRQS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      link_up_reg    <= 1'b0;
      irq_status_reg <= {IRQS{1'b0}};
      irq_reg        <= 1'b0;
    end else begin
      link_up_reg    <= ls_link_up;
      irq_status_reg <= (irq_status_reg & ~irq_clear) | irq_set;
      irq_reg        <= |(irq_status_reg & irq_enable_reg);
    end
  end

  // Statistics counters
  wire stat_clear = wr_ok && (acc_addr == `ABD_R_STAT_CLEAR);

  wire [3:0] stat_add[0:STATS-1];
  assign stat_add[ST_CRC_ERR]    = {3'd0, ev_crc_err};
  assign stat_add[ST_NAK_SENT]   = {3'd0, ev_nak_sent};
  assign stat_add[ST_REPLAY]     = {3'd0, ev_replay};
  assign stat_add[ST_TIMEOUT]    = {3'd0, ev_timeout};
  assign stat_add[ST_RETRAIN]    = {3'd0, ev_retrain};
  assign stat_add[ST_REPAIR]     = {3'd0, ev_repair};
  assign stat_add[ST_SB_ERR]     = {3'd0, ev_sb_err};
  assign stat_add[ST_DET_LATE]   = {3'd0, ev_det_late};
  assign stat_add[ST_FLITS]      = {3'd0, ev_flit_sent};
  assign stat_add[ST_PAYLOAD]    = ev_payload_slots;
  assign stat_add[ST_MARKER_ERR] = {3'd0, ev_marker_err};
  assign stat_add[ST_TRAIN_FAIL] = {3'd0, ev_train_fail};
  assign stat_add[ST_RSP_ERR]    = {3'd0, ev_rsp_err};
  assign stat_add[ST_BEAT_DROP]  = {3'd0, ev_beat_drop};
  assign stat_add[ST_RETRAIN_DROP] = {3'd0, ev_retrain_drop};
  assign stat_add[ST_LINK_FAIL]  = {3'd0, ev_link_fail};
  assign stat_add[ST_DET_DROP]   = ev_det_drop;

  genvar g;
  generate
    for (g = 0; g < STATS; g = g + 1) begin : gen_stat
      wire [32:0] sum = {1'b0, stat_reg[g]} + {29'd0, stat_add[g]};
      always @(posedge clk) begin
        if (!rst_n) begin
          stat_reg[g] <= 32'd0;
        end else if (stat_clear) begin
          stat_reg[g] <= {28'd0, stat_add[g]};
        end else begin
          stat_reg[g] <= sum[32] ? 32'hFFFF_FFFF : sum[31:0];
        end
      end
    end
  endgenerate

  // Remote window
  wire remote_go = wr_ok && (acc_addr == `ABD_R_REMOTE_CTRL) && wbits[RC_GO];

  always @(posedge clk) begin
    if (!rst_n) begin
      remote_write_reg <= 1'b0;
      remote_req_reg   <= 1'b0;
      remote_busy_reg  <= 1'b0;
      remote_done_reg  <= 1'b0;
      remote_err_reg   <= 1'b0;
      remote_rdata_reg <= {`ABD_APB_DW{1'b0}};
    end else if (remote_go) begin
      remote_write_reg <= wbits[RC_WRITE];
      remote_req_reg   <= 1'b1;
      remote_busy_reg  <= 1'b1;
      remote_done_reg  <= 1'b0;
      remote_err_reg   <= 1'b0;
    end else begin
      if (remote_req_reg && sb_rw_req_ready) begin
        remote_req_reg <= 1'b0;
      end
      if (remote_finish) begin
        remote_busy_reg <= 1'b0;
        remote_done_reg <= 1'b1;
        remote_err_reg  <= sb_rw_rsp_err;
        if (!remote_write_reg && !sb_rw_rsp_err) begin
          remote_rdata_reg <= sb_rw_rsp_rdata;
        end
      end
    end
  end

  // Far-die requests
  always @(posedge clk) begin
    if (!rst_n) begin
      far_pend_reg      <= 1'b0;
      far_write_reg     <= 1'b0;
      far_addr_reg      <= {`ABD_APB_AW{1'b0}};
      far_wdata_reg     <= {`ABD_APB_DW{1'b0}};
      far_rsp_valid_reg <= 1'b0;
      far_rsp_rdata_reg <= {`ABD_APB_DW{1'b0}};
      far_rsp_err_reg   <= 1'b0;
    end else begin
      far_rsp_valid_reg <= far_access;
      if (far_access) begin
        far_rsp_rdata_reg <= far_write_reg || acc_bad ? {`ABD_APB_DW{1'b0}} : read_data;
        far_rsp_err_reg   <= acc_bad;
      end
      if (sb_ra_req_valid) begin
        far_pend_reg  <= 1'b1;
        far_write_reg <= sb_ra_req_write;
        far_addr_reg  <= sb_ra_req_addr;
        far_wdata_reg <= sb_ra_req_wdata;
      end else if (far_access) begin
        far_pend_reg <= 1'b0;
      end
    end
  end

  // A replay timeout below the floor reads back as written but drives the floor,
  // so the timer cannot be turned off and a sender whose acks are all lost still
  // replays.
  localparam [15:0] REPLAY_TIMEOUT_MIN = 16'd128;
  wire replay_timeout_low = (replay_timeout_reg < REPLAY_TIMEOUT_MIN);

  // Outputs
  assign s_apb_pready        = rst_n;
  assign s_apb_prdata        = (apb_access && !s_apb_pwrite && !acc_bad) ? read_data : 32'd0;
  assign s_apb_pslverr       = apb_access && acc_bad;
  assign irq                 = irq_reg;

  assign cfg_time_master     = time_master_reg;
  assign cfg_retrain_req     = retrain_req_reg;
  assign cfg_det_l           = det_l_reg;
  assign cfg_det_l_commit    = det_commit_reg;
  assign cfg_arb_weight      = arb_weight_reg;
  assign cfg_marker_period   = marker_period_reg;
  assign cfg_sb_bit_time     = sb_bit_time_reg;
  assign cfg_replay_timeout  = replay_timeout_low ? REPLAY_TIMEOUT_MIN : replay_timeout_reg;
  assign cfg_replay_limit    = replay_limit_reg;
  assign cfg_retrain_limit   = retrain_limit_reg;
  assign cfg_sync_interval   = sync_interval_reg;
  assign cfg_servo_gain      = servo_gain_reg;
  assign cfg_servo_step      = servo_step_reg;
  assign cfg_lane_fail_limit = lane_fail_limit_reg;
  assign cfg_time_inc        = time_inc_reg;
  assign cfg_time_set        = time_set_reg;
  assign cfg_time_step       = time_step_reg;
  assign cfg_time_value      = time_value_reg;
  assign cfg_evt_wr          = evt_wr_reg;
  assign cfg_evt_idx         = evt_idx_reg;
  assign cfg_evt_time        = evt_time_reg;
  assign cfg_evt_cancel      = evt_cancel_reg;

  assign rg_rw_req_valid     = remote_req_reg && rst_n;
  assign rg_rw_req_write     = remote_write_reg;
  assign rg_rw_req_addr      = remote_addr_reg;
  assign rg_rw_req_wdata     = remote_wdata_reg;

  assign rg_ra_rsp_valid     = far_rsp_valid_reg && rst_n;
  assign rg_ra_rsp_rdata     = far_rsp_rdata_reg;
  assign rg_ra_rsp_err       = far_rsp_err_reg;

  wire unused_prot = ^s_apb_pprot;

endmodule
