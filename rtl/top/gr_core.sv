// Gustavia-ROC core

module gr_core
  import gr_pkg::*;
#(
    parameter build_e BUILD = BUILD_CONT,
    parameter int CHANNELS = CONT_CHANNELS,
    parameter int COLUMNS = CONT_COLUMNS
) (
    input  logic                       i_clk_bx,
    input  logic                       i_clk_core,
    input  logic                       i_rst_n,
    input  logic [                7:0] i_chip_id,
    input  logic                       i_scl,
    input  logic                       i_sda,
    output logic                       o_sda_oe,
    input  logic [                7:0] i_fcmd,
    input  logic                       i_start_acq,
    input  logic                       i_start_conv_n,
    input  logic [       CHANNELS-1:0] i_disc,
    input  logic [       CHANNELS-1:0] i_gain,
    input  logic                       i_ext_trig,
    input  logic                       i_trig_valid,
    input  logic                       i_noise_veto,
    output logic                       o_col_sel_en,
    output logic [$clog2(COLUMNS)-1:0] o_col_sel,
    output logic [        COLUMNS-1:0] o_col_erase,
    output logic                       o_chip_sat,
    output logic                       o_cal_pulse,
    output logic                       o_pwr_analog,
    output logic                       o_pwr_adc,
    output logic                       o_pwr_link,
    output logic                       o_rd_col_en,
    output logic [$clog2(COLUMNS)-1:0] o_rd_col,
    output logic                       o_rd_time,
    output logic                       o_ramp_reset,
    output logic                       o_ramp_start,
    output res_t                       o_ramp_range,
    output logic                       o_rd_dual,
    input  logic [       CHANNELS-1:0] i_cmp,
    input  logic [       CHANNELS-1:0] i_cmp_low,
    output logic                       o_busy,

    // Readout resets and soft-reset handshake
    output logic o_bx_rst_n,
    output logic o_bx_srst_n,
    output logic o_up_hold,
    output logic o_up_cut,
    output logic o_sreset_done,
    input  logic i_up_idle,

    // Uplink FIFO read side
    output logic                   o_upf_valid,
    input  logic                   i_upf_ready,
    output upw_t                   o_upf_data,
    output logic [UPF_LEVEL_W-1:0] o_upf_level,

    // Readout settings
    output logic [ 7:0] o_uplink_gap,
    output logic [15:0] o_hold_limit,

    // Train handshake
    output train_num_t o_train_num,
    output logic       o_map_valid,
    output logic       o_map_lost,
    input  logic       i_token,
    input  logic       i_token_wrong,
    input  logic       i_end_readout,
    input  logic       i_chain_dropping,

    // Readout counter pulses
    input logic        i_cnt_frame,
    input logic        i_cnt_trunc,
    input logic        i_cnt_lost_valid,
    input logic [15:0] i_cnt_lost_count,

    // Trigger-primitive link
    output word_t o_tp_data,

    // Interpolator
    input  fine_regmask_t i_fine_ready,
    output fine_sel_t     o_fine_sel,
    output logic          o_fine_clear,
    output fine_sel_t     o_fine_clear_sel,
    input  fine_taps_t    i_fine_taps,
    input  fine_count_t   i_fine_coarse_rise,
    input  fine_count_t   i_fine_coarse_fall,
    output fine_count_t   o_fine_count_rise,
    output fine_count_t   o_fine_count_fall,
    input  logic          i_fine_lock
);

  // Resets
  logic bx_rst_n;
  logic core_rst_n;
  logic bx_srst_n;
  logic core_srst_n;

  // Crossing controls
  logic bx_quiesce;
  logic bx_free_core_cols;
  logic bx_xclr;
  logic up_hold;
  logic core_abort;
  logic core_in_reset;
  logic sreset_done;
  logic sreset_busy;
  logic sreq_bx;
  logic sreq_core;

  // Configuration
  bx_cfg_t bx_cfg;
  core_cfg_t core_cfg;
  direct_cfg_t direct_cfg;
  logic cfg_load;
  chmask_t automask_clear;

  // Fast commands
  ts_t ts;
  bcid_t bcid;
  fcmd_dec_t dec;
  evnum_t evnum;
  logic running;
  logic boundary;
  logic jump_valid;
  ts_t jump_ts;
  bcid_t jump_prev_bcid;
  logic cmd_error;
  logic cnt_sec;
  logic cnt_ded;
  bcid_t status_bcid;
  evnum_t status_evcount;
  logic [ORBIT_W-1:0] status_orbit;
  logic status_running;

  // Trigger
  chmask_t disc_wide;
  chmask_t gain_wide;
  chmask_t cmp_wide;
  chmask_t cmp_low_wide;
  chmask_t hit;
  chmask_t hit_gain;
  logic hit_any;
  chmask_t automask;
  logic [CH_W:0] cnt_automask_n;

  // Columns and matching
  col_t col_sel;
  col_t rd_col;
  colmask_t col_erase;
  colmask_t release_mask;
  logic sent_valid;
  col_t sent_col;
  logic commit_valid;
  col_t commit_col;
  logic blind_hit;
  col_t l1m_rd_col;
  bcid_t l1m_rd_bcid;
  wrap_t l1m_rd_wrap;
  chmask_t l1m_rd_hit;
  chmask_t l1m_rd_gain;
  logic cnt_blind;
  logic cnt_veto;
  logic cnt_overflow;
  logic aq_busy;
  logic [AQ_LEVEL_W-1:0] aq_level;
  logic event_end;
  ncol_t free_count;
  logic cnt_dropped;

  // Stream and return crossings
  logic b2c_w_valid;
  logic b2c_w_ready;
  stream_t b2c_w_data;
  logic b2c_r_valid;
  logic b2c_r_ready;
  stream_t b2c_r_data;
  logic ret_w_valid;
  logic ret_w_ready;
  ret_t ret_w_data;
  logic ret_r_valid;
  logic ret_r_ready;
  ret_t ret_r_data;
  logic upf_w_valid;
  logic upf_w_ready;
  upw_t upf_w_data;

  // Crossing outputs left unused
  logic unused_sreset_which;
  logic [3:0] unused_b2c_w_level;
  logic [3:0] unused_b2c_r_level;
  logic [3:0] unused_ret_w_level;
  logic [3:0] unused_ret_r_level;
  logic [UPF_LEVEL_W-1:0] unused_upf_w_level;
  logic [UPF_LEVEL_W-1:0] upf_r_level;

  // Train sequencer
  logic col_sat;
  wrap_t wrap;
  logic conv_start;
  logic train_sat;
  logic train_busy;
  train_phase_e phase;
  logic map_valid;
  logic map_lost;
  logic cnt_wrong_phase;
  logic status_train;

  // Mailbox
  logic mb_req_valid;
  logic mb_req_ready;
  ind_req_t mb_req_data;
  logic mb_rsp_valid;
  ind_rsp_t mb_rsp_data;
  logic mb_rsp_not_ready;
  logic mb_creq_valid;
  ind_req_t mb_creq_data;
  logic mb_crsp_valid;
  ind_rsp_t mb_crsp_data;
  logic ped_mreq_valid;
  logic ped_mrsp_valid;
  ind_rsp_t ped_mrsp_data;

  // Core stream
  logic wilk_c_valid;
  logic wilk_c_ready;
  core_ent_t wilk_c_data;
  logic ped_c_valid;
  logic ped_c_ready;
  core_ent_t ped_c_data;
  logic ped_drain_ready;
  logic evb_room;
  logic evb_drop;
  logic derand_hw;
  logic derand_hw_bx;
  logic evt_built;
  logic evt_truncated;

  // Column fault counts
  localparam int FAULT_TIMEOUT = 0;
  localparam int FAULT_STUCK = 1;
  localparam int FAULT_STALE = 2;
  localparam int FAULTS = 3;

  // Core counts: the column faults and the low-gain picks of both builds,
  // then the lost closures and the fine counts of the continuous build
  localparam int COUNT_GAIN_LOW = FAULTS;
  localparam int COUNT_TP_LOST = FAULTS + 1;
  localparam int COUNT_FINE = FAULTS + 2;
  localparam int COUNTS = (BUILD == BUILD_CONT) ? COUNT_FINE + FCNT_COUNT : COUNT_GAIN_LOW + 1;

  // The drain can pick the low gain in every core cycle, 77 of them in a
  // bunch period of the train build, so the counts cross wider there
  localparam int COUNT_W = (BUILD == BUILD_CONT) ? FAULT_COUNT_W : PULSE_COUNT_W;

  // Core levels: the derandomizer high water, then the fine lock of the continuous build
  localparam int LEVEL_DERAND_HW = 0;
  localparam int LEVEL_FINE_LOCK = 1;
  localparam int LEVELS_C2B = (BUILD == BUILD_CONT) ? LEVEL_FINE_LOCK + 1 : LEVEL_DERAND_HW + 1;

  logic [LEVELS_C2B-1:0] levels_c2b;
  logic [LEVELS_C2B-1:0] levels_c2b_bx;

  logic [COUNTS-1:0] fault_pulse;
  logic [COUNTS-1:0][COUNT_W-1:0] fault_step;

  // Bunch levels: the trigger masks of the continuous build, one per channel,
  // and the chain's drop of a cut map in the train build
  localparam int LEVEL_CHAIN_DROPPING = 0;
  localparam int LEVELS_B2C = (BUILD == BUILD_CONT) ? CH_MAX : LEVEL_CHAIN_DROPPING + 1;

  // Trigger primitives

  tp_ctrl_t tp_ctrl;
  ts_t tp_ts_gray;
  ts_t tp_core_ts;
  logic tp_w_valid;
  tp_slot_t tp_w_slot;
  tp_entry_t tp_w_data;
  tp_slot_t tp_r_slot;
  tp_entry_t tp_r_data;
  fault_count_t tp_lost_step;
  logic tp_missing;
  logic [LEVELS_B2C-1:0] levels_b2c;
  logic [LEVELS_B2C-1:0] levels_b2c_core;

  // Fine time stamps
  logic fmsg_w_valid;
  logic fmsg_w_ready;
  fine_msg_t fmsg_w_data;
  logic fmsg_r_valid;
  logic fmsg_r_ready;
  fine_msg_t fmsg_r_data;
  colmask_t fine_done;
  logic stamp_req_valid;
  logic stamp_req_ready;
  fine_rd_req_t stamp_req;
  logic stamp_rsp_valid;
  fine_rd_rsp_t stamp_rsp;
  logic cnt_no_stamp;
  logic status_fine_lock;
  fault_count_t [FCNT_COUNT-1:0] fine_step;

  // Table signature
  logic tab_msg_valid;
  logic tab_msg_ready;
  tab_msg_t tab_msg;
  logic tab_msg_bx_valid;
  tab_msg_t tab_msg_bx;
  logic tab_epoch_bx;
  logic tab_epoch;
  logic ped_scan_req;
  logic [PED_INDEX_W-1:0] ped_scan_index;
  logic ped_scan_valid;
  logic [PED_ENTRY_W-1:0] ped_scan_data;
  logic ped_table_write;
  logic [TP_SCAN_INDEX_W-1:0] tp_scan_index;
  logic [TP_SCAN_W-1:0] tp_scan_data;
  logic tp_table_write;

  // Widen channel vectors
  assign disc_wide = chmask_t'(i_disc);
  assign gain_wide = chmask_t'(i_gain);
  assign cmp_wide = chmask_t'(i_cmp);
  assign cmp_low_wide = chmask_t'(i_cmp_low);

  // Crossings, resets and the soft-reset handshake
  gr_xdom #(
      .STREAM_W           (STREAM_W),
      .RET_W              (RET_W),
      .UPW_W              (UPW_W),
      .REQ_W              (IND_REQ_W),
      .RSP_W              (IND_RSP_W),
      .LEVELS_C2B         (LEVELS_C2B),
      .LEVELS_B2C         (LEVELS_B2C),
      .COUNTS_C2B         (COUNTS),
      .COUNT_W            (COUNT_W),
      .TP_ARRAY           (BUILD == BUILD_CONT),
      .TS_W               (TS_W),
      .TP_SLOT_W          (TP_SLOT_W),
      .TP_ENTRY_W         (TP_ENTRY_W),
      .FINE_MSG           (BUILD == BUILD_CONT),
      .FINE_MSG_W         (FINE_MSG_W),
      .FINE_MSG_DEPTH_LOG2(FINE_MSG_DEPTH_LOG2),
      .TAB_MSG_W          ($bits(tab_msg_t))
  ) u_xdom (
      .i_clk_bx           (i_clk_bx),
      .i_clk_core         (i_clk_core),
      .i_rst_n            (i_rst_n),
      .o_bx_rst_n         (bx_rst_n),
      .o_core_rst_n       (core_rst_n),
      .o_bx_srst_n        (bx_srst_n),
      .o_core_srst_n      (core_srst_n),
      .i_bx_sreq          (sreq_bx),
      .i_core_sreq        (sreq_core),
      .i_up_idle          (i_up_idle),
      .o_up_hold          (up_hold),
      .o_bx_quiesce       (bx_quiesce),
      .o_bx_free_core_cols(bx_free_core_cols),
      .o_bx_xclr          (bx_xclr),
      .o_core_abort       (core_abort),
      .o_core_in_reset    (core_in_reset),
      .o_sreset_done      (sreset_done),
      .o_sreset_which     (unused_sreset_which),
      .o_sreset_busy      (sreset_busy),
      .i_b2c_w_valid      (b2c_w_valid),
      .o_b2c_w_ready      (b2c_w_ready),
      .i_b2c_w_data       (b2c_w_data),
      .o_b2c_w_level      (unused_b2c_w_level),
      .o_b2c_r_valid      (b2c_r_valid),
      .i_b2c_r_ready      (b2c_r_ready),
      .o_b2c_r_data       (b2c_r_data),
      .o_b2c_r_level      (unused_b2c_r_level),
      .i_ret_w_valid      (ret_w_valid),
      .o_ret_w_ready      (ret_w_ready),
      .i_ret_w_data       (ret_w_data),
      .o_ret_w_level      (unused_ret_w_level),
      .o_ret_r_valid      (ret_r_valid),
      .i_ret_r_ready      (ret_r_ready),
      .o_ret_r_data       (ret_r_data),
      .o_ret_r_level      (unused_ret_r_level),
      .i_upf_w_valid      (upf_w_valid),
      .o_upf_w_ready      (upf_w_ready),
      .i_upf_w_data       (upf_w_data),
      .o_upf_w_level      (unused_upf_w_level),
      .o_upf_r_valid      (o_upf_valid),
      .i_upf_r_ready      (i_upf_ready),
      .o_upf_r_data       (o_upf_data),
      .o_upf_r_level      (upf_r_level),
      .i_mb_req_valid     (mb_req_valid),
      .o_mb_req_ready     (mb_req_ready),
      .i_mb_req_data      (mb_req_data),
      .o_mb_rsp_valid     (mb_rsp_valid),
      .o_mb_rsp_data      (mb_rsp_data),
      .o_mb_rsp_not_ready (mb_rsp_not_ready),
      .o_mb_creq_valid    (mb_creq_valid),
      .o_mb_creq_data     (mb_creq_data),
      .i_mb_crsp_valid    (mb_crsp_valid),
      .i_mb_crsp_data     (mb_crsp_data),
      .i_levels_c2b       (levels_c2b),
      .o_levels_c2b       (levels_c2b_bx),
      .i_levels_b2c       (levels_b2c),
      .o_levels_b2c       (levels_b2c_core),
      .i_counts_c2b       (fault_pulse),
      .o_counts_c2b       (fault_step),
      .i_ts_gray          (tp_ts_gray),
      .o_core_ts          (tp_core_ts),
      .i_tp_w_valid       (tp_w_valid),
      .i_tp_w_slot        (tp_w_slot),
      .i_tp_w_data        (tp_w_data),
      .i_tp_r_slot        (tp_r_slot),
      .o_tp_r_data        (tp_r_data),
      .i_fmsg_w_valid     (fmsg_w_valid),
      .o_fmsg_w_ready     (fmsg_w_ready),
      .i_fmsg_w_data      (fmsg_w_data),
      .o_fmsg_r_valid     (fmsg_r_valid),
      .i_fmsg_r_ready     (fmsg_r_ready),
      .o_fmsg_r_data      (fmsg_r_data),
      .i_tab_msg_valid    (tab_msg_valid),
      .o_tab_msg_ready    (tab_msg_ready),
      .i_tab_msg          (tab_msg),
      .o_tab_msg_valid    (tab_msg_bx_valid),
      .o_tab_msg          (tab_msg_bx),
      .i_tab_epoch        (tab_epoch_bx),
      .o_tab_epoch        (tab_epoch)
  );

  // Core levels
  assign levels_c2b[LEVEL_DERAND_HW] = derand_hw;
  assign derand_hw_bx                = levels_c2b_bx[LEVEL_DERAND_HW];

  // Readout resets and handshake
  assign o_bx_rst_n                  = bx_rst_n;
  assign o_bx_srst_n                 = bx_srst_n;
  assign o_up_hold                   = up_hold;
  assign o_up_cut                    = bx_xclr;
  assign o_sreset_done               = sreset_done;

  // Configuration
  gr_cfg #(
      .BUILD   (BUILD),
      .CHANNELS(CHANNELS),
      .COLUMNS (COLUMNS)
  ) u_cfg (
      .i_clk             (i_clk_bx),
      .i_rst_n           (bx_rst_n),
      .i_scl             (i_scl),
      .i_sda             (i_sda),
      .o_sda_oe          (o_sda_oe),
      .i_chip_id         (i_chip_id),
      .i_boundary        (boundary),
      .o_bx_cfg          (bx_cfg),
      .o_core_cfg        (core_cfg),
      .o_cfg_load        (cfg_load),
      .o_direct          (direct_cfg),
      .o_tp_ctrl         (tp_ctrl),
      .o_automask_clear  (automask_clear),
      .o_sreq_bx         (sreq_bx),
      .o_sreq_core       (sreq_core),
      .i_automask        (automask),
      .i_status_bcid     (status_bcid),
      .i_status_evcount  (status_evcount),
      .i_status_orbit    (status_orbit),
      .i_status_running  (status_running),
      .i_status_busy     (o_busy),
      .i_status_sreset   (sreset_busy),
      .i_core_in_reset   (core_in_reset),
      .i_status_train    (status_train),
      .i_free_count      (free_count),
      .i_aq_level        (aq_level),
      .i_train_phase     (phase),
      .i_cnt_sec         (cnt_sec),
      .i_cnt_ded         (cnt_ded),
      .i_cnt_blind       (cnt_blind),
      .i_cnt_overflow    (cnt_overflow),
      .i_cnt_veto        (cnt_veto),
      .i_cnt_automask_n  (cnt_automask_n),
      .i_cnt_timeout     (fault_count_t'(fault_step[FAULT_TIMEOUT])),
      .i_cnt_stuck       (fault_count_t'(fault_step[FAULT_STUCK])),
      .i_cnt_truncated   (i_cnt_trunc),
      .i_cnt_wrong_phase (cnt_wrong_phase),
      .i_cnt_lost_valid  (i_cnt_lost_valid),
      .i_cnt_lost_count  (i_cnt_lost_count),
      .i_cnt_frame       (i_cnt_frame),
      .i_cnt_ped_stale   (fault_count_t'(fault_step[FAULT_STALE])),
      .i_cnt_dropped_hits(cnt_dropped),
      .i_cnt_tp_lost     (tp_lost_step),
      .i_cnt_tp_missing  (tp_missing),
      .i_status_fine_lock(status_fine_lock),
      .i_cnt_fine        (fine_step),
      .i_cnt_gain_low    (pulse_count_t'(fault_step[COUNT_GAIN_LOW])),
      .o_req_valid       (mb_req_valid),
      .i_req_ready       (mb_req_ready),
      .o_req_data        (mb_req_data),
      .i_rsp_valid       (mb_rsp_valid),
      .i_rsp_data        (mb_rsp_data),
      .i_rsp_not_ready   (mb_rsp_not_ready),
      .i_tab_msg_valid   (tab_msg_bx_valid),
      .i_tab_msg         (tab_msg_bx),
      .o_tab_epoch       (tab_epoch_bx)
  );

  // Fast commands and run control
  gr_fcmd #(
      .BUILD(BUILD)
  ) u_fcmd (
      .i_clk            (i_clk_bx),
      .i_rst_n          (bx_rst_n),
      .i_fcmd           (i_fcmd),
      .i_run            (direct_cfg.run),
      .i_cal_en         (direct_cfg.cal_en),
      .i_pwr_force      (direct_cfg.pwr_force),
      .i_bc0_offset     (direct_cfg.bc0_offset),
      .i_start_acq      (i_start_acq),
      .i_start_conv_n   (i_start_conv_n),
      .i_fe_settle      (bx_cfg.fe_settle),
      .i_adc_settle     (bx_cfg.adc_settle),
      .i_hit_any        (hit_any),
      .i_col_sat        (col_sat),
      .i_event_end      (event_end),
      .i_chain_dropping (i_chain_dropping),
      .i_sreset_done    (sreset_done),
      .i_token          (i_token),
      .i_end_readout    (i_end_readout),
      .i_token_wrong    (i_token_wrong),
      .o_ts             (ts),
      .o_bcid           (bcid),
      .o_dec            (dec),
      .o_evnum          (evnum),
      .o_running        (running),
      .o_boundary       (boundary),
      .o_jump_valid     (jump_valid),
      .o_jump_ts        (jump_ts),
      .o_jump_prev_bcid (jump_prev_bcid),
      .o_cmd_error      (cmd_error),
      .o_cnt_sec        (cnt_sec),
      .o_cnt_ded        (cnt_ded),
      .o_cal_pulse      (o_cal_pulse),
      .o_pwr_analog     (o_pwr_analog),
      .o_pwr_adc        (o_pwr_adc),
      .o_pwr_link       (o_pwr_link),
      .o_status_bcid    (status_bcid),
      .o_status_evcount (status_evcount),
      .o_status_orbit   (status_orbit),
      .o_status_running (status_running),
      .o_wrap           (wrap),
      .o_conv_start     (conv_start),
      .o_train_sat      (train_sat),
      .o_map_valid      (map_valid),
      .o_map_lost       (map_lost),
      .o_chip_sat       (o_chip_sat),
      .o_busy           (train_busy),
      .o_phase          (phase),
      .o_cnt_wrong_phase(cnt_wrong_phase),
      .o_status_train   (status_train)
  );

  // Readout of each build. A port cannot depend on BUILD, so both tops see every
  // port, and the other build's readout outputs are tied off here.
  if (BUILD == BUILD_TRAIN) begin : g_train_readout
    logic unused_cont_readout;

    assign o_upf_level = '0;
    assign o_uplink_gap = '0;
    assign o_hold_limit = bx_cfg.hold_limit;
    assign o_train_num = train_num_t'(evnum);
    assign o_map_valid = map_valid;
    assign o_map_lost = map_lost;
    assign unused_cont_readout = ^{upf_r_level, direct_cfg.uplink_gap};

    // Pass the chain's drop to the event builder. It leaves a flop of
    // gr_dchain, so it enters the synchronizer directly.
    assign levels_b2c[LEVEL_CHAIN_DROPPING] = i_chain_dropping;
    assign evb_drop = levels_b2c_core[LEVEL_CHAIN_DROPPING];
  end else begin : g_cont_readout
    logic unused_train_readout;

    assign o_upf_level = upf_r_level;
    assign o_uplink_gap = direct_cfg.uplink_gap;
    assign o_hold_limit = '0;
    assign o_train_num = '0;
    assign o_map_valid = 1'b0;
    assign o_map_lost = 1'b0;
    assign evb_drop = 1'b0;
    assign unused_train_readout = ^{bx_cfg.hold_limit, map_valid, map_lost};
  end

  // Discriminator capture
  gr_trig #(
      .CHANNELS(CHANNELS)
  ) u_trig (
      .i_clk           (i_clk_bx),
      .i_rst_n         (bx_srst_n),
      .i_disc          (disc_wide),
      .i_gain          (gain_wide),
      .i_ext_trig      (i_ext_trig),
      .i_trig_valid    (i_trig_valid),
      .i_ch_mask       (bx_cfg.ch_mask),
      .i_ext_en        (bx_cfg.ext_trig_en),
      .i_valid_en      (bx_cfg.valid_en),
      .i_automask_en   (bx_cfg.automask_en),
      .i_rate_window   (bx_cfg.rate_window),
      .i_rate_limit    (bx_cfg.rate_limit),
      .i_automask_clear(automask_clear),
      .i_running       (running),
      .o_hit           (hit),
      .o_gain          (hit_gain),
      .o_hit_any       (hit_any),
      .o_automask      (automask),
      .o_cnt_automask_n(cnt_automask_n)
  );

  // Column manager
  gr_colmgr #(
      .BUILD   (BUILD),
      .CHANNELS(CHANNELS),
      .COLUMNS (COLUMNS)
  ) u_colmgr (
      .i_clk           (i_clk_bx),
      .i_rst_n         (bx_srst_n),
      .i_hit           (hit),
      .i_gain          (hit_gain),
      .i_hit_any       (hit_any),
      .i_noise_veto    (i_noise_veto),
      .i_ts            (ts),
      .i_bcid          (bcid),
      .i_wrap          (wrap),
      .i_running       (running),
      .i_depth         (bx_cfg.depth),
      .i_release       (release_mask),
      .i_sent_valid    (sent_valid),
      .i_sent_col      (sent_col),
      .i_ret_valid     (ret_r_valid),
      .o_ret_ready     (ret_r_ready),
      .i_ret_data      (ret_r_data),
      .i_quiesce       (bx_quiesce),
      .i_free_core_cols(bx_free_core_cols),
      .i_rd_col        (l1m_rd_col),
      .o_rd_bcid       (l1m_rd_bcid),
      .o_rd_wrap       (l1m_rd_wrap),
      .o_rd_hit        (l1m_rd_hit),
      .o_rd_gain       (l1m_rd_gain),
      .o_col_sel_en    (o_col_sel_en),
      .o_col_sel       (col_sel),
      .o_col_erase     (col_erase),
      .o_chip_sat      (col_sat),
      .o_commit_valid  (commit_valid),
      .o_commit_col    (commit_col),
      .o_blind_hit     (blind_hit),
      .o_cnt_blind     (cnt_blind),
      .o_cnt_veto      (cnt_veto),
      .o_event_end     (event_end),
      .o_free_count    (free_count),
      .o_cnt_dropped   (cnt_dropped),
      .o_fmsg_valid    (fmsg_w_valid),
      .o_fmsg          (fmsg_w_data),
      .i_fmsg_ready    (fmsg_w_ready),
      .i_fmsg_stop     (core_in_reset)
  );

  assign o_col_sel   = col_sel[$clog2(COLUMNS)-1:0];
  assign o_col_erase = col_erase[COLUMNS-1:0];

  // Accept matching
  gr_l1m #(
      .BUILD   (BUILD),
      .CHANNELS(CHANNELS),
      .COLUMNS (COLUMNS)
  ) u_l1m (
      .i_clk           (i_clk_bx),
      .i_rst_n         (bx_srst_n),
      .i_hard_rst_n    (bx_rst_n),
      .i_ts            (ts),
      .i_bcid          (bcid),
      .i_dec           (dec),
      .i_evnum         (evnum),
      .i_running       (running),
      .i_boundary      (boundary),
      .i_jump_valid    (jump_valid),
      .i_jump_ts       (jump_ts),
      .i_jump_prev_bcid(jump_prev_bcid),
      .i_cmd_error     (cmd_error),
      .i_commit_valid  (commit_valid),
      .i_commit_col    (commit_col),
      .i_blind_hit     (blind_hit),
      .o_rd_col        (l1m_rd_col),
      .i_rd_bcid       (l1m_rd_bcid),
      .i_rd_wrap       (l1m_rd_wrap),
      .i_rd_hit        (l1m_rd_hit),
      .i_rd_gain       (l1m_rd_gain),
      .i_latency       (bx_cfg.latency),
      .i_window        (bx_cfg.window),
      .i_aq_high_water (bx_cfg.aq_high_water),
      .i_cfg_load      (cfg_load),
      .i_core_cfg      (core_cfg),
      .i_quiesce       (bx_quiesce),
      .i_sreset_done   (sreset_done),
      .o_s_valid       (b2c_w_valid),
      .i_s_ready       (b2c_w_ready),
      .o_s_data        (b2c_w_data),
      .o_release       (release_mask),
      .o_sent_valid    (sent_valid),
      .o_sent_col      (sent_col),
      .o_aq_busy       (aq_busy),
      .o_cnt_overflow  (cnt_overflow),
      .o_aq_level      (aq_level),
      .i_conv_start    (conv_start),
      .i_train_sat     (train_sat),
      .i_map_lost      (map_lost)
  );

  // Busy
  if (BUILD == BUILD_TRAIN) begin : g_train_busy
    logic unused_queue_busy;

    // Take busy from the sequencer, because the accept queue and the
    // derandomizer level stay low in this build
    assign o_busy = train_busy;
    assign unused_queue_busy = aq_busy | derand_hw_bx;
  end else begin : g_cont_busy
    logic unused_train_busy;

    always_ff @(posedge i_clk_bx) begin
      if (!bx_rst_n) begin
        o_busy <= 1'b0;
      end else begin
        o_busy <= aq_busy | derand_hw_bx;
      end
    end

    assign unused_train_busy = train_busy;
  end

  // Wilkinson conversion
  gr_wilk #(
      .BUILD   (BUILD),
      .CHANNELS(CHANNELS),
      .COLUMNS (COLUMNS)
  ) u_wilk (
      .i_clk            (i_clk_core),
      .i_rst_n          (core_srst_n),
      .i_s_valid        (b2c_r_valid),
      .o_s_ready        (b2c_r_ready),
      .i_s_data         (b2c_r_data),
      .i_cmp            (cmp_wide),
      .i_cmp_low        (cmp_low_wide),
      .i_abort          (core_abort),
      .i_evb_room       (evb_room),
      .i_drain_ready    (ped_drain_ready),
      .o_rd_col_en      (o_rd_col_en),
      .o_rd_col         (rd_col),
      .o_rd_time        (o_rd_time),
      .o_ramp_reset     (o_ramp_reset),
      .o_ramp_start     (o_ramp_start),
      .o_ramp_range     (o_ramp_range),
      .o_rd_dual        (o_rd_dual),
      .o_c_valid        (wilk_c_valid),
      .i_c_ready        (wilk_c_ready),
      .o_c_data         (wilk_c_data),
      .o_cnt_timeout    (fault_pulse[FAULT_TIMEOUT]),
      .o_cnt_stuck      (fault_pulse[FAULT_STUCK]),
      .o_cnt_gain_low   (fault_pulse[COUNT_GAIN_LOW]),
      .i_fine_done      (fine_done),
      .o_stamp_req_valid(stamp_req_valid),
      .o_stamp_req      (stamp_req),
      .i_stamp_req_ready(stamp_req_ready),
      .i_stamp_rsp_valid(stamp_rsp_valid),
      .i_stamp_rsp      (stamp_rsp),
      .o_cnt_no_stamp   (cnt_no_stamp)
  );

  assign o_rd_col = rd_col[$clog2(COLUMNS)-1:0];

  // Ignore the column lines above a narrower build
  if ($clog2(COLUMNS) < COL_W) begin : g_narrow_rd_col
    logic unused_rd_col;
    assign unused_rd_col = ^rd_col[COL_W-1:$clog2(COLUMNS)];
  end

  if (COLUMNS < COL_MAX) begin : g_narrow_col_erase
    logic unused_col_erase;
    assign unused_col_erase = ^col_erase[COL_MAX-1:COLUMNS];
  end

  // Pedestals
  assign ped_drain_ready = wilk_c_ready;

  gr_ped #(
      .BUILD   (BUILD),
      .CHANNELS(CHANNELS)
  ) u_ped (
      .i_clk          (i_clk_core),
      .i_rst_n        (core_srst_n),
      .i_hard_rst_n   (core_rst_n),
      .i_c_valid      (wilk_c_valid),
      .o_c_ready      (wilk_c_ready),
      .i_c_data       (wilk_c_data),
      .o_c_valid      (ped_c_valid),
      .i_c_ready      (ped_c_ready),
      .o_c_data       (ped_c_data),
      .i_abort        (core_abort),
      .i_mreq_valid   (ped_mreq_valid),
      .i_mreq_data    (mb_creq_data),
      .o_mrsp_valid   (ped_mrsp_valid),
      .o_mrsp_data    (ped_mrsp_data),
      .i_evt_built    (evt_built),
      .i_evt_truncated(evt_truncated),
      .o_cnt_stale    (fault_pulse[FAULT_STALE]),
      .i_scan_req     (ped_scan_req),
      .i_scan_index   (ped_scan_index),
      .o_scan_valid   (ped_scan_valid),
      .o_scan_data    (ped_scan_data),
      .o_table_write  (ped_table_write)
  );

  // Table signature
  gr_tabcrc #(
      .BUILD   (BUILD),
      .CHANNELS(CHANNELS)
  ) u_tabcrc (
      .i_clk           (i_clk_core),
      .i_rst_n         (core_srst_n),
      .i_hard_rst_n    (core_rst_n),
      .o_ped_scan_req  (ped_scan_req),
      .o_ped_scan_index(ped_scan_index),
      .i_ped_scan_valid(ped_scan_valid),
      .i_ped_scan_data (ped_scan_data),
      .o_tp_scan_index (tp_scan_index),
      .i_tp_scan_data  (tp_scan_data),
      .i_ped_write     (ped_table_write),
      .i_tp_write      (tp_table_write),
      .o_msg_valid     (tab_msg_valid),
      .i_msg_ready     (tab_msg_ready),
      .o_msg           (tab_msg),
      .i_epoch         (tab_epoch)
  );

  // Event builder
  gr_evb #(
      .BUILD   (BUILD),
      .CHANNELS(CHANNELS),
      .COLUMNS (COLUMNS)
  ) u_evb (
      .i_clk          (i_clk_core),
      .i_rst_n        (core_srst_n),
      .i_c_valid      (ped_c_valid),
      .o_c_ready      (ped_c_ready),
      .i_c_data       (ped_c_data),
      .i_abort        (core_abort),
      .i_drop         (evb_drop),
      .o_room         (evb_room),
      .o_r_valid      (ret_w_valid),
      .i_r_ready      (ret_w_ready),
      .o_r_data       (ret_w_data),
      .o_u_valid      (upf_w_valid),
      .i_u_ready      (upf_w_ready),
      .o_u_data       (upf_w_data),
      .o_derand_hw    (derand_hw),
      .o_evt_built    (evt_built),
      .o_evt_truncated(evt_truncated)
  );

  // Trigger primitives
  if (BUILD == BUILD_CONT) begin : g_tp
    chmask_t mask_r;
    logic tp_target;
    logic tp_mreq_valid;
    logic tp_mrsp_valid;
    ind_rsp_t tp_mrsp_data;

    // Register the masks once before they cross, so that each level comes from a flop
    always_ff @(posedge i_clk_bx) begin
      if (!bx_rst_n) begin
        mask_r <= '0;
      end else begin
        mask_r <= bx_cfg.ch_mask | automask;
      end
    end

    assign levels_b2c = mask_r;

    // Send indirect target 3 to gr_tp. The mailbox carries one access at a
    // time, so the two answers never meet. An answer during an abort is
    // dropped, because the mailbox's core side is cleared then.
    assign tp_target = mb_creq_data.target == IND_TP_SETTINGS;
    assign ped_mreq_valid = mb_creq_valid && !tp_target;
    assign tp_mreq_valid = mb_creq_valid && tp_target;
    assign mb_crsp_valid = ped_mrsp_valid || (tp_mrsp_valid && !core_abort);
    assign mb_crsp_data = tp_mrsp_valid ? tp_mrsp_data : ped_mrsp_data;

    gr_tp #(
        .CHANNELS(CHANNELS)
    ) u_tp (
        .i_clk        (i_clk_core),
        .i_rst_n      (core_srst_n),
        .i_hard_rst_n (core_rst_n),
        .i_disc       (i_disc),
        .i_ts         (tp_core_ts),
        .i_mask       (levels_b2c_core[CHANNELS-1:0]),
        .i_mreq_valid (tp_mreq_valid),
        .i_mreq_data  (mb_creq_data),
        .o_mrsp_valid (tp_mrsp_valid),
        .o_mrsp_data  (tp_mrsp_data),
        .i_scan_index (tp_scan_index),
        .o_scan_data  (tp_scan_data),
        .o_table_write(tp_table_write),
        .o_res_valid  (tp_w_valid),
        .o_res_slot   (tp_w_slot),
        .o_res_data   (tp_w_data),
        .o_cnt_lost   (fault_pulse[COUNT_TP_LOST])
    );

    gr_tplink u_tplink (
        .i_clk        (i_clk_bx),
        .i_rst_n      (bx_srst_n),
        .i_hard_rst_n (bx_rst_n),
        .i_ctrl       (tp_ctrl),
        .i_bcid       (bcid[TP_BCID_W-1:0]),
        .o_ts_gray    (tp_ts_gray),
        .o_rd_slot    (tp_r_slot),
        .i_rd_data    (tp_r_data),
        .o_tp_data    (o_tp_data),
        .o_cnt_missing(tp_missing)
    );

    assign tp_lost_step = fault_step[COUNT_TP_LOST];

    if (CHANNELS < CH_MAX) begin : g_narrow_mask
      logic unused_mask;
      assign unused_mask = ^levels_b2c_core[CH_MAX-1:CHANNELS];
    end
  end else begin : g_no_tp
    logic unused_tp;

    // Leave every indirect target to gr_ped, which answers target 3 with ERROR
    assign ped_mreq_valid = mb_creq_valid;
    assign mb_crsp_valid = ped_mrsp_valid;
    assign mb_crsp_data = ped_mrsp_data;

    assign tp_ts_gray = '0;
    assign tp_w_valid = 1'b0;
    assign tp_w_slot = '0;
    assign tp_w_data = '0;
    assign tp_r_slot = '0;
    assign tp_lost_step = '0;
    assign tp_missing = 1'b0;
    assign o_tp_data = TP_IDLE_WORD;
    assign tp_scan_data = '0;
    assign tp_table_write = 1'b0;
    assign unused_tp = ^{tp_core_ts, tp_r_data, tp_ctrl, tp_scan_index};
  end

  // Fine time stamps
  if (BUILD == BUILD_CONT) begin : g_fine
    logic fine_locked;

    gr_fine u_fine (
        .i_clk             (i_clk_core),
        .i_rst_n           (core_srst_n),
        .i_fine_ready      (i_fine_ready),
        .i_fine_taps       (i_fine_taps),
        .i_fine_coarse_rise(i_fine_coarse_rise),
        .i_fine_coarse_fall(i_fine_coarse_fall),
        .i_fine_lock       (i_fine_lock),
        .o_fine_sel        (o_fine_sel),
        .o_fine_clear      (o_fine_clear),
        .o_fine_clear_sel  (o_fine_clear_sel),
        .o_fine_count_rise (o_fine_count_rise),
        .o_fine_count_fall (o_fine_count_fall),
        .i_core_ts         (tp_core_ts),
        .i_msg_valid       (fmsg_r_valid),
        .o_msg_ready       (fmsg_r_ready),
        .i_msg             (fmsg_r_data),
        .i_rd_req_valid    (stamp_req_valid),
        .o_rd_req_ready    (stamp_req_ready),
        .i_rd_req          (stamp_req),
        .o_rd_rsp_valid    (stamp_rsp_valid),
        .o_rd_rsp          (stamp_rsp),
        .o_col_done        (fine_done),
        .o_locked          (fine_locked),
        .o_cnt_bad_taps    (fault_pulse[COUNT_FINE+FCNT_BAD_TAPS]),
        .o_cnt_no_bunch    (fault_pulse[COUNT_FINE+FCNT_NO_BUNCH]),
        .o_cnt_lock_loss   (fault_pulse[COUNT_FINE+FCNT_LOCK_LOSS])
    );

    assign fault_pulse[COUNT_FINE+FCNT_NO_STAMP] = cnt_no_stamp;
    assign levels_c2b[LEVEL_FINE_LOCK] = fine_locked;
    assign status_fine_lock = levels_c2b_bx[LEVEL_FINE_LOCK];
    assign fine_step = fault_step[COUNT_FINE+:FCNT_COUNT];
  end else begin : g_no_fine
    logic unused_fine;

    assign o_fine_sel = '0;
    assign o_fine_clear = 1'b0;
    assign o_fine_clear_sel = '0;
    assign o_fine_count_rise = '0;
    assign o_fine_count_fall = '0;
    assign fmsg_r_ready = 1'b0;
    assign fine_done = '1;
    assign stamp_req_ready = 1'b0;
    assign stamp_rsp_valid = 1'b0;
    assign stamp_rsp = '0;
    assign status_fine_lock = 1'b0;
    assign fine_step = '0;
    assign unused_fine = ^{i_fine_ready, i_fine_taps, i_fine_coarse_rise, i_fine_coarse_fall,
                           i_fine_lock, fmsg_w_valid, fmsg_w_data, fmsg_r_valid, fmsg_r_data,
                           stamp_req_valid, stamp_req, cnt_no_stamp};
  end

`ifndef SYNTHESIS
  // Core invariants
  property p_col_sel_in_range;
    @(posedge i_clk_bx) disable iff (!bx_rst_n) o_col_sel_en |-> (int'(col_sel) < COLUMNS);
  endproperty
  a_col_sel_in_range :
  assert property (p_col_sel_in_range);

  // A column fault count steps by at most 7 in a bunch period, so its
  // narrower counter input loses nothing in the train build
  if (COUNT_W > FAULT_COUNT_W) begin : g_fault_checks
    for (genvar fault = 0; fault < FAULTS; fault++) begin : g_fault
      a_fault_step_fits :
      assert property (@(posedge i_clk_bx) disable iff (!bx_rst_n)
          fault_step[fault][COUNT_W-1:FAULT_COUNT_W] == '0);
    end
  end

  if (BUILD == BUILD_CONT) begin : g_tp_checks
    a_one_answer :
    assert property (@(posedge i_clk_core) disable iff (!core_rst_n)
        !(ped_mrsp_valid && g_tp.tp_mrsp_valid));

    // The column messages carry gr_fcmd's count, which the core copy follows
    a_ts_matches_link :
    assert property (@(posedge i_clk_bx) disable iff (!bx_rst_n) tp_ts_gray == (ts ^ (ts >> 1)))
    else $error("gr_core: bunch count apart from the count of the trigger-primitive link");
  end
`endif

endmodule
