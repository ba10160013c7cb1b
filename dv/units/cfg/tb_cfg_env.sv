// Configuration unit testbench

`timescale 1ns / 1ps

module tb_cfg_env
  import gr_pkg::*;
#(
    parameter build_e BUILD = BUILD_CONT,
    parameter int CHANNELS = CONT_CHANNELS,
    parameter int COLUMNS = CONT_COLUMNS
);

  localparam bit TRAIN = BUILD == BUILD_TRAIN;

  // Fast mode with the 40 MHz bunch clock, standard mode with the 5 MHz one
  localparam real PERIOD = TRAIN ? 200.0 : 25.0;
  localparam real T_LOW = TRAIN ? 4700.0 : 1300.0;
  localparam real T_HIGH = TRAIN ? 5300.0 : 1200.0;
  localparam real T_SU_DAT = TRAIN ? 250.0 : 100.0;
  localparam real T_HD_STA = TRAIN ? 4000.0 : 600.0;
  localparam real T_SU_STA = TRAIN ? 4700.0 : 600.0;
  localparam real T_SU_STO = TRAIN ? 4000.0 : 600.0;
  localparam real T_BUF = TRAIN ? 4700.0 : 1300.0;
  localparam real T_VD_DAT = TRAIN ? 3450.0 : 900.0;
  localparam real T_RISE = TRAIN ? 1000.0 : 300.0;

  // Bunch clocks allowed from a bus condition to its effect
  localparam int LIMIT = 16;
  localparam int RING = 1 << 17;
  localparam int COPIES = 3;
  localparam int FINE_COUNTS_PER_BUNCH = 10;
  localparam int GAIN_COUNTS_PER_BUNCH = TRAIN ? 77 : 10;
  localparam int COUNTER_SPAN = int'(GR_REG_CNT_GAIN_LOW) + 2 - int'(GR_REG_CNT_FCMD_SEC);
  localparam logic [63:0] CHANNEL_MASK = (CHANNELS == 64) ? '1 : ((64'd1 << CHANNELS) - 1);

  // ---------------------------------------------------------------------------
  // Register map of the specification

  typedef enum int {
    ACC_RO,
    ACC_RW,
    ACC_W1S,
    ACC_W1C,
    ACC_WC
  } access_e;

  typedef struct {
    logic [7:0]  addr;
    string       name;
    int          bits;
    logic [63:0] reset;
    access_e     access;
  } reg_t;

  reg_t map[$];
  int entry_of[256];
  int offset_of[256];

  // Bits of a RW register that are not stored and read 0
  logic [63:0] read_zero[string] = '{"GAIN_CTRL": 64'h000C};

  // Fields checked against their history: the counters and these
  string latched_names[$] = '{
      "AUTOMASK", "BCID", "EVENT_COUNT", "ORBIT", "FREE_COLUMNS", "AQ_LEVEL", "TRAIN_PHASE",
      "CRC_STATUS", "REG_CRC", "REG_CRC_PASSES", "TAB_CRC_PASSES", "TAB_CRC"
  };
  int latched_slot[int];
  int latched_entries[$];
  int counter_entries[$];

  // ---------------------------------------------------------------------------
  // DUT ports

  bit clk = 1'b0;
  bit rst_n = 1'b0;
  logic [7:0] chip_id;
  logic [6:0] target_address;
  bit boundary = 1'b0;
  chmask_t automask = '0;
  bcid_t status_bcid = '0;
  evnum_t status_evcount = '0;
  logic [ORBIT_W-1:0] status_orbit = '0;
  bit status_running = 1'b0;
  bit status_busy = 1'b0;
  bit status_sreset = 1'b0;
  bit core_in_reset = 1'b0;
  bit status_train = 1'b0;
  ncol_t free_count = '0;
  logic [AQ_LEVEL_W-1:0] aq_level = '0;
  train_phase_e train_phase = PHASE_IDLE;
  bit cnt_sec = 1'b0;
  bit cnt_ded = 1'b0;
  bit cnt_blind = 1'b0;
  bit cnt_overflow = 1'b0;
  bit cnt_veto = 1'b0;
  logic [CH_W:0] cnt_automask_n = '0;
  fault_count_t cnt_timeout = '0;
  fault_count_t cnt_stuck = '0;
  bit cnt_truncated = 1'b0;
  bit cnt_wrong_phase = 1'b0;
  bit cnt_lost_valid = 1'b0;
  logic [15:0] cnt_lost_count = '0;
  bit cnt_frame = 1'b0;
  fault_count_t cnt_ped_stale = '0;
  bit cnt_dropped_hits = 1'b0;
  fault_count_t cnt_tp_lost = '0;
  bit cnt_tp_missing = 1'b0;
  bit fine_lock = 1'b0;
  fault_count_t [FCNT_COUNT-1:0] cnt_fine = '0;
  pulse_count_t cnt_gain_low = '0;
  tp_ctrl_t tp_ctrl;
  bit req_ready = 1'b0;
  bit rsp_valid = 1'b0;
  ind_rsp_t rsp_data = '0;
  bit rsp_not_ready = 1'b0;
  bit tab_msg_valid = 1'b0;
  tab_msg_t tab_msg = '0;

  logic sda_oe;
  bx_cfg_t bx_cfg;
  core_cfg_t core_cfg;
  logic cfg_load;
  direct_cfg_t direct;
  chmask_t automask_clear;
  logic sreq_bx;
  logic sreq_core;
  logic req_valid;
  ind_req_t req_data;
  logic tab_epoch;

  // Bus: open drain with pull-ups, spikes added on the DUT side only
  logic master_scl;
  logic master_sda;
  logic scl_spike;
  logic sda_spike;
  logic sda_bus;

  assign sda_bus = master_sda && !sda_oe;

  always #(PERIOD / 2.0) clk = ~clk;

  gr_cfg #(
      .BUILD   (BUILD),
      .CHANNELS(CHANNELS),
      .COLUMNS (COLUMNS)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_scl             (master_scl ^ scl_spike),
      .i_sda             (sda_bus ^ sda_spike),
      .o_sda_oe          (sda_oe),
      .i_chip_id         (chip_id),
      .i_boundary        (boundary),
      .o_bx_cfg          (bx_cfg),
      .o_core_cfg        (core_cfg),
      .o_cfg_load        (cfg_load),
      .o_direct          (direct),
      .o_tp_ctrl         (tp_ctrl),
      .o_automask_clear  (automask_clear),
      .o_sreq_bx         (sreq_bx),
      .o_sreq_core       (sreq_core),
      .i_automask        (automask),
      .i_status_bcid     (status_bcid),
      .i_status_evcount  (status_evcount),
      .i_status_orbit    (status_orbit),
      .i_status_running  (status_running),
      .i_status_busy     (status_busy),
      .i_status_sreset   (status_sreset),
      .i_core_in_reset   (core_in_reset),
      .i_status_train    (status_train),
      .i_free_count      (free_count),
      .i_aq_level        (aq_level),
      .i_train_phase     (train_phase),
      .i_cnt_sec         (cnt_sec),
      .i_cnt_ded         (cnt_ded),
      .i_cnt_blind       (cnt_blind),
      .i_cnt_overflow    (cnt_overflow),
      .i_cnt_veto        (cnt_veto),
      .i_cnt_automask_n  (cnt_automask_n),
      .i_cnt_timeout     (cnt_timeout),
      .i_cnt_stuck       (cnt_stuck),
      .i_cnt_truncated   (cnt_truncated),
      .i_cnt_wrong_phase (cnt_wrong_phase),
      .i_cnt_lost_valid  (cnt_lost_valid),
      .i_cnt_lost_count  (cnt_lost_count),
      .i_cnt_frame       (cnt_frame),
      .i_cnt_ped_stale   (cnt_ped_stale),
      .i_cnt_dropped_hits(cnt_dropped_hits),
      .i_cnt_tp_lost     (cnt_tp_lost),
      .i_cnt_tp_missing  (cnt_tp_missing),
      .i_status_fine_lock(fine_lock),
      .i_cnt_fine        (cnt_fine),
      .i_cnt_gain_low    (cnt_gain_low),
      .o_req_valid       (req_valid),
      .i_req_ready       (req_ready),
      .o_req_data        (req_data),
      .i_rsp_valid       (rsp_valid),
      .i_rsp_data        (rsp_data),
      .i_rsp_not_ready   (rsp_not_ready),
      .i_tab_msg_valid   (tab_msg_valid),
      .i_tab_msg         (tab_msg),
      .o_tab_epoch       (tab_epoch)
  );

  tb_cfg_i2c_master #(
      .T_LOW   (T_LOW),
      .T_HIGH  (T_HIGH),
      .T_SU_DAT(T_SU_DAT),
      .T_HD_STA(T_HD_STA),
      .T_SU_STA(T_SU_STA),
      .T_SU_STO(T_SU_STO),
      .T_BUF   (T_BUF),
      .T_VD_DAT(T_VD_DAT),
      .T_RISE  (T_RISE)
  ) u_master (
      .o_scl      (master_scl),
      .o_sda      (master_sda),
      .o_scl_spike(scl_spike),
      .o_sda_spike(sda_spike),
      .i_sda      (sda_bus),
      .i_target_oe(sda_oe)
  );

  // ---------------------------------------------------------------------------
  // Models

  int errors = 0;
  int checks = 0;
  longint watchdog_cycles = 10_000_000;
  longint cycle = 0;
  string test_name;

  // Register bytes as written, and CTRL as applied after the last STOP
  logic [7:0] rw_model[256];
  logic [2:0] ctrl_applied;

  // Shadows expected since the last load
  bx_cfg_t bx_expected;
  core_cfg_t core_expected;
  tp_ctrl_t tp_expected = TP_CTRL_RESET;
  tp_ctrl_t tp_ctrl_before = TP_CTRL_RESET;
  bit tp_ctrl_checked = 1'b0;
  bit boundary_owed = 1'b0;
  realtime boundary_time = 0.0;
  int loads = 0;

  // Soft-reset bits waiting for their STOP, and requests seen
  logic [1:0] sreset_pending = '0;
  logic [1:0] sreset_expected = '0;
  int sreq_pulses = 0;

  // Automatic masks cleared by the DUT, as gr_trig would
  chmask_t automask_clear_seen = '0;
  chmask_t automask_set = '0;
  chmask_t automask_clears_expected[$];

  // Indirect window
  logic [1:0] ind_pending = '0;
  bit ind_busy = 1'b0;
  bit ind_not_ready = 1'b0;
  bit ind_error = 1'b0;
  realtime ind_busy_from = 0.0;
  realtime ind_busy_until = 0.0;
  ind_req_t ind_expected[$];
  ind_req_t ind_outstanding;
  bit responder_busy = 1'b0;
  longint response_due = -1;
  ind_rsp_t response_next;
  bit response_not_ready;
  bit core_down = 1'b0;
  int response_delay_min = 2;
  int response_delay_max = 200;
  int ready_pct = 70;
  int requests = 0;
  logic [63:0] core_table[int];

  // Counter traffic and the history of every latched field
  bit traffic = 1'b0;
  bit flood = 1'b0;
  int pulse_pct = 20;
  longint unsigned cumulative[$];
  longint unsigned history[][];
  longint unsigned clear_bases[][$];
  int slot_automask;
  int slot_bcid;
  int slot_evcount;
  int slot_orbit;
  int slot_free;
  int slot_aq;
  int slot_phase;

  // Interpolator lock level and fine counts
  bit lock_history[RING];
  bit lock_churn = 1'b0;
  bit fine_flood = 1'b0;
  int fine_ctrl_boundaries = 0;
  int fine_saturated_reads = 0;
  int fine_lock_high_reads = 0;
  int fine_lock_low_reads = 0;
  int fine_train_zero_reads = 0;

  // Gain selection
  bit gain_flood = 1'b0;
  int gain_ctrl_boundaries = 0;
  int gain_saturated_reads = 0;

  // ---------------------------------------------------------------------------
  // Map

  function automatic void add(logic [7:0] addr, string name, int bits, logic [63:0] reset, access_e access);
    reg_t entry;
    entry.addr = addr;
    entry.name = name;
    entry.bits = bits;
    entry.reset = reset;
    entry.access = access;
    map.push_back(entry);
  endfunction

  function automatic void build_map();
    add(8'h00, "CHIP_ID", 8, 64'(chip_id), ACC_RO);
    add(8'h01, "BUILD_INFO", 8, TRAIN ? 64'h81 : 64'h01, ACC_RO);
    add(8'h02, "CTRL", 3, 0, ACC_RW);
    add(8'h03, "SOFT_RESET", 2, 0, ACC_W1S);
    add(8'h04, "LATENCY", 8, 128, ACC_RW);
    add(8'h05, "WINDOW", 2, 0, ACC_RW);
    add(8'h06, "DEPTH", 6, TRAIN ? 16 : 32, ACC_RW);
    add(8'h07, "TRIG_CTRL", 3, 0, ACC_RW);
    add(8'h08, "BC0_OFFSET", 12, 0, ACC_RW);
    add(8'h0A, "RATE_WINDOW", 16, 40000, ACC_RW);
    add(8'h0C, "RATE_LIMIT", 16, 1000, ACC_RW);
    add(8'h0E, "AQ_HIGH_WATER", 5, 12, ACC_RW);
    add(8'h0F, "UPLINK_GAP", 8, 1, ACC_RW);
    add(8'h10, "CH_MASK", 64, 0, ACC_RW);
    add(8'h18, "AUTOMASK", 64, 0, ACC_W1C);
    add(8'h20, "RESOLUTION", 4, 12, ACC_RW);
    add(8'h21, "RAMP_RESET", 8, 40, ACC_RW);
    add(8'h22, "RAMP_SETTLE", 8, 40, ACC_RW);
    add(8'h23, "PED_CTRL", 4, 0, ACC_RW);
    add(8'h24, "TRUNC_LIMIT", 9, 511, ACC_RW);
    add(8'h26, "DERAND_HW", 9, 384, ACC_RW);
    add(8'h28, "FE_SETTLE", 16, 10, ACC_RW);
    add(8'h2A, "ADC_SETTLE", 16, 6, ACC_RW);
    add(8'h2C, "HOLD_LIMIT", 16, 20000, ACC_RW);
    if (!TRAIN) add(8'h2E, "TP_CTRL", 14, 64'h2800, ACC_RW);
    add(8'h30, "IND_ADDR", 16, 0, ACC_RW);
    add(8'h32, "IND_DATA", 64, 0, ACC_RW);
    add(8'h3A, "IND_CMD", 2, 0, ACC_W1S);
    add(8'h3B, "IND_STATUS", 3, 0, ACC_RO);
    if (!TRAIN) add(8'h3C, "FINE_CTRL", 1, 0, ACC_RW);
    add(8'h3E, "GAIN_CTRL", 16, 64'(GAIN_CTRL_RESET), ACC_RW);
    add(8'h40, "BCID", 12, 0, ACC_RO);
    add(8'h42, "EVENT_COUNT", 24, 0, ACC_RO);
    add(8'h45, "ORBIT", 16, 0, ACC_RO);
    add(8'h47, "STATUS", TRAIN ? 5 : 6, 0, ACC_RO);
    add(8'h48, "FREE_COLUMNS", 6, 0, ACC_RO);
    add(8'h49, "AQ_LEVEL", 5, 0, ACC_RO);
    add(8'h4A, "TRAIN_PHASE", 3, 0, ACC_RO);
    add(8'h50, "CNT_FCMD_SEC", 16, 0, ACC_WC);
    add(8'h52, "CNT_FCMD_DED", 16, 0, ACC_WC);
    add(8'h54, "CNT_BLIND", 16, 0, ACC_WC);
    add(8'h56, "CNT_OVERFLOW", 16, 0, ACC_WC);
    add(8'h58, "CNT_VETO", 16, 0, ACC_WC);
    add(8'h5A, "CNT_AUTOMASK", 16, 0, ACC_WC);
    add(8'h5C, "CNT_CONV_TIMEOUT", 16, 0, ACC_WC);
    add(8'h5E, "CNT_CONV_STUCK", 16, 0, ACC_WC);
    add(8'h60, "CNT_TRUNCATED", 16, 0, ACC_WC);
    add(8'h62, "CNT_WRONG_PHASE", 16, 0, ACC_WC);
    add(8'h64, "CNT_SRESET_LOST", 16, 0, ACC_WC);
    add(8'h66, "CNT_FRAMES", 32, 0, ACC_WC);
    add(8'h6A, "CNT_PED_STALE", 16, 0, ACC_WC);
    add(8'h6C, "CNT_DROPPED_HITS", 16, 0, ACC_WC);
    if (!TRAIN) add(8'h6E, "CNT_TP_LOST", 16, 0, ACC_WC);
    if (!TRAIN) add(8'h70, "CNT_TP_MISSING", 16, 0, ACC_WC);
    if (!TRAIN) add(8'h72, "CNT_FINE_BAD_TAPS", 16, 0, ACC_WC);
    if (!TRAIN) add(8'h74, "CNT_FINE_NO_STAMP", 16, 0, ACC_WC);
    if (!TRAIN) add(8'h76, "CNT_FINE_NO_BUNCH", 16, 0, ACC_WC);
    if (!TRAIN) add(8'h78, "CNT_FINE_LOCK_LOSS", 16, 0, ACC_WC);
    add(8'h7A, "CNT_GAIN_LOW", 16, 0, ACC_WC);
    add(8'h7C, "CNT_SEU_REG", 16, 0, ACC_WC);
    add(8'h7E, "CNT_SEU_SHADOW", 16, 0, ACC_WC);
    add(8'h80, "CNT_SHADOW_ERR", 16, 0, ACC_WC);
    add(8'h82, "CNT_REG_CRC_ERR", 16, 0, ACC_WC);
    add(8'h84, "CNT_TAB_CRC_ERR", 16, 0, ACC_WC);
    add(8'h86, "CRC_CTRL", 2, 0, ACC_RW);
    add(8'h87, "CRC_STATUS", 3, 0, ACC_W1C);
    add(8'h88, "REG_CRC", 32, 0, ACC_RO);
    add(8'h8C, "REG_CRC_REF", 32, 0, ACC_RW);
    add(8'h90, "REG_CRC_PASSES", 8, 0, ACC_RO);
    add(8'h91, "TAB_CRC_PASSES", 8, 0, ACC_RO);
    add(8'h94, "TAB_CRC", 32, 0, ACC_RO);
    add(8'h98, "TAB_CRC_REF", 32, 0, ACC_RW);

    foreach (entry_of[addr]) begin
      entry_of[addr]  = -1;
      offset_of[addr] = 0;
    end
    foreach (map[entry]) begin
      for (int offset = 0; offset < bytes_of(entry); offset++) begin
        entry_of[map[entry].addr+offset]  = entry;
        offset_of[map[entry].addr+offset] = offset;
      end
      if (map[entry].access == ACC_WC) counter_entries.push_back(entry);
      if (map[entry].access == ACC_WC || is_latched_name(map[entry].name)) begin
        latched_slot[entry] = latched_entries.size();
        latched_entries.push_back(entry);
      end
    end
  endfunction

  function automatic bit is_latched_name(string name);
    foreach (latched_names[index]) if (latched_names[index] == name) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int bytes_of(int entry);
    return (map[entry].bits + 7) / 8;
  endfunction

  function automatic logic [7:0] byte_mask(int entry, int offset);
    int bits;
    logic [7:0] unstored;
    bits = map[entry].bits - 8 * offset;
    unstored = read_zero.exists(map[entry].name) ? read_zero[map[entry].name][8*offset+:8] : 8'h00;
    if (bits >= 8) return ~unstored;
    if (bits <= 0) return 8'h00;
    return 8'((1 << bits) - 1) & ~unstored;
  endfunction

  function automatic int find(string name);
    foreach (map[entry]) if (map[entry].name == name) return entry;
    $fatal(1, "no register %s", name);
    return -1;
  endfunction

  function automatic logic [63:0] field(string name);
    int entry;
    logic [63:0] value;
    entry = find(name);
    value = '0;
    for (int offset = 0; offset < bytes_of(entry); offset++) begin
      value[8*offset+:8] = rw_model[map[entry].addr+offset];
    end
    return value;
  endfunction

  // TP_CTRL as the shadow will hold it, with the latency clamped
  function automatic tp_ctrl_t expected_tp();
    tp_ctrl_t value;
    logic [63:0] register;
    if (TRAIN) return TP_CTRL_RESET;
    register = field("TP_CTRL");
    value.enable = register[TP_CTRL_ENABLE];
    value.latency = register[TP_CTRL_LATENCY_LSB+:TP_LAT_W];
    if (value.latency < tp_lat_t'(TP_LAT_MIN)) value.latency = tp_lat_t'(TP_LAT_MIN);
    return value;
  endfunction

  function automatic longint unsigned counter_max(int entry);
    return (longint'(1) << map[entry].bits) - 1;
  endfunction

  function automatic void reset_models();
    foreach (rw_model[addr]) rw_model[addr] = '0;
    foreach (map[entry]) begin
      if (map[entry].access == ACC_RW) begin
        for (int offset = 0; offset < bytes_of(entry); offset++) begin
          rw_model[map[entry].addr+offset] = map[entry].reset[8*offset+:8] & byte_mask(entry, offset);
        end
      end
    end
    ctrl_applied = 3'(field("CTRL"));
    bx_expected = expected_bx();
    core_expected = expected_core();
    tp_expected = expected_tp();
    ind_pending = '0;
    ind_busy = 1'b0;
    ind_not_ready = 1'b0;
    ind_error = 1'b0;
    sreset_pending = '0;
  endfunction

  // Shadow values with the clamps of the map
  function automatic bx_cfg_t expected_bx();
    bx_cfg_t value;
    longint depth;
    logic [2:0] trig;
    value = '0;
    value.latency = 8'(field("LATENCY"));
    if (value.latency == 0) value.latency = 1;
    value.window = 2'(field("WINDOW"));
    depth = longint'(field("DEPTH"));
    if (depth < 4) depth = 4;
    if (depth > COLUMNS) depth = COLUMNS;
    value.depth = ncol_t'(depth);
    trig = 3'(field("TRIG_CTRL"));
    value.ext_trig_en = trig[0];
    value.valid_en = trig[1];
    value.automask_en = trig[2];
    value.rate_window = 16'(field("RATE_WINDOW"));
    if (value.rate_window == 0) value.rate_window = 1;
    value.rate_limit = 16'(field("RATE_LIMIT"));
    value.aq_high_water = 5'(field("AQ_HIGH_WATER"));
    value.ch_mask = field("CH_MASK") & CHANNEL_MASK;
    value.fe_settle = 16'(field("FE_SETTLE"));
    value.adc_settle = 16'(field("ADC_SETTLE"));
    value.hold_limit = 16'(field("HOLD_LIMIT"));
    return value;
  endfunction

  function automatic core_cfg_t expected_core();
    core_cfg_t value;
    longint resolution;
    longint limit;
    logic [3:0] pedestal;
    logic [15:0] gain;
    value = '0;
    value.ch_mask = field("CH_MASK") & CHANNEL_MASK;
    resolution = longint'(field("RESOLUTION"));
    if (resolution < 8) resolution = 8;
    if (resolution > 12) resolution = 12;
    value.res_code = res_t'(resolution - 8);
    value.ramp_reset = 8'(field("RAMP_RESET"));
    if (value.ramp_reset == 0) value.ramp_reset = 1;
    value.ramp_settle = 8'(field("RAMP_SETTLE"));
    pedestal = 4'(field("PED_CTRL"));
    value.ped_sub_en = pedestal[1:0];
    value.ped_sup_en = pedestal[3:2];
    limit = longint'(field("TRUNC_LIMIT"));
    if (limit < 4) limit = 4;
    value.trunc_limit = wcnt_t'(limit);
    value.derand_high_water = wcnt_t'(field("DERAND_HW"));
    value.time_src = TRAIN ? TIME_SRC_WILK : time_src_e'(field("FINE_CTRL") & 1);
    gain = 16'(field("GAIN_CTRL"));
    value.gain_mode = gain_mode_e'(gain[GAIN_CTRL_MODE_LSB+:2]);
    value.gain_switch = code_t'(gain[GAIN_CTRL_SWITCH_LSB+:12]);
    return value;
  endfunction

  function automatic direct_cfg_t expected_direct(logic [2:0] ctrl);
    direct_cfg_t value;
    value = '0;
    value.run = ctrl[0];
    value.cal_en = ctrl[1];
    value.pwr_force = ctrl[2];
    value.bc0_offset = bcid_t'(field("BC0_OFFSET"));
    value.uplink_gap = 8'(field("UPLINK_GAP"));
    if (value.uplink_gap == 0) value.uplink_gap = 1;
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Reporting

  function automatic void fail(string message);
    errors++;
    $error("[%0t] %s: %s", $realtime, test_name, message);
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  // Count a check whose message is formatted only when it fails, for the
  // checks made at every bunch clock
  function automatic bit checked(bit condition);
    checks++;
    return condition;
  endfunction

  function automatic longint cycle_at(realtime at);
    return longint'($floor(at / PERIOD + 0.5));
  endfunction

  // Draw a fine count, up to one per core cycle of a bunch
  function automatic fault_count_t fine_step();
    if ($urandom_range(0, 99) >= pulse_pct) return '0;
    if ($urandom_range(0, 9) == 0) return fault_count_t'($urandom_range(2, FINE_COUNTS_PER_BUNCH));
    return fault_count_t'(1);
  endfunction

  // Draw a low-gain count, up to one per core cycle of a bunch
  function automatic pulse_count_t gain_step();
    if ($urandom_range(0, 99) >= pulse_pct) return '0;
    if ($urandom_range(0, 9) == 0) return pulse_count_t'($urandom_range(2, GAIN_COUNTS_PER_BUNCH));
    return pulse_count_t'(1);
  endfunction

  // Draw a column fault count, now and then several columns in one bunch
  function automatic fault_count_t fault_step();
    if ($urandom_range(0, 99) >= pulse_pct) return '0;
    if ($urandom_range(0, 9) == 0) return fault_count_t'($urandom_range(2, (1 << FAULT_COUNT_W) - 1));
    return fault_count_t'(1);
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus on the bunch clock

  // Counter pulses, status values and automatic masks
  always @(negedge clk) begin
    chmask_t new_masks;
    new_masks = '0;
    if (flood) begin
      {cnt_sec, cnt_ded, cnt_blind, cnt_overflow, cnt_veto} = '1;
      {cnt_timeout, cnt_stuck, cnt_truncated, cnt_wrong_phase} = '1;
      {cnt_frame, cnt_ped_stale, cnt_dropped_hits} = '1;
      {cnt_tp_lost, cnt_tp_missing} = '1;
      cnt_fine = {FCNT_COUNT{fault_count_t'(FINE_COUNTS_PER_BUNCH)}};
      cnt_gain_low = pulse_count_t'(GAIN_COUNTS_PER_BUNCH);
      cnt_automask_n = 7'(CHANNELS);
      cnt_lost_valid = 1'b1;
      cnt_lost_count = 16'hFFFF;
    end else if (traffic) begin
      cnt_sec = $urandom_range(0, 99) < pulse_pct;
      cnt_ded = $urandom_range(0, 99) < pulse_pct;
      cnt_blind = $urandom_range(0, 99) < pulse_pct;
      cnt_overflow = $urandom_range(0, 99) < pulse_pct;
      cnt_veto = $urandom_range(0, 99) < pulse_pct;
      cnt_timeout = fault_step();
      cnt_stuck = fault_step();
      cnt_truncated = $urandom_range(0, 99) < pulse_pct;
      cnt_wrong_phase = $urandom_range(0, 99) < pulse_pct;
      cnt_frame = $urandom_range(0, 99) < pulse_pct;
      cnt_ped_stale = fault_step();
      cnt_dropped_hits = $urandom_range(0, 99) < pulse_pct;
      cnt_tp_lost = fault_step();
      cnt_tp_missing = $urandom_range(0, 99) < pulse_pct;
      foreach (cnt_fine[index]) cnt_fine[index] = fine_step();
      cnt_gain_low = gain_step();
      if ($urandom_range(0, 99) < 3) fine_lock = !fine_lock;
      cnt_automask_n = ($urandom_range(0, 99) < 5) ? 7'($urandom_range(1, CHANNELS)) : '0;
      cnt_lost_valid = $urandom_range(0, 99) < 3;
      cnt_lost_count = 16'($urandom_range(0, 700));
      status_bcid = status_bcid + 1'b1;
      if ($urandom_range(0, 99) < 10) status_evcount = status_evcount + 1'b1;
      if ($urandom_range(0, 99) < 2) status_orbit = status_orbit + 1'b1;
      if ($urandom_range(0, 999) < 5) new_masks[$urandom_range(0, CHANNELS - 1)] = 1'b1;
      if ($urandom_range(0, 99) < 10) free_count = ncol_t'($urandom_range(0, COLUMNS));
      if ($urandom_range(0, 99) < 10) aq_level = 5'($urandom_range(0, AQ_DEPTH));
      if ($urandom_range(0, 99) < 5) train_phase = train_phase_e'($urandom_range(0, 5));
    end else begin
      {cnt_sec, cnt_ded, cnt_blind, cnt_overflow, cnt_veto} = '0;
      {cnt_timeout, cnt_stuck, cnt_truncated, cnt_wrong_phase} = '0;
      {cnt_frame, cnt_ped_stale, cnt_dropped_hits} = '0;
      {cnt_tp_lost, cnt_tp_missing} = '0;
      cnt_fine = '0;
      cnt_gain_low = '0;
      cnt_automask_n = '0;
      cnt_lost_valid = 1'b0;
      cnt_lost_count = 16'($urandom);
    end
    if (fine_flood) cnt_fine = {FCNT_COUNT{fault_count_t'(FINE_COUNTS_PER_BUNCH)}};
    if (gain_flood) cnt_gain_low = pulse_count_t'(GAIN_COUNTS_PER_BUNCH);
    if (lock_churn && $urandom_range(0, 99) < 20) fine_lock = !fine_lock;
    automask = (automask | new_masks | automask_set) & ~automask_clear_seen;
    automask_set = '0;
    automask_clear_seen = '0;
  end

  // Counter steps of the latest edge, in the order of counter_entries. The
  // queue is emptied and filled again at every edge, which costs far less
  // than building a new queue there.
  longint unsigned step[$];

  // Record what the DUT samples at each edge
  always @(posedge clk) begin
    cycle++;
    step.delete();
    step.push_back(64'(cnt_sec));
    step.push_back(64'(cnt_ded));
    step.push_back(64'(cnt_blind));
    step.push_back(64'(cnt_overflow));
    step.push_back(64'(cnt_veto));
    step.push_back(64'(cnt_automask_n));
    step.push_back(64'(cnt_timeout));
    step.push_back(64'(cnt_stuck));
    step.push_back(64'(cnt_truncated));
    step.push_back(64'(cnt_wrong_phase));
    step.push_back(cnt_lost_valid ? 64'(cnt_lost_count) : 64'd0);
    step.push_back(64'(cnt_frame));
    step.push_back(64'(cnt_ped_stale));
    step.push_back(64'(cnt_dropped_hits));
    if (!TRAIN) begin
      step.push_back(64'(cnt_tp_lost));
      step.push_back(64'(cnt_tp_missing));
      step.push_back(64'(cnt_fine[FCNT_BAD_TAPS]));
      step.push_back(64'(cnt_fine[FCNT_NO_STAMP]));
      step.push_back(64'(cnt_fine[FCNT_NO_BUNCH]));
      step.push_back(64'(cnt_fine[FCNT_LOCK_LOSS]));
    end
    step.push_back(64'(cnt_gain_low));
    sig_push_steps();
    foreach (counter_entries[index]) begin
      int slot;
      slot = latched_slot[counter_entries[index]];
      cumulative[index] += step[index];
      history[slot][cycle%RING] = cumulative[index];
      if (!rst_n) clear_bases[slot] = '{cumulative[index]};
    end
    history[slot_automask][cycle%RING] = automask & CHANNEL_MASK;
    history[slot_bcid][cycle%RING] = 64'(status_bcid);
    history[slot_evcount][cycle%RING] = 64'(status_evcount);
    history[slot_orbit][cycle%RING] = 64'(status_orbit);
    history[slot_free][cycle%RING] = 64'(free_count);
    history[slot_aq][cycle%RING] = 64'(aq_level);
    history[slot_phase][cycle%RING] = TRAIN ? 64'(train_phase) : 64'd0;
    lock_history[cycle%RING] = fine_lock;
    sig_record_history();
    if (cycle > watchdog_cycles) $fatal(1, "FAIL: watchdog after %0d bunch clocks", cycle);
  end

  // ---------------------------------------------------------------------------
  // Monitors

  // Shadows load once per boundary, never inside a write transaction, and
  // hold the clamped register values
  always @(posedge clk) begin
    if (rst_n) begin
      if (cfg_load) begin
        loads++;
        check(boundary_owed, "shadows loaded without a boundary");
        check(!(u_master.busy && $realtime - u_master.transaction_start > LIMIT * PERIOD),
              "shadows loaded inside an I2C transaction");
        bx_expected = expected_bx();
        if (expected_core().time_src != core_expected.time_src) fine_ctrl_boundaries++;
        if (expected_core().gain_mode != core_expected.gain_mode ||
            expected_core().gain_switch != core_expected.gain_switch)
          gain_ctrl_boundaries++;
        core_expected = expected_core();
        tp_expected = expected_tp();
        boundary_owed = 1'b0;
      end
      if (!checked(bx_cfg == bx_expected)) fail($sformatf("bunch shadows %h, expected %h", bx_cfg, bx_expected));

      // The link takes TP_CTRL one bunch clock ahead of the shadow
      if (tp_ctrl_checked) begin
        if (!checked(tp_ctrl_before == tp_expected))
          fail($sformatf("TP_CTRL ahead %h, expected %h", tp_ctrl_before, tp_expected));
      end
      tp_ctrl_before  = tp_ctrl;
      tp_ctrl_checked = 1'b1;
      if (!checked(core_cfg == core_expected))
        fail($sformatf("core snapshot %h, expected %h", core_cfg, core_expected));
      if (boundary_owed && !u_master.busy) begin
        realtime due;
        due = (boundary_time > u_master.stop_time ? boundary_time : u_master.stop_time) + LIMIT * PERIOD;
        check($realtime <= due, "boundary not applied");
      end
      if (boundary) begin
        boundary_owed = 1'b1;
        boundary_time = $realtime;
      end
    end else begin
      tp_ctrl_checked = 1'b0;
    end
  end

  // CTRL acts only after the STOP of its write
  always @(posedge clk) begin
    bit settling;
    settling = !u_master.busy && $realtime - u_master.stop_time <= LIMIT * PERIOD;
    if (!u_master.busy && !settling) ctrl_applied = rw_model[GR_REG_CTRL][2:0];
    if (rst_n && !settling) begin
      if (!checked({direct.pwr_force, direct.cal_en, direct.run} == ctrl_applied))
        fail($sformatf("CTRL applied %b, expected %b", {direct.pwr_force, direct.cal_en, direct.run}, ctrl_applied));
    end
  end

  // Soft-reset requests follow the STOP
  always @(posedge clk) begin
    if (rst_n && (sreq_bx || sreq_core)) begin
      sreq_pulses++;
      check(!u_master.busy && $realtime - u_master.stop_time <= LIMIT * PERIOD, "soft reset requested before STOP");
      check({sreq_core, sreq_bx} == sreset_expected,
            $sformatf("soft reset request %b, expected %b", {sreq_core, sreq_bx}, sreset_expected));
      sreset_expected = '0;
    end
  end

  // Automatic mask clears match the W1C writes
  always @(posedge clk) begin
    if (rst_n && automask_clear != '0) begin
      automask_clear_seen = automask_clear;
      if (automask_clears_expected.size() == 0) begin
        fail($sformatf("unexpected automatic mask clear %h", automask_clear));
      end else begin
        chmask_t expected;
        expected = automask_clears_expected.pop_front();
        check(automask_clear == expected, $sformatf("automatic mask clear %h, expected %h", automask_clear, expected));
      end
    end
  end

  // Mailbox responder: a table per target, errors past its end
  function automatic bit index_known(logic [3:0] target, logic [11:0] index);
    case (target)
      4'd0: return index < 2 * CHANNELS;
      4'd1: return index < 6;
      4'd2: return index < 3;
      default: return 1'b0;
    endcase
  endfunction

  always @(negedge clk) begin
    rsp_valid = 1'b0;
    if (response_due >= 0 && cycle >= response_due) begin
      rsp_valid = 1'b1;
      rsp_data = response_next;
      rsp_not_ready = response_not_ready;
      response_due = -1;
    end else if (!responder_busy) begin
      rsp_data = '{error: 1'($urandom), data: {$urandom, $urandom}};
    end
    req_ready = !responder_busy && $urandom_range(0, 99) < ready_pct;
  end

  always @(posedge clk) begin
    if (rst_n && req_valid && req_ready) begin
      int key;
      requests++;
      check(!u_master.busy, "indirect request before STOP");
      if (ind_expected.size() == 0) begin
        fail($sformatf("unexpected indirect request %p", req_data));
      end else begin
        ind_req_t expected;
        expected = ind_expected.pop_front();
        check(req_data == expected, $sformatf("indirect request %p, expected %p", req_data, expected));
      end
      ind_outstanding = req_data;
      responder_busy = 1'b1;
      key = {req_data.target, req_data.index};
      response_not_ready = core_down;
      response_next.error = !index_known(req_data.target, req_data.index);
      if (core_down) begin
        response_next = '{error: 1'($urandom), data: {$urandom, $urandom}};
      end else if (req_data.write) begin
        response_next.data = '0;
        if (!response_next.error) core_table[key] = (req_data.target == 4'd1) ? '0 : req_data.data;
      end else begin
        response_next.data = core_table.exists(key) ? core_table[key] : {$urandom, $urandom};
        if (!response_next.error) core_table[key] = response_next.data;
      end
      response_due = cycle + (core_down ? 1 : $urandom_range(response_delay_min, response_delay_max));
    end
    if (rst_n && rsp_valid) begin
      responder_busy = 1'b0;
      ind_busy = 1'b0;
      ind_busy_until = $realtime;
      ind_not_ready = rsp_not_ready;
      ind_error = !rsp_not_ready && rsp_data.error;
      if (!rsp_not_ready && !rsp_data.error && !ind_outstanding.write) begin
        for (int offset = 0; offset < 8; offset++) begin
          rw_model[GR_REG_IND_DATA+offset] = rsp_data.data[8*offset+:8];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Register access through the master

  // Expect the effects of a write before it starts
  function automatic void expect_write_effects(logic [7:0] register, logic [7:0] data[$]);
    foreach (data[index]) begin
      logic [7:0] addr;
      int entry;
      addr  = 8'(register + index);
      entry = entry_of[addr];
      if (entry >= 0 && map[entry].name == "AUTOMASK") begin
        chmask_t cleared;
        cleared = chmask_t'(data[index]) << (8 * offset_of[addr]);
        cleared &= CHANNEL_MASK;
        if (cleared != '0) automask_clears_expected.push_back(cleared);
      end
    end
  endfunction

  // Take the written bytes into the models, before the STOP
  function automatic void apply_write(logic [7:0] register, logic [7:0] data[$]);
    foreach (data[index]) begin
      logic [7:0] addr;
      int entry;
      addr  = 8'(register + index);
      entry = entry_of[addr];
      if (entry < 0) continue;
      case (map[entry].access)
        ACC_RW: rw_model[addr] = data[index] & byte_mask(entry, offset_of[addr]);
        ACC_W1S: begin
          if (map[entry].name == "SOFT_RESET") begin
            sreset_pending |= data[index][1:0];
          end else if (!ind_busy_at(u_master.data_fall8[index], u_master.data_rise9[index])) begin
            ind_pending |= data[index][1:0];
          end
        end
        ACC_WC: begin
          int slot;
          slot = latched_slot[entry];
          clear_bases[slot] = {};
          for (longint at = cycle_at(u_master.data_fall8[index]); at <= cycle_at(u_master.data_rise9[index]) + LIMIT;
               at++) begin
            if (cycle - at >= RING - 1) $fatal(1, "FAIL: clear window older than the history");
            clear_bases[slot].push_back(history[slot][at%RING]);
          end
        end
        default: ;
      endcase
    end
  endfunction

  // BUSY over the whole span of a byte, or $fatal where the span is ambiguous
  function automatic bit ind_busy_at(realtime from, realtime till);
    bit busy_from;
    bit busy_till;
    busy_from = ind_busy_from <= from && (ind_busy || ind_busy_until > from);
    busy_till = ind_busy_from <= till && (ind_busy || ind_busy_until > till);
    if (busy_from != busy_till) $fatal(1, "FAIL: indirect response inside the ACK of IND_CMD");
    return busy_from;
  endfunction

  // Act on the STOP: soft resets and the indirect command
  function automatic void apply_stop();
    if (sreset_pending != '0) sreset_expected = sreset_pending;
    sreset_pending = '0;
    if (ind_pending != '0) begin
      ind_req_t request;
      logic [15:0] addr;
      addr = 16'(field("IND_ADDR"));
      request.write = !ind_pending[IND_CMD_READ];
      request.target = ind_target_e'(addr[15:12]);
      request.index = addr[11:0];
      request.data = field("IND_DATA");
      ind_expected.push_back(request);
      ind_busy = 1'b1;
      ind_busy_from = $realtime;
      ind_not_ready = 1'b0;
      ind_error = 1'b0;
    end
    ind_pending = '0;
  endfunction

  task automatic finish_transaction();
    apply_stop();
    u_master.stop_condition();
    check(sreset_expected == '0, "soft reset not requested after STOP");
    check(automask_clears_expected.size() == 0, "automatic mask clear missing");
  endtask

  task automatic do_reg_write(logic [7:0] register, logic [7:0] data[$]);
    bit ok;
    expect_write_effects(register, data);
    u_master.write_regs(target_address, register, data, ok, 1'b1);
    check(ok, $sformatf("write at 0x%02h not acknowledged", register));
    apply_write(register, data);
    finish_transaction();
    check_direct();
  endtask

  task automatic do_reg_read(logic [7:0] register, int count, output logic [7:0] data[$]);
    bit ok;
    realtime window_start[$];
    realtime window_end[$];
    u_master.read_regs(target_address, register, count, data, ok, window_start, window_end);
    check(ok && data.size() == count, $sformatf("read at 0x%02h not acknowledged", register));
    if (ok) check_read(register, data, window_start, window_end);
  endtask

  // One engine runs every register access, so that the checks exist once
  bit access_write;
  logic [7:0] access_register;
  logic [7:0] access_data[$];
  int access_count;
  int access_posted = 0;
  int access_done = 0;

  initial begin
    forever begin
      wait (access_posted != access_done);
      if (access_write) do_reg_write(access_register, access_data);
      else do_reg_read(access_register, access_count, access_data);
      access_done++;
    end
  end

  task automatic access(bit write, logic [7:0] register, int count, ref logic [7:0] data[$]);
    wait (access_posted == access_done);
    access_write = write;
    access_register = register;
    access_count = count;
    access_data = data;
    access_posted++;
    wait (access_done == access_posted);
    data = access_data;
  endtask

  task automatic reg_write(logic [7:0] register, logic [7:0] data[$]);
    access(1'b1, register, data.size(), data);
  endtask

  task automatic reg_read(logic [7:0] register, int count, output logic [7:0] data[$]);
    logic [7:0] result[$];
    access(1'b0, register, count, result);
    data = result;
  endtask

  // Values a latched field may have shown with its fetch in a window
  function automatic void candidates(int entry, realtime from, realtime till, ref logic [63:0] values[$]);
    int slot;
    longint first;
    longint last;
    slot   = latched_slot[entry];
    first  = cycle_at(from) - 1;
    last   = cycle_at(till) + LIMIT;
    values = {};
    if (last > cycle) last = cycle;
    for (longint at = first; at <= last; at++) begin
      longint unsigned now;
      now = history[slot][at%RING];
      if (map[entry].access == ACC_WC) begin
        for (int base = 0; base < clear_bases[slot].size(); base++) begin
          longint unsigned count;
          count = now - clear_bases[slot][base];
          values.push_back(count > counter_max(entry) ? counter_max(entry) : count);
        end
      end else begin
        values.push_back(now);
      end
    end
  endfunction

  function automatic logic [7:0] plain_byte(logic [7:0] addr);
    int entry;
    entry = entry_of[addr];
    if (entry < 0) return 8'h00;
    case (map[entry].access)
      ACC_RW: return rw_model[addr];
      ACC_W1S: return 8'h00;
      default: ;
    endcase
    case (map[entry].name)
      "CHIP_ID": return chip_id;
      "BUILD_INFO": return 8'(map[entry].reset);
      "IND_STATUS": return {5'd0, ind_error, ind_not_ready, ind_busy};
      "STATUS": begin
        return {2'd0, !TRAIN && fine_lock, status_train, core_in_reset, status_sreset, status_busy, status_running};
      end
      default: return 8'hXX;
    endcase
  endfunction

  // Compare a read with the models; a latched field is checked whole when the
  // read holds its lowest byte, and byte by byte otherwise
  function automatic void check_read(logic [7:0] register, logic [7:0] data[$], realtime window_start[$],
                                     realtime window_end[$]);
    int index;
    index = 0;
    while (index < data.size()) begin
      logic [7:0] addr;
      int entry;
      addr  = 8'(register + index);
      entry = entry_of[addr];
      if (entry >= 0 && latched_slot.exists(entry)) begin
        logic [63:0] values[$];
        int offset;
        int span;
        bit found;
        offset = offset_of[addr];
        span = bytes_of(entry) - offset;
        if (span > data.size() - index) span = data.size() - index;
        if (offset == 0) begin
          candidates(entry, window_start[index], window_end[index], values);
          found = 1'b0;
          foreach (values[value]) begin
            bit same;
            same = 1'b1;
            for (int part = 0; part < span; part++) same &= values[value][8*part+:8] == data[index+part];
            found |= same;
          end
          check(found, $sformatf("%s read 0x%0h, no value it held then matches", map[entry].name,
                                 assemble(data, index, span)));
        end else begin
          for (int part = 0; part < span; part++) begin
            candidates(entry, window_start[index+part], window_end[index+part], values);
            found = 1'b0;
            foreach (values[value]) found |= values[value][8*(offset+part)+:8] == data[index+part];
            check(found, $sformatf("%s byte %0d read 0x%02h, no value it held then matches", map[entry].name,
                                   offset + part, data[index+part]));
          end
        end
        index += span;
      end else if (entry >= 0 && map[entry].name == "STATUS") begin
        check_status(data[index], window_start[index], window_end[index]);
        index++;
      end else if (entry >= 0 && map[entry].name == "IND_STATUS" && data[index][0] && !ind_busy) begin
        // The access may have completed after the byte was fetched
        check(ind_busy_until >= window_start[index] && data[index][7:1] == '0,
              $sformatf("IND_STATUS read 0x%02h, expected 0x%02h", data[index], plain_byte(addr)));
        index++;
      end else begin
        check(data[index] === plain_byte(addr), $sformatf("read 0x%02h at 0x%02h (%s), expected 0x%02h",
                                                          data[index], addr,
                                                          entry >= 0 ? map[entry].name : "unmapped",
                                                          plain_byte(addr)));
        index++;
      end
    end
  endfunction

  // STATUS, with FINE_LOCK matched against the lock levels around the fetch
  function automatic void check_status(logic [7:0] value, realtime from, realtime till);
    logic [7:0] expected;
    bit seen[2];
    longint last;
    expected = plain_byte(GR_REG_STATUS);
    last = cycle_at(till) + LIMIT;
    if (last > cycle) last = cycle;
    seen = '{1'b0, 1'b0};
    for (longint at = cycle_at(from) - 1; at <= last; at++) seen[lock_history[at%RING]] = 1'b1;
    if (TRAIN) begin
      check(value === expected, $sformatf("STATUS read 0x%02h, expected 0x%02h", value, expected));
      if (seen[1] && !value[STATUS_FINE_LOCK]) fine_train_zero_reads++;
    end else begin
      check(value[7:6] == 2'd0 && value[4:0] === expected[4:0] && seen[value[STATUS_FINE_LOCK]],
            $sformatf("STATUS read 0x%02h, expected bits 4:0 0x%02h and FINE_LOCK %s", value, expected[4:0],
                      seen[0] && seen[1] ? "either" : seen[1] ? "1" : "0"));
      if (value[STATUS_FINE_LOCK]) fine_lock_high_reads++;
      else fine_lock_low_reads++;
    end
  endfunction

  function automatic logic [63:0] assemble(logic [7:0] data[$], int first, int count);
    logic [63:0] value;
    value = '0;
    for (int part = 0; part < count; part++) value[8*part+:8] = data[first+part];
    return value;
  endfunction

  function automatic void check_direct();
    direct_cfg_t expected;
    expected = expected_direct(ctrl_applied);
    check(direct == expected, $sformatf("direct settings %p, expected %p", direct, expected));
  endfunction

  function automatic logic [7:0] random_byte();
    return 8'($urandom);
  endfunction

  task automatic pulse_boundary();
    @(negedge clk);
    boundary = 1'b1;
    @(negedge clk);
    boundary = 1'b0;
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_ind_idle();
    logic [7:0] data[$];
    for (int poll = 0; poll < 1000; poll++) begin
      reg_read(GR_REG_IND_STATUS, 1, data);
      if (data.size() == 1 && !data[0][IND_STATUS_BUSY]) return;
    end
    fail("IND_STATUS.BUSY never dropped");
  endtask

  // ---------------------------------------------------------------------------
  // Upsets, forced into one copy of a triplicated register

  localparam int FIELDS = 22;
  localparam int GAIN_FIELD = FIELDS;
  localparam int BX_SHADOW = FIELDS + 1;
  localparam int CORE_SHADOW = FIELDS + 2;
  localparam int CTRL_COPY = FIELDS + 3;
  localparam int UPSET_TARGETS = FIELDS + 4;

  // The register file's fields in its own order, GAIN_CTRL, then the two shadows and CTRL as applied
  localparam string TARGET_NAME[UPSET_TARGETS] = '{
      "CTRL",
      "LATENCY",
      "WINDOW",
      "DEPTH",
      "TRIG_CTRL",
      "BC0_OFFSET",
      "RATE_WINDOW",
      "RATE_LIMIT",
      "AQ_HIGH_WATER",
      "UPLINK_GAP",
      "CH_MASK",
      "RESOLUTION",
      "RAMP_RESET",
      "RAMP_SETTLE",
      "PED_CTRL",
      "TRUNC_LIMIT",
      "DERAND_HW",
      "FE_SETTLE",
      "ADC_SETTLE",
      "HOLD_LIMIT",
      "IND_ADDR",
      "IND_DATA",
      "GAIN_CTRL",
      "bunch shadows",
      "core snapshot",
      "CTRL applied"
  };

  event upset_go;
  int upset_target;
  int upset_copy;
  int upset_bit;
  logic [255:0] copy_view[UPSET_TARGETS][COPIES];
  int copy_width[UPSET_TARGETS];

  for (genvar target = 0; target < FIELDS; target++) begin : g_upset_field
    for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
      assign copy_view[target][copy] = 256'(u_dut.u_regs.g_field[target].u_field.g_copy[copy].u_copy.copy_r);
      always @(upset_go) begin
        if (upset_target == target && upset_copy == copy) begin
          logic [255:0] value;
          value = copy_view[target][copy];
          value[upset_bit] = !value[upset_bit];
          force u_dut.u_regs.g_field[target].u_field.g_copy[copy].u_copy.copy_r = value;
          #1;
          release u_dut.u_regs.g_field[target].u_field.g_copy[copy].u_copy.copy_r;
        end
      end
    end
    initial copy_width[target] = $bits(u_dut.u_regs.g_field[target].u_field.g_copy[0].u_copy.copy_r);
  end

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_upset_shadow
    assign copy_view[GAIN_FIELD][copy] = 256'(u_dut.u_regs.u_gain_field.g_copy[copy].u_copy.copy_r);
    assign copy_view[BX_SHADOW][copy] = 256'(u_dut.u_regs.u_bx_shadow.g_copy[copy].u_copy.copy_r);
    assign copy_view[CORE_SHADOW][copy] = 256'(u_dut.u_regs.u_core_shadow.g_copy[copy].u_copy.copy_r);
    assign copy_view[CTRL_COPY][copy] = 256'(u_dut.u_regs.u_ctrl_applied.g_copy[copy].u_copy.copy_r);
    always @(upset_go) begin
      if (upset_copy == copy) begin
        logic [255:0] value;
        value = copy_view[upset_target][copy];
        value[upset_bit] = !value[upset_bit];
        case (upset_target)
          GAIN_FIELD: force u_dut.u_regs.u_gain_field.g_copy[copy].u_copy.copy_r = value;
          BX_SHADOW: force u_dut.u_regs.u_bx_shadow.g_copy[copy].u_copy.copy_r = value;
          CORE_SHADOW: force u_dut.u_regs.u_core_shadow.g_copy[copy].u_copy.copy_r = value;
          CTRL_COPY: force u_dut.u_regs.u_ctrl_applied.g_copy[copy].u_copy.copy_r = value;
          default: ;
        endcase
        #1;
        case (upset_target)
          GAIN_FIELD: release u_dut.u_regs.u_gain_field.g_copy[copy].u_copy.copy_r;
          BX_SHADOW: release u_dut.u_regs.u_bx_shadow.g_copy[copy].u_copy.copy_r;
          CORE_SHADOW: release u_dut.u_regs.u_core_shadow.g_copy[copy].u_copy.copy_r;
          CTRL_COPY: release u_dut.u_regs.u_ctrl_applied.g_copy[copy].u_copy.copy_r;
          default: ;
        endcase
      end
    end
  end

  // Take the width of each copy from the build, because the train build leaves TIME_SRC out of the core snapshot
  initial begin
    copy_width[GAIN_FIELD] = $bits(u_dut.u_regs.u_gain_field.g_copy[0].u_copy.copy_r);
    copy_width[BX_SHADOW] = $bits(u_dut.u_regs.u_bx_shadow.g_copy[0].u_copy.copy_r);
    copy_width[CORE_SHADOW] = $bits(u_dut.u_regs.u_core_shadow.g_copy[0].u_copy.copy_r);
    copy_width[CTRL_COPY] = $bits(u_dut.u_regs.u_ctrl_applied.g_copy[0].u_copy.copy_r);
  end

  // Width each copy must have to hold its register or every bit its outputs can take
  function automatic int required_width(int target);
    case (target)
      GAIN_FIELD: return 14;
      BX_SHADOW: return $bits(bx_cfg_t);
      CORE_SHADOW: return $bits(core_cfg_t) - (TRAIN ? $bits(time_src_e) : 0);
      CTRL_COPY: return 3;
      default: return copy_width[target];
    endcase
  endfunction

  `include "dv/units/cfg/tb_cfg_sig.sv"

  // ---------------------------------------------------------------------------
  // Tests

  task automatic test_reset();
    logic [7:0] data[$];
    test_name = "reset";
    $display("[%0t] reset: reading the whole map", $realtime);
    reg_read(8'h00, 8'h70, data);
    check_direct();
    $display("[%0t] reset: unmapped addresses and the wrap from 0xFF", $realtime);
    reg_read(8'h70, 8'h90, data);
    reg_read(8'hFE, 4, data);
  endtask

  task automatic test_access();
    int order[$];
    logic [7:0] data[$];
    test_name = "access";
    foreach (map[entry]) order.push_back(entry);
    order.shuffle();
    foreach (order[position]) begin
      int entry;
      entry = order[position];
      data = {};
      for (int offset = 0; offset < bytes_of(entry); offset++) data.push_back(random_byte());
      if (map[entry].name == "AUTOMASK") begin
        automask_set = {$urandom, $urandom} & CHANNEL_MASK;
        wait_cycles(2);
      end
      $display("[%0t] access: %s (%0d bytes)", $realtime, map[entry].name, bytes_of(entry));
      reg_write(map[entry].addr, data);
      if (map[entry].name == "IND_CMD") wait_ind_idle();
      reg_read(map[entry].addr, bytes_of(entry), data);
    end
    $display("[%0t] access: unmapped addresses", $realtime);
    foreach (entry_of[addr]) begin
      if (entry_of[addr] < 0 && $urandom_range(0, 7) == 0) begin
        reg_write(8'(addr), '{random_byte()});
        reg_read(8'(addr), 1, data);
      end
    end
  endtask

  task automatic test_autoinc();
    logic [7:0] data[$];
    test_name = "autoinc";
    $display("[%0t] autoinc: one write from LATENCY to HOLD_LIMIT", $realtime);
    data = {};
    for (int addr = GR_REG_LATENCY; addr < GR_REG_IND_ADDR; addr++) data.push_back(random_byte());
    reg_write(GR_REG_LATENCY, data);
    $display("[%0t] autoinc: one read of the first 0x48 addresses", $realtime);
    reg_read(8'h00, 8'h48, data);
    $display("[%0t] autoinc: read from the current address", $realtime);
    begin
      logic [7:0] expected[$];
      bit ok;
      reg_read(GR_REG_LATENCY, 1, data);
      u_master.read_current(target_address, 4, data, ok);
      for (int index = 0; index < 4; index++) expected.push_back(plain_byte(8'(GR_REG_LATENCY + 1 + index)));
      check(ok && data == expected, $sformatf("current-address read %p, expected %p", data, expected));
    end
    $display("[%0t] autoinc: write across the top of the map", $realtime);
    reg_write(8'hFE, '{random_byte(), random_byte(), random_byte(), random_byte(), 8'hA5});
    reg_read(8'hFE, 7, data);
  endtask

  task automatic test_nack();
    logic [7:0] data[$];
    logic [6:0] wrong[$];
    test_name = "nack";
    wrong = '{{3'b101, ~target_address[3:0]}, {3'b100, target_address[3:0]}, {3'b001, target_address[3:0]},
              7'h00, 7'h7F, target_address ^ 7'h01, target_address ^ 7'h08};
    foreach (wrong[index]) begin
      bit ok;
      int changes;
      logic [7:0] value[$];
      if (wrong[index] == target_address) continue;
      $display("[%0t] nack: address 0x%02h", $realtime, wrong[index]);
      changes = u_master.oe_changes;
      value = '{random_byte(), random_byte()};
      u_master.write_regs(wrong[index], GR_REG_LATENCY, value, ok);
      check(!ok, "write to another address acknowledged");
      u_master.read_current(wrong[index], 2, value, ok);
      check(!ok, "read from another address acknowledged");
      check(u_master.oe_changes == changes, "SDA driven during another target's transaction");
      reg_read(GR_REG_LATENCY, 2, data);
    end
  endtask

  task automatic test_repeated_start();
    logic [7:0] data[$];
    logic [7:0] value;
    bit ack;
    test_name = "repeated";
    $display("[%0t] repeated: write, repeated START, read, in one transaction", $realtime);
    data = '{random_byte(), random_byte(), random_byte()};
    u_master.write_regs(target_address, GR_REG_RAMP_RESET, data, ack, 1'b1);
    check(ack, "write not acknowledged");
    apply_write(GR_REG_RAMP_RESET, data);
    u_master.repeated_start();
    u_master.write_byte({target_address, 1'b0}, ack);
    check(ack, "address after repeated START not acknowledged");
    u_master.write_byte(GR_REG_RAMP_RESET, ack);
    u_master.repeated_start();
    u_master.write_byte({target_address, 1'b1}, ack);
    check(ack, "read address not acknowledged");
    for (int index = 0; index < 3; index++) begin
      u_master.read_byte(value, index != 2);
      check(value == rw_model[GR_REG_RAMP_RESET+index], $sformatf("read 0x%02h at 0x%02h, expected 0x%02h", value,
                                                                  GR_REG_RAMP_RESET + index,
                                                                  rw_model[GR_REG_RAMP_RESET+index]));
    end
    finish_transaction();
  endtask

  // Each clamp rule with its limits
  task automatic test_clamp();
    string names[$];
    int values[$];
    logic [7:0] data[$];
    test_name = "clamp";
    names = '{"LATENCY", "LATENCY", "LATENCY", "DEPTH", "DEPTH", "DEPTH", "DEPTH", "DEPTH", "DEPTH", "DEPTH",
              "DEPTH", "RESOLUTION", "RESOLUTION", "RESOLUTION", "RESOLUTION", "RESOLUTION", "RESOLUTION",
              "TRUNC_LIMIT", "TRUNC_LIMIT", "TRUNC_LIMIT", "TRUNC_LIMIT", "TRUNC_LIMIT", "RAMP_RESET",
              "RAMP_RESET", "RATE_WINDOW", "RATE_WINDOW", "UPLINK_GAP", "UPLINK_GAP"};
    values = '{0, 1, 255, 0, 3, 4, 5, COLUMNS - 1, COLUMNS, COLUMNS + 1, 63, 0, 7, 8, 12, 13, 15, 0, 3, 4, 5, 511, 0,
               1, 0, 1, 0, 1};
    if (!TRAIN) begin
      // TP_CTRL latency below, at and above its lower limit, with ENABLE set
      names = {names, "TP_CTRL", "TP_CTRL", "TP_CTRL", "TP_CTRL"};
      values = {values, 16'h0001, 16'h2501, 16'h2601, 16'h3FFF};
    end
    foreach (names[index]) begin
      int entry;
      entry = find(names[index]);
      data  = {};
      for (int offset = 0; offset < bytes_of(entry); offset++) data.push_back(8'(values[index] >> (8 * offset)));
      $display("[%0t] clamp: %s = %0d", $realtime, names[index], values[index]);
      reg_write(map[entry].addr, data);
      pulse_boundary();
      wait_cycles(4);
      reg_read(map[entry].addr, bytes_of(entry), data);
    end
    check(bx_cfg.latency != 0 && core_cfg.ramp_reset != 0, "clamped value 0 reached the shadows");
  endtask

  // Boundaries inside a multi-byte write load the shadows after its STOP
  task automatic test_boundary();
    logic [7:0] data[$];
    int loads_before;
    test_name = "boundary";
    $display("[%0t] boundary: outside a transaction", $realtime);
    reg_write(GR_REG_LATENCY, '{random_byte()});
    loads_before = loads;
    pulse_boundary();
    wait_cycles(3);
    check(loads == loads_before + 1, "boundary outside a transaction not applied at once");
    for (int round = 0; round < 6; round++) begin
      int first;
      int second;
      bit ok;
      // LATENCY to DERAND_HW, with zeros into AUTOMASK
      data = {};
      for (int addr = GR_REG_LATENCY; addr < GR_REG_FE_SETTLE; addr++) begin
        data.push_back((addr >= GR_REG_AUTOMASK && addr < GR_REG_RESOLUTION) ? 8'h00 : random_byte());
      end
      first  = $urandom_range(0, 8);
      second = $urandom_range(first, data.size() - 1);
      $display("[%0t] boundary: %0d-byte write with boundaries after bytes %0d and %0d", $realtime, data.size(), first,
               second);
      loads_before = loads;
      fork
        u_master.write_regs(target_address, GR_REG_LATENCY, data, ok, 1'b1);
        begin
          if (round == 0) begin
            // During the address byte
            wait (u_master.busy);
            #(T_LOW * 3.0);
          end else begin
            wait (u_master.data_bytes == first || !u_master.busy);
            #(T_LOW);
          end
          pulse_boundary();
          wait (u_master.data_bytes == second || !u_master.busy);
          #(T_LOW);
          pulse_boundary();
        end
      join
      check(ok, "write not acknowledged");
      check(loads == loads_before, "shadows loaded inside the write");
      apply_write(GR_REG_LATENCY, data);
      finish_transaction();
      check(loads == loads_before + 1, "shadows not loaded once after the STOP");
      check(bx_cfg.ch_mask == (field("CH_MASK") & CHANNEL_MASK), "channel mask torn");
    end
  endtask

  // Soft-reset bits act after the STOP, even past a repeated START
  task automatic test_sreset();
    logic [7:0] data[$];
    test_name = "sreset";
    for (int value = 0; value < 4; value++) begin
      int pulses_before;
      pulses_before = sreq_pulses;
      $display("[%0t] sreset: SOFT_RESET = %0d", $realtime, value);
      reg_write(GR_REG_SOFT_RESET, '{8'(value) | 8'($urandom_range(0, 63) << 2)});
      check(sreq_pulses == pulses_before + (value != 0), "soft reset request count");
      reg_read(GR_REG_SOFT_RESET, 1, data);
    end
    begin
      bit ack;
      logic [7:0] value;
      int pulses_before;
      pulses_before = sreq_pulses;
      $display("[%0t] sreset: write, then a read after a repeated START", $realtime);
      data = '{8'h03, random_byte()};
      u_master.write_regs(target_address, GR_REG_SOFT_RESET, data, ack, 1'b1);
      apply_write(GR_REG_SOFT_RESET, data);
      u_master.repeated_start();
      u_master.write_byte({target_address, 1'b1}, ack);
      u_master.read_byte(value, 1'b1);
      u_master.read_byte(value, 1'b0);
      check(sreq_pulses == pulses_before, "soft reset requested before STOP");
      finish_transaction();
      check(sreq_pulses == pulses_before + 1, "soft reset not requested after STOP");
    end
  endtask

  task automatic indirect(logic [3:0] target, logic [11:0] index, logic [1:0] command, bit with_data);
    logic [7:0] data[$];
    logic [63:0] value;
    value = {$urandom, $urandom};
    data  = '{index[7:0], {target, index[11:8]}};
    if (with_data) for (int offset = 0; offset < 8; offset++) data.push_back(value[8*offset+:8]);
    reg_write(GR_REG_IND_ADDR, data);
    reg_write(GR_REG_IND_CMD, '{8'(command)});
    wait_ind_idle();
    reg_read(GR_REG_IND_DATA, 8, data);
    reg_read(GR_REG_IND_STATUS, 1, data);
  endtask

  task automatic test_indirect();
    logic [7:0] data[$];
    int requests_before;
    test_name = "indirect";
    for (int round = 0; round < 4; round++) begin
      logic [11:0] index;
      index = 12'($urandom_range(0, 2 * CHANNELS - 1));
      $display("[%0t] indirect: table write and read back at %0d", $realtime, index);
      indirect(4'd0, index, 2'b10, 1'b1);
      indirect(4'd0, index, 2'b01, 1'b0);
    end
    $display("[%0t] indirect: counters and statistics", $realtime);
    indirect(4'd1, 12'd3, 2'b01, 1'b0);
    indirect(4'd1, 12'd3, 2'b10, 1'b0);
    indirect(4'd2, 12'd1, 2'b10, 1'b1);
    indirect(4'd2, 12'd1, 2'b01, 1'b0);
    $display("[%0t] indirect: both command bits", $realtime);
    indirect(4'd0, 12'd5, 2'b11, 1'b1);
    $display("[%0t] indirect: unknown target and index", $realtime);
    indirect(4'd7, 12'd0, 2'b01, 1'b0);
    indirect(4'd1, 12'd6, 2'b01, 1'b0);
    indirect(4'd0, 12'(2 * CHANNELS), 2'b10, 1'b1);
    $display("[%0t] indirect: core in reset", $realtime);
    core_in_reset = 1'b1;
    core_down = 1'b1;
    indirect(4'd0, 12'd1, 2'b01, 1'b0);
    indirect(4'd0, 12'd1, 2'b10, 1'b1);
    core_in_reset = 1'b0;
    core_down = 1'b0;
    indirect(4'd0, 12'd1, 2'b01, 1'b0);
    $display("[%0t] indirect: command while busy", $realtime);
    response_delay_min = int'(30.0 * 9.0 * (T_LOW + T_HIGH) / PERIOD);
    response_delay_max = response_delay_min;
    requests_before = requests;
    reg_write(GR_REG_IND_CMD, '{8'h01});
    reg_read(GR_REG_IND_STATUS, 1, data);
    check(data[0][IND_STATUS_BUSY], "IND_STATUS.BUSY not set during an access");
    reg_write(GR_REG_IND_CMD, '{8'h02});
    reg_write(GR_REG_IND_ADDR, '{8'h02, 8'h00, random_byte()});
    response_delay_min = 2;
    response_delay_max = 200;
    wait_ind_idle();
    reg_write(GR_REG_CTRL, '{8'h00});
    wait_cycles(400);
    check(requests == requests_before + 1, "command written while busy was not ignored");
    check(ind_expected.size() == 0, "indirect request missing");
  endtask

  task automatic test_upset();
    int upsets;
    test_name = "upset";
    upsets = 0;
    for (int target = FIELDS; target < UPSET_TARGETS; target++) begin
      check(copy_width[target] == required_width(target),
            $sformatf("%s copies hold %0d bits, expected %0d", TARGET_NAME[target], copy_width[target],
                      required_width(target)));
    end

    // Upset every bit of every triplicated register once, in a copy drawn at random
    for (int target = 0; target < UPSET_TARGETS; target++) begin
      $display("[%0t] upset: %s, %0d bits in each copy", $realtime, TARGET_NAME[target], copy_width[target]);
      for (int bit_index = 0; bit_index < copy_width[target]; bit_index++) begin
        bx_cfg_t bx_before;
        core_cfg_t core_before;
        direct_cfg_t direct_before;
        tp_ctrl_t tp_before;
        logic [255:0] voted;
        int other;
        upset_target = target;
        upset_copy = $urandom_range(0, COPIES - 1);
        upset_bit = bit_index;
        other = (upset_copy + 1) % COPIES;
        @(negedge clk);
        voted = copy_view[target][other];
        bx_before = bx_cfg;
        core_before = core_cfg;
        direct_before = direct;
        tp_before = tp_ctrl;
        ->upset_go;
        #2;
        upsets++;
        check(copy_view[target][upset_copy] != voted, $sformatf("%s copy %0d bit %0d: upset did not land",
                                                               TARGET_NAME[target], upset_copy, upset_bit));
        check(bx_cfg == bx_before && core_cfg == core_before && direct == direct_before && tp_ctrl == tp_before,
              $sformatf("%s copy %0d bit %0d: upset reached an output", TARGET_NAME[target], upset_copy, upset_bit));
        @(posedge clk);
        #1;
        check(copy_view[target][upset_copy] == voted && copy_view[target][other] == voted,
              $sformatf("%s copy %0d bit %0d: not corrected at the next edge", TARGET_NAME[target], upset_copy,
                        upset_bit));
      end
      sig_check_upset_counts(TARGET_NAME[target]);
    end
    sig_upset_more();
    $display("[%0t] upset: %0d upsets, each corrected at the next edge", $realtime, upsets);
    begin
      logic [7:0] data[$];
      reg_read(8'h00, 8'h40, data);
    end
  endtask

  task automatic test_status();
    logic [7:0] data[$];
    test_name = "status";
    for (int round = 0; round < 4; round++) begin
      @(negedge clk);
      status_bcid = bcid_t'($urandom);
      status_evcount = evnum_t'($urandom);
      status_orbit = 16'($urandom);
      {status_running, status_busy, status_sreset, status_train} = 4'($urandom);
      free_count = ncol_t'($urandom_range(0, COLUMNS));
      aq_level = 5'($urandom_range(0, AQ_DEPTH));
      train_phase = train_phase_e'($urandom_range(0, 5));
      automask_set = {$urandom, $urandom} & CHANNEL_MASK;
      $display("[%0t] status: BCID 0x%03h, event count 0x%06h, orbit 0x%04h", $realtime, status_bcid, status_evcount,
               status_orbit);
      $display("[%0t] status: %0d free columns, queue level %0d, phase %0d", $realtime, free_count, aq_level,
               train_phase);
      reg_read(GR_REG_BCID, 11, data);
      reg_read(GR_REG_AUTOMASK, 8, data);
    end
    $display("[%0t] status: clearing the automatic masks", $realtime);
    reg_write(GR_REG_AUTOMASK, '{8'hFF, 8'h0F, 8'h00, 8'h81, 8'hFF, 8'hFF, 8'hFF, 8'hFF});
    wait_cycles(3);
    reg_read(GR_REG_AUTOMASK, 8, data);
  endtask

  // Reads and clears while every counter runs
  task automatic test_counters(int operations);
    logic [7:0] data[$];
    test_name = "counters";
    traffic = 1'b1;
    for (int operation = 0; operation < operations; operation++) begin
      int choice;
      int entry;
      choice = $urandom_range(0, 99);
      entry  = counter_entries[$urandom_range(0, counter_entries.size() - 1)];
      if (choice < 45) begin
        int count;
        count = bytes_of(entry) + $urandom_range(0, 4);
        $display("[%0t] counters: read %s and %0d bytes more", $realtime, map[entry].name, count - bytes_of(entry));
        reg_read(map[entry].addr, count, data);
      end else if (choice < 60) begin
        $display("[%0t] counters: read from the middle of %s", $realtime, map[entry].name);
        reg_read(8'(map[entry].addr + 1), 3, data);
      end else if (choice < 85) begin
        int offset;
        offset = $urandom_range(0, bytes_of(entry) - 1);
        $display("[%0t] counters: clear %s by its byte %0d", $realtime, map[entry].name, offset);
        reg_write(8'(map[entry].addr + offset), '{random_byte()});
        reg_read(map[entry].addr, bytes_of(entry), data);
      end else if (choice < 95) begin
        $display("[%0t] counters: read the status fields", $realtime);
        reg_read(GR_REG_BCID, 11, data);
      end else begin
        $display("[%0t] counters: write a setting", $realtime);
        reg_write(GR_REG_RATE_LIMIT, '{random_byte(), random_byte()});
      end
    end
    traffic = 1'b0;
    wait_cycles(4);
    $display("[%0t] counters: read every counter at rest", $realtime);
    reg_read(GR_REG_CNT_FCMD_SEC, COUNTER_SPAN, data);
  endtask

  // Saturation, and the 32-bit frame counter past 16 bits
  task automatic test_saturation();
    logic [7:0] data[$];
    test_name = "saturation";
    $display("[%0t] saturation: every counter pulsed for 70000 bunch clocks", $realtime);
    @(negedge clk);
    flood = 1'b1;
    wait_cycles(70000);
    flood = 1'b0;
    wait_cycles(4);
    reg_read(GR_REG_CNT_FCMD_SEC, COUNTER_SPAN, data);
    check(data[0] == 8'hFF && data[1] == 8'hFF, "CNT_FCMD_SEC did not saturate");
    check(data[8'h16+2] != 8'h00, "CNT_FRAMES did not pass 16 bits");
    check_fine_counters(data, int'(GR_REG_CNT_FINE_BAD_TAPS) - int'(GR_REG_CNT_FCMD_SEC));
    check_gain_counter(data, int'(GR_REG_CNT_GAIN_LOW) - int'(GR_REG_CNT_FCMD_SEC));
    $display("[%0t] saturation: clear every counter in one write", $realtime);
    data = {};
    for (int addr = 0; addr < COUNTER_SPAN; addr++) data.push_back(random_byte());
    reg_write(GR_REG_CNT_FCMD_SEC, data);
    reg_read(GR_REG_CNT_FCMD_SEC, COUNTER_SPAN, data);
  endtask

  // Saturated in the continuous build, 0 in the train build
  function automatic void check_fine_counters(logic [7:0] data[$], int first);
    for (int counter = 0; counter < FCNT_COUNT; counter++) begin
      logic [15:0] value;
      value = {data[first+2*counter+1], data[first+2*counter]};
      if (TRAIN) begin
        check(value == 16'h0000, $sformatf("fine counter %0d reads 0x%04h in the train build", counter, value));
        fine_train_zero_reads++;
      end else begin
        check(value == 16'hFFFF, $sformatf("fine counter %0d reads 0x%04h, not saturated", counter, value));
        if (value == 16'hFFFF) fine_saturated_reads++;
      end
    end
  endfunction

  // Write with a boundary after the first data byte. The watched bits of the
  // snapshot must hold until the STOP, which loads it once.
  task automatic write_boundary_inside(logic [7:0] address, logic [7:0] data[$], core_cfg_t watched);
    bit ok;
    int loads_before;
    core_cfg_t core_before;
    core_before = core_cfg;
    loads_before = loads;
    fork
      u_master.write_regs(target_address, address, data, ok, 1'b1);
      begin
        wait (u_master.data_bytes == 1 || !u_master.busy);
        #(T_LOW);
        pulse_boundary();
      end
    join
    check(ok, "write not acknowledged");
    check(loads == loads_before && (core_cfg & watched) == (core_before & watched),
          "snapshot loaded inside the write");
    apply_write(address, data);
    finish_transaction();
    check(loads == loads_before + 1, "snapshot not loaded once after the STOP");
  endtask

  // Lock level, fine counts and FINE_CTRL
  task automatic test_fine();
    logic [7:0] data[$];
    test_name = "fine";

    // Lock level held, then toggling during reads
    for (int round = 0; round < 6; round++) begin
      @(negedge clk);
      fine_lock = !fine_lock;
      wait_cycles(4);
      $display("[%0t] fine: lock level %0d", $realtime, fine_lock);
      reg_read(GR_REG_STATUS, 1, data);
      check(data[0][STATUS_FINE_LOCK] == (!TRAIN && fine_lock),
            $sformatf("STATUS.FINE_LOCK %0d with the lock level at %0d", data[0][STATUS_FINE_LOCK], fine_lock));
    end
    $display("[%0t] fine: lock level toggling during reads", $realtime);
    lock_churn = 1'b1;
    for (int round = 0; round < 20; round++) reg_read(round % 2 == 1 ? GR_REG_BCID : GR_REG_STATUS, 11, data);
    lock_churn = 1'b0;

    // Counts up to saturation
    $display("[%0t] fine: %0d counts per bunch clock into every fine counter", $realtime, FINE_COUNTS_PER_BUNCH);
    @(negedge clk);
    fine_flood = 1'b1;
    reg_read(GR_REG_CNT_FINE_BAD_TAPS, 2 * FCNT_COUNT, data);
    wait_cycles(65536 / FINE_COUNTS_PER_BUNCH + 16);
    reg_read(GR_REG_CNT_FINE_BAD_TAPS, 2 * FCNT_COUNT, data);
    check_fine_counters(data, 0);
    fine_flood = 1'b0;
    wait_cycles(4);
    reg_read(GR_REG_CNT_FINE_BAD_TAPS, 2 * FCNT_COUNT, data);
    check_fine_counters(data, 0);

    // Clear each by one of its bytes, then count at random
    for (int counter = 0; counter < FCNT_COUNT; counter++) begin
      int offset;
      offset = $urandom_range(0, 1);
      $display("[%0t] fine: clear fine counter %0d by its byte %0d", $realtime, counter, offset);
      reg_write(8'(GR_REG_CNT_FINE_BAD_TAPS + 2 * counter + offset), '{random_byte()});
      reg_read(GR_REG_CNT_FINE_BAD_TAPS, 2 * FCNT_COUNT, data);
    end
    traffic = 1'b1;
    for (int round = 0; round < 12; round++) begin
      $display("[%0t] fine: read the fine counters in traffic", $realtime);
      reg_read(GR_REG_CNT_FINE_BAD_TAPS, 2 * FCNT_COUNT + $urandom_range(0, 2), data);
      if (round % 4 == 3) reg_write(8'(GR_REG_CNT_FINE_BAD_TAPS + $urandom_range(0, 2 * FCNT_COUNT - 1)), '{8'h00});
    end
    traffic = 1'b0;
    wait_cycles(4);

    // FINE_CTRL reaches the snapshot at a boundary only
    for (int round = 0; round < 6; round++) begin
      time_src_e time_src_before;
      logic [7:0] value;
      time_src_before = core_cfg.time_src;
      value = random_byte();
      value[FINE_CTRL_TIME_SRC] = TRAIN ? round[0] : !rw_model[GR_REG_FINE_CTRL][FINE_CTRL_TIME_SRC];
      $display("[%0t] fine: FINE_CTRL = 0x%02h, then a boundary", $realtime, value);
      reg_write(GR_REG_FINE_CTRL, '{value});
      wait_cycles(8);
      check(core_cfg.time_src == time_src_before, "TIME_SRC reached the snapshot without a boundary");
      reg_read(GR_REG_FINE_CTRL, 1, data);
      pulse_boundary();
      wait_cycles(3);
      check(core_cfg.time_src == (TRAIN ? TIME_SRC_WILK : time_src_e'(value[FINE_CTRL_TIME_SRC])),
            $sformatf("TIME_SRC %0d in the snapshot after the boundary", core_cfg.time_src));
    end

    // A boundary inside a write over FINE_CTRL waits for the STOP
    for (int round = 0; round < 3; round++) begin
      core_cfg_t watched;
      data = '{random_byte(), random_byte(), random_byte(), random_byte()};
      data[0][FINE_CTRL_TIME_SRC] = TRAIN ? 1'b1 : !rw_model[GR_REG_FINE_CTRL][FINE_CTRL_TIME_SRC];
      $display("[%0t] fine: FINE_CTRL = 0x%02h in a 4-byte write with a boundary inside", $realtime, data[0]);
      watched = '0;
      watched.time_src = time_src_e'('1);
      write_boundary_inside(GR_REG_FINE_CTRL, data, watched);
      check(core_cfg.time_src == (TRAIN ? TIME_SRC_WILK : time_src_e'(data[0][FINE_CTRL_TIME_SRC])),
            $sformatf("TIME_SRC %0d in the snapshot after the STOP", core_cfg.time_src));
      reg_read(GR_REG_FINE_CTRL, 4, data);
    end
  endtask

  function automatic void check_gain_counter(logic [7:0] data[$], int first);
    logic [15:0] value;
    value = {data[first+1], data[first]};
    check(value == 16'hFFFF, $sformatf("CNT_GAIN_LOW reads 0x%04h, not saturated", value));
    if (value == 16'hFFFF) gain_saturated_reads++;
  endfunction

  // GAIN_CTRL with its unstored bits and its way into the snapshot, and CNT_GAIN_LOW
  task automatic test_gain();
    logic [7:0] data[$];
    test_name = "gain";

    // Every mode and switch levels at the limits, taken into the snapshot at a boundary only
    for (int round = 0; round < 8; round++) begin
      core_cfg_t core_before;
      logic [15:0] value;
      value = round == 0 ? 16'hFFFF : round == 1 ? 16'h0000 : 16'($urandom);
      if (round >= 2) value[GAIN_CTRL_MODE_LSB+:2] = 2'(round);
      $display("[%0t] gain: GAIN_CTRL = 0x%04h, then a boundary", $realtime, value);
      core_before = core_cfg;
      reg_write(GR_REG_GAIN_CTRL, '{value[7:0], value[15:8]});
      wait_cycles(8);
      check(core_cfg.gain_mode == core_before.gain_mode && core_cfg.gain_switch == core_before.gain_switch,
            "GAIN_CTRL reached the snapshot without a boundary");
      reg_read(GR_REG_GAIN_CTRL, 2, data);
      check({data[1], data[0]} == (value & ~16'(read_zero["GAIN_CTRL"])),
            $sformatf("GAIN_CTRL reads 0x%04h after 0x%04h was written", {data[1], data[0]}, value));
      pulse_boundary();
      wait_cycles(3);
      check(core_cfg.gain_mode == gain_mode_e'(value[GAIN_CTRL_MODE_LSB+:2]) &&
            core_cfg.gain_switch == code_t'(value[GAIN_CTRL_SWITCH_LSB+:12]),
            $sformatf("mode %0d and switch 0x%03h in the snapshot after the boundary", core_cfg.gain_mode,
                      core_cfg.gain_switch));
    end

    // A boundary inside a write over GAIN_CTRL waits for the STOP
    for (int round = 0; round < 3; round++) begin
      data = '{random_byte(), random_byte(), random_byte()};
      data[0][GAIN_CTRL_MODE_LSB+:2] = 2'(core_cfg.gain_mode + 1);
      $display("[%0t] gain: GAIN_CTRL = 0x%02h%02h in a 3-byte write with a boundary inside", $realtime, data[1],
               data[0]);
      write_boundary_inside(GR_REG_GAIN_CTRL, data, '1);
      check(core_cfg.gain_mode == gain_mode_e'(data[0][GAIN_CTRL_MODE_LSB+:2]),
            $sformatf("mode %0d in the snapshot after the STOP", core_cfg.gain_mode));
      reg_read(GR_REG_GAIN_CTRL, 3, data);
    end

    // Counts up to saturation
    $display("[%0t] gain: %0d low-gain counts per bunch clock", $realtime, GAIN_COUNTS_PER_BUNCH);
    @(negedge clk);
    gain_flood = 1'b1;
    reg_read(GR_REG_CNT_GAIN_LOW, 2, data);
    wait_cycles(65536 / GAIN_COUNTS_PER_BUNCH + 16);
    gain_flood = 1'b0;
    wait_cycles(4);
    reg_read(GR_REG_CNT_GAIN_LOW, 2, data);
    check_gain_counter(data, 0);

    // Soft resets keep the register and the count
    $display("[%0t] gain: both soft resets, then GAIN_CTRL and CNT_GAIN_LOW", $realtime);
    reg_write(GR_REG_SOFT_RESET, '{8'h03});
    wait_cycles(4);
    reg_read(GR_REG_GAIN_CTRL, 2, data);
    reg_read(GR_REG_CNT_GAIN_LOW, 2, data);
    check_gain_counter(data, 0);

    // Clear by each byte, then count at random with reads and clears
    for (int offset = 0; offset < 2; offset++) begin
      $display("[%0t] gain: clear CNT_GAIN_LOW by its byte %0d", $realtime, offset);
      reg_write(8'(GR_REG_CNT_GAIN_LOW + offset), '{random_byte()});
      reg_read(GR_REG_CNT_GAIN_LOW, 2, data);
    end
    traffic = 1'b1;
    for (int round = 0; round < 12; round++) begin
      $display("[%0t] gain: read CNT_GAIN_LOW in traffic", $realtime);
      reg_read(GR_REG_CNT_GAIN_LOW - $urandom_range(0, 2), 4, data);
      if (round % 4 == 3) reg_write(8'(GR_REG_CNT_GAIN_LOW + $urandom_range(0, 1)), '{8'h00});
    end
    traffic = 1'b0;
    wait_cycles(4);
    reg_read(GR_REG_CNT_GAIN_LOW, 2, data);
  endtask

  // The train settings reach their shadows at a boundary only
  task automatic test_settle();
    logic [7:0] data[$];
    bx_cfg_t shadow_before;
    test_name = "settle";
    for (int round = 0; round < 4; round++) begin
      logic [15:0] values[3];
      foreach (values[index]) values[index] = (round == 0) ? 16'hFFFF : (round == 1) ? 16'h0000 : 16'($urandom);
      data = {};
      foreach (values[index]) data = {data, values[index][7:0], values[index][15:8]};
      $display("[%0t] settle: FE_SETTLE %0d, ADC_SETTLE %0d, HOLD_LIMIT %0d", $realtime, values[0], values[1],
               values[2]);
      shadow_before = bx_cfg;
      reg_write(GR_REG_FE_SETTLE, data);
      wait_cycles(8);
      check(bx_cfg == shadow_before, "shadows changed without a boundary");
      check({direct.run, direct.cal_en, direct.pwr_force} == ctrl_applied, "direct settings changed");
      reg_read(GR_REG_FE_SETTLE, 6, data);
      pulse_boundary();
      wait_cycles(2);
      check(bx_cfg.fe_settle == values[0] && bx_cfg.adc_settle == values[1] && bx_cfg.hold_limit == values[2],
            $sformatf("shadows %0d %0d %0d after the boundary", bx_cfg.fe_settle, bx_cfg.adc_settle,
                      bx_cfg.hold_limit));
    end
  endtask

  task automatic test_spikes();
    test_name = "spikes";
    $display("[%0t] spikes: SCL and SDA spikes shorter than 50 ns on every transfer", $realtime);
    u_master.spikes = 1'b1;
    test_autoinc();
    test_boundary();
    test_sreset();
    test_name = "spikes";
    u_master.spikes = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Main

  initial begin
    string tests;
    int operations;
    $timeformat(-9, 1, " ns", 12);
    if (!$value$plusargs("test=%s", tests)) tests = "all";
    if (!$value$plusargs("operations=%d", operations)) operations = 60;
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    chip_id = 8'($urandom);
    target_address = {I2C_ADDR_BASE, chip_id[3:0]};
    build_map();
    history = new[latched_entries.size()];
    clear_bases = new[latched_entries.size()];
    foreach (history[slot]) history[slot] = new[RING];
    foreach (counter_entries[index]) cumulative.push_back(0);
    slot_automask = latched_slot[find("AUTOMASK")];
    slot_bcid = latched_slot[find("BCID")];
    slot_evcount = latched_slot[find("EVENT_COUNT")];
    slot_orbit = latched_slot[find("ORBIT")];
    slot_free = latched_slot[find("FREE_COLUMNS")];
    slot_aq = latched_slot[find("AQ_LEVEL")];
    slot_phase = latched_slot[find("TRAIN_PHASE")];
    reset_models();
    $display("tb_cfg: %s build, %0d channels, %0d columns, bunch clock %0.1f ns, I2C %0d kHz, chip ID 0x%02h",
             TRAIN ? "train" : "continuous", CHANNELS, COLUMNS, PERIOD, int'(1.0e6 / (T_LOW + T_HIGH)), chip_id);

    repeat (6) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    u_master.arm();

    if (tests == "all" || tests == "reset") test_reset();
    if (tests == "all" || tests == "access") test_access();
    if (tests == "all" || tests == "autoinc") test_autoinc();
    if (tests == "all" || tests == "nack") test_nack();
    if (tests == "all" || tests == "repeated") test_repeated_start();
    if (tests == "all" || tests == "clamp") test_clamp();
    if (tests == "all" || tests == "boundary") test_boundary();
    if (tests == "all" || tests == "sreset") test_sreset();
    if (tests == "all" || tests == "indirect") test_indirect();
    if (tests == "all" || tests == "upset") test_upset();
    if (tests == "all" || tests == "status") test_status();
    if (tests == "all" || tests == "counters") test_counters(operations);
    if (tests == "all" || tests == "saturation") test_saturation();
    if (tests == "all" || tests == "spikes") test_spikes();
    if (tests == "all" || tests == "settle") test_settle();
    if (tests == "all" || tests == "fine") test_fine();
    if (tests == "all" || tests == "gain") test_gain();
    sig_tests(tests);

    wait_cycles(20);
    check(!boundary_owed, "boundary still owed at the end");
    errors += u_master.errors;
    $display("  cover fine_ctrl_boundary: %0d", fine_ctrl_boundaries);
    $display("  cover fine_counter_saturated: %0d", fine_saturated_reads);
    $display("  cover fine_lock_high: %0d", fine_lock_high_reads);
    $display("  cover fine_lock_low: %0d", fine_lock_low_reads);
    $display("  cover fine_train_zero: %0d", fine_train_zero_reads);
    $display("  cover gain_ctrl_boundary: %0d", gain_ctrl_boundaries);
    $display("  cover gain_counter_saturated: %0d", gain_saturated_reads);
    sig_report();
    $display("tb_cfg: %0d checks, %0d loads, %0d soft-reset requests, %0d indirect requests", checks, loads,
             sreq_pulses, requests);
    $display("tb_cfg: %0d SDA changes by the target, latest %0.1f ns after SCL fell (limit %0.1f ns)",
             u_master.oe_changes, u_master.oe_delay_max, T_VD_DAT - T_RISE);
    if (errors == 0) begin
      $display("PASS: tb_cfg %s %s", TRAIN ? "train" : "continuous", tests);
      $finish;
    end else begin
      $fatal(1, "FAIL: tb_cfg %s %s, %0d errors", TRAIN ? "train" : "continuous", tests, errors);
    end
  end

endmodule
