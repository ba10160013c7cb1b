// Continuous-build top-level testbench

module tb_cont_top;
  import tb_cont_pkg::*;

`ifdef GR_GATES
  localparam int RESET_BUNCHES = 4;
`else
  localparam int RESET_BUNCHES = 16;
`endif
  localparam int TAIL_BUNCHES = 300;
  localparam int PROGRESS_BUNCHES = 10000;

  // Clocks and reset
  logic clk_bx = 1'b0;
  logic clk_core = 1'b0;
  logic rst_n = 1'b0;
  logic checks_on = 1'b0;
  real core_period = 2.604;
  int bunch = -1_000_000;

  // Chip pins
  logic [7:0] chip_id = 8'h35;
  logic scl;
  logic sda;
  logic sda_oe;
  logic [7:0] fcmd;
  logic [CHANNELS-1:0] disc;
  logic [CHANNELS-1:0] gain;
  logic ext_trig;
  logic trig_valid;
  logic noise_veto;
  logic col_sel_en;
  logic [$clog2(COLUMNS)-1:0] col_sel;
  logic [COLUMNS-1:0] col_erase;
  logic chip_sat;
  logic cal_pulse;
  logic pwr_analog;
  logic pwr_adc;
  logic pwr_link;
  logic rd_col_en;
  logic [$clog2(COLUMNS)-1:0] rd_col;
  logic rd_time;
  logic ramp_reset;
  logic ramp_start;
  logic [2:0] ramp_range;
  logic rd_dual;
  logic [CHANNELS-1:0] cmp;
  logic [CHANNELS-1:0] cmp_low;
  logic [31:0] up_data;
  logic up_throttle;
  logic [31:0] tp_data;
  logic busy;
`ifdef GR_FINE
  logic [FINE_REGS-1:0] fine_ready;
  logic [6:0] fine_sel;
  logic fine_clear;
  logic [6:0] fine_clear_sel;
  logic [31:0] fine_taps;
  logic [8:0] fine_coarse_rise;
  logic [8:0] fine_coarse_fall;
  logic [8:0] fine_count_rise;
  logic [8:0] fine_count_fall;
  logic fine_lock;
`endif

  // Between the memory and the comparators
  real cell_value[CHANNELS];
  real cell_delay[CHANNELS];
  real cell_low_value[CHANNELS];
  real cell_low_delay[CHANNELS];
  int read_bunch;

  // Error counts of the models
  int errors = 0;
  int amem_errors;
  int cmp_errors;
  int i2c_errors;
  int rx_errors;
  int tp_errors;
  int fine_errors;
  int frames;
  int accepts;
  int resyncs;
  int ecrs;
  int corrected;
  int dropped;

  // Register settings the testbench has written
  logic [15:0] gain_ctrl_register = 16'hF000;
  logic [1:0] gain_mode_loaded = 2'd0;
  logic [15:0] ind_addr_register = '0;
  logic [63:0] ind_data_register = '0;
  logic run_level = 1'b0;
  logic cal_enable = 1'b0;
  int run_bunches = 0;
  int run_stop_grace = 0;
  int depth_register = COLUMNS;
  int depth_active = COLUMNS;
  int depth_limit = COLUMNS;

  // Run options
  string case_name = "";
  string stimulus_path = "";
  string model_path = "";
  int reset_at = -1;
  int throttle_percent = 0;
  bit probe_sreset = 1'b0;
  bit probe_sig = 1'b0;
  bit pass_figures = 1'b0;
  bit expect_overflow = 1'b0;
  real loss_target = -1.0;
  int watchdog_bunches = 0;
  longint bunches_run = 0;
  longint released_at = 0;

  // Stimulus file
  int stimulus_file = 0;
  int line_number = 0;
  string line = "";
  int line_bunch = -1;
  string line_key = "";
  bit have_line = 1'b0;
  bit end_seen = 1'b0;
  int end_bunch = 0;
  int drain = 0;
  bit lossy_stimulus = 1'b0;

  // Clock phases of an interpolator case in ps: core period, first core edge after bunch 0 starts, DLL skew and
  // reference skew
  bit clocks_given = 1'b0;
  int clock_core_ps = 2604;
  int clock_core_phase_ps = 0;
  int clock_dll_ps = 0;
  int clock_skew_ps = 0;
  longint core_first_rise_ps = 0;

  always #(BUNCH_PERIOD / 2) clk_bx = ~clk_bx;

  initial begin
    int phase;
    int ppm;
    if ($value$plusargs("core_ppm=%d", ppm)) core_period = core_period * (1.0 + ppm * 1.0e-6);
    phase = $urandom_range(2603);
    if (read_clocks()) begin
      if ($test$plusargs("core_ppm")) $fatal(1, "an interpolator case fixes the core period, drop +core_ppm");
      core_period = clock_core_ps * 1.0e-3;
      phase = core_start_ps();
    end
    core_first_rise_ps = longint'(phase) + longint'(core_period * 500.0);
    configure_interpolator();
    #(phase * 1ps);
    forever #(core_period / 2) clk_core = ~clk_core;
  end

  // Hold the design's assertions off until its reset has reached every flop
  initial begin
    if ($test$plusargs("assert_after_reset")) begin
      $assertoff(0, u_dut);
      repeat (4) @(posedge clk_bx);
      $asserton(0, u_dut);
      $display("tb_cont_top: design assertions on after %0d bunch edges in reset", 4);
    end
  end

  // Device under test

  gr_cont_top u_dut (
      .i_clk_bx     (clk_bx),
      .i_clk_core   (clk_core),
      .i_rst_n      (rst_n),
      .i_chip_id    (chip_id),
      .i_scl        (scl),
      .i_sda        (sda),
      .o_sda_oe     (sda_oe),
      .i_fcmd       (fcmd),
      .i_disc       (disc),
      .i_gain       (gain),
      .i_ext_trig   (ext_trig),
      .i_trig_valid (trig_valid),
      .i_noise_veto (noise_veto),
      .o_col_sel_en (col_sel_en),
      .o_col_sel    (col_sel),
      .o_col_erase  (col_erase),
      .o_chip_sat   (chip_sat),
      .o_cal_pulse  (cal_pulse),
      .o_pwr_analog (pwr_analog),
      .o_pwr_adc    (pwr_adc),
      .o_pwr_link   (pwr_link),
      .o_rd_col_en  (rd_col_en),
      .o_rd_col     (rd_col),
      .o_rd_time    (rd_time),
      .o_ramp_reset (ramp_reset),
      .o_ramp_start (ramp_start),
      .o_ramp_range (ramp_range),
      .o_rd_dual    (rd_dual),
      .i_cmp        (cmp),
      .i_cmp_low    (cmp_low),
      .o_up_data    (up_data),
      .i_up_throttle(up_throttle),
      .o_tp_data    (tp_data),
`ifdef GR_FINE
      .i_fine_ready (fine_ready),
      .o_fine_sel   (fine_sel),
      .o_fine_clear (fine_clear),
      .o_fine_clear_sel(fine_clear_sel),
      .i_fine_taps  (fine_taps),
      .i_fine_coarse_rise(fine_coarse_rise),
      .i_fine_coarse_fall(fine_coarse_fall),
      .o_fine_count_rise(fine_count_rise),
      .o_fine_count_fall(fine_count_fall),
      .i_fine_lock  (fine_lock),
`endif
      .o_busy       (busy)
  );

  // Bus-functional models

  tb_fcmd u_fcmd (
      .o_fcmd     (fcmd),
      .o_accepts  (accepts),
      .o_resyncs  (resyncs),
      .o_ecrs     (ecrs),
      .o_corrected(corrected),
      .o_dropped  (dropped)
  );

  tb_disc u_disc (
      .i_clk_core  (clk_core),
      .o_disc      (disc),
      .o_ext_trig  (ext_trig),
      .o_gain      (gain),
      .o_trig_valid(trig_valid),
      .o_noise_veto(noise_veto)
  );

  tb_amem u_amem (
      .i_clk_bx    (clk_bx),
      .i_clk_core  (clk_core),
      .i_rst_n     (rst_n),
      .i_checks_on (checks_on),
      .i_bunch     (bunch),
      .i_col_sel_en(col_sel_en),
      .i_col_sel   (col_sel),
      .i_col_erase (col_erase),
      .i_gain      (gain),
      .i_rd_col_en (rd_col_en),
      .i_rd_col    (rd_col),
      .i_rd_time   (rd_time),
      .i_rd_dual   (rd_dual),
      .o_value     (cell_value),
      .o_delay     (cell_delay),
      .o_low_value (cell_low_value),
      .o_low_delay (cell_low_delay),
      .o_read_bunch(read_bunch),
      .o_errors    (amem_errors)
  );

  tb_cmp u_cmp (
      .i_ramp_reset (ramp_reset),
      .i_ramp_start (ramp_start),
      .i_ramp_range (ramp_range),
      .i_rd_col_en  (rd_col_en),
      .i_rd_time    (rd_time),
      .i_rd_dual    (rd_dual),
      .i_value      (cell_value),
      .i_delay      (cell_delay),
      .i_low_value  (cell_low_value),
      .i_low_delay  (cell_low_delay),
      .i_read_bunch (read_bunch),
      .i_core_period(core_period),
      .o_cmp        (cmp),
      .o_cmp_low    (cmp_low),
      .o_errors     (cmp_errors)
  );

  tb_i2c_master u_i2c (
      .i_clk_bx(clk_bx),
      .i_bunch (bunch),
      .i_sda_oe(sda_oe),
      .o_scl   (scl),
      .o_sda   (sda),
      .o_errors(i2c_errors)
  );

  tb_uplink_rx u_rx (
      .i_clk_bx     (clk_bx),
      .i_rst_n      (rst_n),
      .i_checks_on  (checks_on),
      .i_bunch      (bunch),
      .i_up_data    (up_data),
      .i_col_sel_en (col_sel_en),
      .i_col_sel    (col_sel),
      .i_ecrs       (ecrs),
      .o_up_throttle(up_throttle),
      .o_frames     (frames),
      .o_errors     (rx_errors)
  );

  tb_tp_rx u_tp_rx (
      .i_clk_bx   (clk_bx),
      .i_rst_n    (rst_n),
      .i_checks_on(checks_on),
      .i_bunch    (bunch),
      .i_disc     (disc),
      .i_tp_data  (tp_data),
      .o_errors   (tp_errors)
  );

`ifdef GR_FINE
  tb_fine u_fine (
      .i_clk_core        (clk_core),
      .i_clk_bx          (clk_bx),
      .i_rst_n           (rst_n),
      .i_checks_on       (checks_on),
      .i_bunch           (bunch),
      .i_disc            (disc),
      .i_col_sel_en      (col_sel_en),
      .i_running         (run_level),
      .i_rd_col_en       (rd_col_en),
      .i_read_bunch      (read_bunch),
      .i_fine_sel        (fine_sel),
      .i_fine_clear      (fine_clear),
      .i_fine_clear_sel  (fine_clear_sel),
      .i_fine_count_rise (fine_count_rise),
      .i_fine_count_fall (fine_count_fall),
      .o_fine_ready      (fine_ready),
      .o_fine_taps       (fine_taps),
      .o_fine_coarse_rise(fine_coarse_rise),
      .o_fine_coarse_fall(fine_coarse_fall),
      .o_fine_lock       (fine_lock),
      .o_errors          (fine_errors)
  );
`else
  assign fine_errors = 0;
`endif

  function automatic void error(string text);
    errors++;
    $display("ERROR %0t bunch %0d: %s", $realtime, bunch, text);
  endfunction

  // Interpolator

  function automatic longint now_ps();
    return longint'($realtime * 1000.0);
  endfunction

  // Take the clock phases from the clocks line of the stimulus, before the core clock starts
  function automatic bit read_clocks();
    string name;
    string path;
    string text;
    string key;
    int file;
    int at;
    int bunch_ps;
    if (!$value$plusargs("case=%s", name)) return 1'b0;
    path = {"dv/tests/cases/", name, ".stim"};
    void'($value$plusargs("stim=%s", path));
    file = $fopen(path, "r");
    if (file == 0) return 1'b0;
    while ($fgets(text, file) != 0) begin
      if (text.len() == 0 || text[0] == "#" || text[0] == "\n") continue;
      if ($sscanf(text, "%d %s", at, key) != 2 || at > 0) break;
      if (key != "clocks") continue;
      if ($sscanf(text, "%d %s %d %d %d %d %d", at, key, bunch_ps, clock_core_ps, clock_core_phase_ps, clock_dll_ps,
                  clock_skew_ps) != 7 || bunch_ps != int'(BUNCH_PERIOD / 1ps) || clock_core_ps % 2 != 0)
        $fatal(1, "%s: clocks line '%s' is not for this testbench", path, chomp(text));
      clocks_given = 1'b1;
    end
    $fclose(file);
    return clocks_given;
  endfunction

  // Delay before the first core clock toggle that puts a rising edge the stimulus phase after the edge that
  // starts bunch 0, which comes RESET_BUNCHES + 1 rising bunch edges after time 0
  function automatic int core_start_ps();
    longint bunch_zero = longint'(BUNCH_PERIOD / 1ps) / 2 + longint'(RESET_BUNCHES) * longint'(BUNCH_PERIOD / 1ps);
    longint start = bunch_zero + clock_core_phase_ps - clock_core_ps / 2;
    return int'((start % clock_core_ps + clock_core_ps) % clock_core_ps);
  endfunction

  // Phase of the core clock at a time: from there to the next rising edge
  function automatic int core_phase_at(longint time_ps);
    longint core_ps = longint'(core_period * 1000.0);
    return int'(((core_first_rise_ps - time_ps) % core_ps + core_ps) % core_ps);
  endfunction

  function automatic void configure_interpolator();
`ifdef GR_FINE
    if (!clocks_given) begin
      clock_dll_ps = $urandom_range(560, 0) - 280;
      clock_skew_ps = $urandom_range(3700, 0) - 1850;
    end
    u_fine.configure(int'(core_period * 1000.0), clock_dll_ps, clock_skew_ps);
`endif
  endfunction

  // Check that bunch 0 starts the stimulus phase before a rising core edge
  always @(bunch) begin
    if (bunch == 0 && clocks_given && core_phase_at(now_ps()) != clock_core_phase_ps)
      error($sformatf("bunch 0 starts %0d ps before a rising core edge, the stimulus gives %0d ps",
                      core_phase_at(now_ps()), clock_core_phase_ps));
  end

  // Wait after i_rst_n in traffic until the replayed bunch 0 has the core phase of the stimulus again
  task automatic align_replay_clock();
    int waited = 0;
    if (!clocks_given) return;
    while (core_phase_at(now_ps() + longint'(BUNCH_PERIOD / 1ps)) != clock_core_phase_ps) begin
      @(posedge clk_bx);
      bunch++;
      waited++;
    end
    $display("%0t: %0d bunches more for the core clock phase of the stimulus", $realtime, waited);
`ifdef GR_FINE
    u_fine.restart();
`endif
  endtask

  // Bubbles of a pulse's leading edge
  function automatic void edge_flips(int channel, realtime delay, logic [31:0] flips);
`ifdef GR_FINE
    u_fine.set_flips(channel, now_ps() + longint'(delay / 1ps), flips);
`else
    error($sformatf("%s:%0d: bubbles need the interpolator pins", stimulus_path, line_number));
`endif
  endfunction

  // Lock, reference bubbles and skew lines
  task automatic interpolator_line(string key);
    int level;
    real offset;
    logic [31:0] value;
    int skew;
    case (key)
      "clocks": if (line_bunch != 0) error($sformatf("%s:%0d: clocks line after bunch 0", stimulus_path, line_number));
`ifdef GR_FINE
      "lock": begin
        void'($sscanf(line, "%d %s %f %d", line_bunch, line_key, offset, level));
        u_fine.set_lock(BUNCH_PERIOD / 2 + offset * 1ns, level[0]);
      end
      "refflip": begin
        void'($sscanf(line, "%d %s %h", line_bunch, line_key, value));
        u_fine.set_reference_flips(value);
      end
      "skew": begin
        void'($sscanf(line, "%d %s %d", line_bunch, line_key, skew));
        u_fine.set_skew(skew);
      end
      "taps": u_fine.set_taps(line);
`endif
      default: error($sformatf("%s:%0d: '%s' needs the interpolator pins", stimulus_path, line_number, key));
    endcase
  endtask

  // Print each read of the feature's registers, highest byte first
  function automatic void feature_line();
    byte unsigned seen[];
    seen = new[u_i2c.last_read_count];
    foreach (seen[index]) seen[index] = u_i2c.last_read_value[8*index+:8];
    $display("tb_cont_top: feature read at bunch %0d from %02x: %s", u_i2c.last_read_start,
             u_i2c.last_read_address, bytes_hex(seen));
  endfunction

  // Counters of the interpolator at each completed read
  int fine_reads_seen = 0;
  always @(negedge clk_bx) begin
    if (u_i2c.reads_done != fine_reads_seen) begin
      fine_reads_seen = u_i2c.reads_done;
      errors += fine_check_read(u_i2c.last_read_start, u_i2c.last_read_address, u_i2c.last_read_count,
                                u_i2c.last_read_value[511:0]);
      errors += sig_check_read(u_i2c.last_read_start, u_i2c.last_read_address, u_i2c.last_read_count,
                               u_i2c.last_read_value[511:0]);
      if (u_i2c.last_read_address >= 8'h7C && u_i2c.last_read_address <= 8'h9B) feature_line();
    end
  end

  function automatic void finish_interpolator();
    foreach (fine_counter_checked[index])
      if (!fine_counter_checked[index])
        error($sformatf("the counter read at bunch %0d, address %02x, never completed", fine_counter_start[index],
                        fine_counter_address[index]));
    foreach (sig_checked[index])
      if (!sig_checked[index])
        error($sformatf("the ranged read at bunch %0d, address %02x, never completed", sig_start[index],
                        sig_address[index]));
    foreach (sig_advance_checked[index])
      if (!sig_advance_checked[index])
        error($sformatf("the pass count at %02x read at bunch %0d was never read again at bunch %0d",
                        sig_advance_address[index], sig_advance_first[index], sig_advance_second[index]));
`ifdef GR_FINE
    u_fine.finish();
`endif
  endfunction

`ifndef GR_GATES
  // Upsets and flips

  localparam int COPIES = 3;
  localparam int REGISTER_FIELDS = 25;
  localparam int TP_FIELD = REGISTER_FIELDS;
  localparam int FINE_FIELD = REGISTER_FIELDS + 1;
  localparam int GAIN_FIELD = REGISTER_FIELDS + 2;
  localparam int BX_SHADOW = REGISTER_FIELDS + 3;
  localparam int CORE_SHADOW = REGISTER_FIELDS + 4;
  localparam int CTRL_APPLIED = REGISTER_FIELDS + 5;
  localparam int TP_SHADOW = REGISTER_FIELDS + 6;
  localparam int UPSET_TARGETS = REGISTER_FIELDS + 7;

  // Triplicated registers in the order of the register file's fields, then those outside it
  localparam string UPSET_NAME[UPSET_TARGETS] = '{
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
      "CRC_CTRL",
      "REG_CRC_REF",
      "TAB_CRC_REF",
      "TP_CTRL",
      "FINE_CTRL",
      "GAIN_CTRL",
      "BX_SHADOW",
      "CORE_SHADOW",
      "CTRL_APPLIED",
      "TP_SHADOW"
  };

  int copy_width[UPSET_TARGETS];
  int upset_bit[UPSET_TARGETS];
  logic [COPIES-1:0] upset_copies[UPSET_TARGETS];
  int upset_requests[UPSET_TARGETS];
  int upsets_applied = 0;
  int flips_applied = 0;

  // Flip the asked bit of one copy when its target is asked, so that the write-back at the next edge repairs
  // it. The flipped value is written straight into the flop, because a force on these flops slows the Verilator
  // build of the whole testbench many times over.
`define TB_UPSET_COPY(TARGET, COPY_R) \
  always @(upset_requests[TARGET]) begin \
    if (upset_copies[TARGET][copy]) begin \
      logic [255:0] value; \
      value = 256'(COPY_R); \
      value[upset_bit[TARGET]] = !value[upset_bit[TARGET]]; \
      COPY_R = $bits(COPY_R)'(value); \
    end \
  end

  for (genvar target = 0; target < REGISTER_FIELDS; target++) begin : g_upset_field
    for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
      `TB_UPSET_COPY(target, u_dut.u_core.u_cfg.u_regs.g_field[target].u_field.g_copy[copy].u_copy.copy_r)
    end
    initial copy_width[target] = $bits(u_dut.u_core.u_cfg.u_regs.g_field[target].u_field.g_copy[0].u_copy.copy_r);
  end

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_upset_other
    `TB_UPSET_COPY(TP_FIELD, u_dut.u_core.u_cfg.u_regs.u_tp_ctrl.g_tp_ctrl.u_tp_field.g_copy[copy].u_copy.copy_r)
    `TB_UPSET_COPY(FINE_FIELD, u_dut.u_core.u_cfg.u_regs.g_fine_ctrl.u_fine_field.g_copy[copy].u_copy.copy_r)
    `TB_UPSET_COPY(GAIN_FIELD, u_dut.u_core.u_cfg.u_regs.u_gain_field.g_copy[copy].u_copy.copy_r)
    `TB_UPSET_COPY(BX_SHADOW, u_dut.u_core.u_cfg.u_regs.u_bx_shadow.g_copy[copy].u_copy.copy_r)
    `TB_UPSET_COPY(CORE_SHADOW, u_dut.u_core.u_cfg.u_regs.u_core_shadow.g_copy[copy].u_copy.copy_r)
    `TB_UPSET_COPY(CTRL_APPLIED, u_dut.u_core.u_cfg.u_regs.u_ctrl_applied.g_copy[copy].u_copy.copy_r)
    `TB_UPSET_COPY(TP_SHADOW, u_dut.u_core.u_cfg.u_regs.u_tp_ctrl.g_tp_ctrl.u_tp_shadow.g_copy[copy].u_copy.copy_r)
  end

`undef TB_UPSET_COPY

  initial begin
    copy_width[TP_FIELD] = $bits(u_dut.u_core.u_cfg.u_regs.u_tp_ctrl.g_tp_ctrl.u_tp_field.g_copy[0].u_copy.copy_r);
    copy_width[FINE_FIELD] = $bits(u_dut.u_core.u_cfg.u_regs.g_fine_ctrl.u_fine_field.g_copy[0].u_copy.copy_r);
    copy_width[GAIN_FIELD] = $bits(u_dut.u_core.u_cfg.u_regs.u_gain_field.g_copy[0].u_copy.copy_r);
    copy_width[BX_SHADOW] = $bits(u_dut.u_core.u_cfg.u_regs.u_bx_shadow.g_copy[0].u_copy.copy_r);
    copy_width[CORE_SHADOW] = $bits(u_dut.u_core.u_cfg.u_regs.u_core_shadow.g_copy[0].u_copy.copy_r);
    copy_width[CTRL_APPLIED] = $bits(u_dut.u_core.u_cfg.u_regs.u_ctrl_applied.g_copy[0].u_copy.copy_r);
    copy_width[TP_SHADOW] = $bits(u_dut.u_core.u_cfg.u_regs.u_tp_ctrl.g_tp_ctrl.u_tp_shadow.g_copy[0].u_copy.copy_r);
  end

`ifndef GR_GATES
  // Signature timing
  tb_sig_figures #(
      .BUILD_NAME      ("cont"),
      .TABLE_IDLE_LIMIT(1200)
  ) u_sig_figures (
      .clk_bx        (clk_bx),
      .clk_core      (clk_core),
      .enable        (pass_figures),
      .sig_rst_n     (u_dut.u_core.u_cfg.u_sig.i_rst_n),
      .image_write   (u_dut.u_core.u_cfg.u_sig.i_image_write),
      .reg_crc_passes(u_dut.u_core.u_cfg.u_sig.o_reg_crc_passes),
      .crc_status    (u_dut.u_core.u_cfg.u_sig.o_status),
      .crc_ctrl      (u_dut.u_core.u_cfg.u_sig.i_crc_ctrl),
      .tab_rst_n     (u_dut.u_core.u_tabcrc.i_rst_n),
      .msg_valid     (u_dut.u_core.u_tabcrc.o_msg_valid),
      .msg_ready     (u_dut.u_core.u_tabcrc.i_msg_ready),
      .message       (u_dut.u_core.u_tabcrc.o_msg),
      .epoch         (u_dut.u_core.u_tabcrc.i_epoch),
      .table_write   (u_dut.u_core.u_tabcrc.i_ped_write || u_dut.u_core.u_tabcrc.i_tp_write),
      .stream_valid  (u_dut.u_core.u_ped.i_c_valid),
      .mailbox_valid (u_dut.u_core.u_ped.i_mreq_valid)
  );
`endif

  // Bits of the register image among the upset targets
  function automatic bit in_register_image(int target, int bit_index);
    case (UPSET_NAME[target])
      "IND_ADDR", "IND_DATA", "CRC_CTRL", "REG_CRC_REF", "TAB_CRC_REF": return 1'b0;
      "GAIN_CTRL": return bit_index < 2 || bit_index > 3;
      default: return target < BX_SHADOW;
    endcase
  endfunction

  function automatic int upset_index(string name);
    foreach (UPSET_NAME[index]) if (UPSET_NAME[index] == name) return index;
    return -1;
  endfunction

  // Flip one or two copies of a bit at a time into the bunch, from an upset line
  task automatic upset_line();
    string name;
    int bit_index;
    int copies;
    real offset;
    int target;
    void'($sscanf(line, "%d %s %s %d %d %f", line_bunch, line_key, name, bit_index, copies, offset));
    target = upset_index(name);
    if (target < 0 || bit_index < 0 || bit_index >= copy_width[target] || copies < 1 || copies > 6
        || copies == 7 || $countones(copies) > 2) begin
      error($sformatf("%s:%0d: no upset of %s bit %0d copies %0d", stimulus_path, line_number, name, bit_index,
                      copies));
      return;
    end
    fork
      begin
        #(BUNCH_PERIOD / 2 + offset * 1ns);
        upset_bit[target] = bit_index;
        upset_copies[target] = COPIES'(copies);
        upset_requests[target]++;
        upsets_applied++;
`ifndef GR_GATES
        if ($countones(copies) > 1)
          u_sig_figures.time_double(name, bit_index, target >= BX_SHADOW, in_register_image(target, bit_index),
                                    bunch);
`endif
      end
    join_none
  endtask

  // Flip a bit of a pedestal table word in the RAM model
  function automatic void pedestal_flip(int index, int bit_index);
    logic [63:0] word;
    word = u_dut.u_core.u_ped.u_table_ram.g_flops.mem[index];
    word[bit_index] = !word[bit_index];
    u_dut.u_core.u_ped.u_table_ram.g_flops.mem[index] = word;
    flips_applied++;
  endfunction

  // Flip a bit of a trigger-primitive setting, numbered as indirect target 3 reads it
  function automatic void setting_flip(int index, int bit_index);
    if (index >= CHANNELS) begin
      u_dut.u_core.g_tp.u_tp.u_cfg.thr_r[index-CHANNELS][bit_index] =
          !u_dut.u_core.g_tp.u_tp.u_cfg.thr_r[index-CHANNELS][bit_index];
    end else if (bit_index < 8) begin
      u_dut.u_core.g_tp.u_tp.u_cfg.offset_r[index][bit_index] =
          !u_dut.u_core.g_tp.u_tp.u_cfg.offset_r[index][bit_index];
    end else if (bit_index < 10) begin
      u_dut.u_core.g_tp.u_tp.u_cfg.map_r[index][bit_index-8] = !u_dut.u_core.g_tp.u_tp.u_cfg.map_r[index][bit_index-8];
    end else begin
      u_dut.u_core.g_tp.u_tp.u_cfg.enable_r[index] = !u_dut.u_core.g_tp.u_tp.u_cfg.enable_r[index];
    end
    flips_applied++;
  endfunction

  task automatic flip_line();
    string kind = line_key;
    int index;
    int bit_index;
    real offset;
    offset = 12.5;
    case (kind)
      "pedflip": begin
        void'($sscanf(line, "%d %s %d %d %f", line_bunch, line_key, index, bit_index, offset));
        if (index < 0 || index >= 2 * CHANNELS || bit_index < 0 || bit_index >= 64) index = -1;
      end
      "tpflip": begin
        void'($sscanf(line, "%d %s %d %d", line_bunch, line_key, index, bit_index));
        if (index < 0 || index >= CHANNELS + 4 || bit_index < 0 || bit_index >= (index < CHANNELS ? 11 : 14))
          index = -1;
      end
      default: index = -1;
    endcase
    if (index < 0) begin
      error($sformatf("%s:%0d: cannot apply '%s'", stimulus_path, line_number, chomp(line)));
      return;
    end
    fork
      begin
        #(BUNCH_PERIOD / 2 + offset * 1ns);
        if (kind == "pedflip") pedestal_flip(index, bit_index);
        else begin
          // The settings unit asserts that its flops change only with a write report, which an upset bypasses
          @(negedge clk_core);
          $assertoff(0, u_dut.u_core.g_tp.u_tp.u_cfg.a_change_reported);
          setting_flip(index, bit_index);
          repeat (4) @(posedge clk_core);
          $asserton(0, u_dut.u_core.g_tp.u_tp.u_cfg.a_change_reported);
        end
      end
    join_none
  endtask

  // Counters of the feature, in the order of the register map, as the counter bank numbers them
  localparam int SIG_COUNTERS = 5;
  localparam int SIG_COUNTER_BASE = 21;
  localparam string SIG_COUNTER_NAME[SIG_COUNTERS] = '{
      "CNT_SEU_REG",
      "CNT_SEU_SHADOW",
      "CNT_SHADOW_ERR",
      "CNT_REG_CRC_ERR",
      "CNT_TAB_CRC_ERR"
  };

  // Write the counter flop directly, because Verilator drops a value forced into it at the release
  function automatic void counter_deposit(int counter, logic [15:0] value);
    case (counter)
      0: u_dut.u_core.u_cfg.u_counters.g_counter[SIG_COUNTER_BASE].value_r = value;
      1: u_dut.u_core.u_cfg.u_counters.g_counter[SIG_COUNTER_BASE+1].value_r = value;
      2: u_dut.u_core.u_cfg.u_counters.g_counter[SIG_COUNTER_BASE+2].value_r = value;
      3: u_dut.u_core.u_cfg.u_counters.g_counter[SIG_COUNTER_BASE+3].value_r = value;
      default: u_dut.u_core.u_cfg.u_counters.g_counter[SIG_COUNTER_BASE+4].value_r = value;
    endcase
  endfunction

  // Flip a bit of the register walker's running CRC, which the next fold carries into the pass
  logic [31:0] walker_forced;
  logic [33:0] message_forced;

  task automatic walker_flip(int bit_index);
    walker_forced = u_dut.u_core.u_cfg.u_sig.state_r;
    walker_forced[bit_index] = !walker_forced[bit_index];
    u_dut.u_core.u_cfg.u_sig.state_r = walker_forced;
    flips_applied++;
    $display("%0t bunch %0d: register walker state %08x after flipping bit %0d, byte %0d of the pass", $realtime,
             bunch, u_dut.u_core.u_cfg.u_sig.state_r, bit_index, u_dut.u_core.u_cfg.u_sig.walk_r);
  endtask

  // Flip a signature bit of the next table message once the crossing has loaded it, before the bunch side
  // copies it two bunch edges later at the earliest
  task automatic message_flip(int bit_index);
    @(u_dut.u_core.u_xdom.tab_req_r);
    #1ps;
    message_forced = 34'(u_dut.u_core.u_xdom.tab_data_r);
    message_forced[bit_index] = !message_forced[bit_index];
    u_dut.u_core.u_xdom.tab_data_r = $bits(u_dut.u_core.u_xdom.tab_data_r)'(message_forced);
    flips_applied++;
    $display("%0t bunch %0d: table message %09x held with signature bit %0d flipped", $realtime, bunch,
             u_dut.u_core.u_xdom.tab_data_r, bit_index);
  endtask

  // Walker and message flips, and counter deposits
  task automatic signature_line();
    string kind = line_key;
    string name;
    int bit_index = -1;
    int value;
    int counter = -1;
    real offset = 12.5;
    case (kind)
      "walkflip": void'($sscanf(line, "%d %s %d %f", line_bunch, line_key, bit_index, offset));
      "msgflip": void'($sscanf(line, "%d %s %d", line_bunch, line_key, bit_index));
      default: begin
        void'($sscanf(line, "%d %s %s %d", line_bunch, line_key, name, value));
        foreach (SIG_COUNTER_NAME[index]) if (SIG_COUNTER_NAME[index] == name) counter = index;
      end
    endcase
    if (kind == "setcount" ? counter < 0 || value < 0 || value > 65535 : bit_index < 0 || bit_index > 31) begin
      error($sformatf("%s:%0d: cannot apply '%s'", stimulus_path, line_number, chomp(line)));
      return;
    end
    fork
      begin
        #(BUNCH_PERIOD / 2 + offset * 1ns);
        case (kind)
          "walkflip": walker_flip(bit_index);
          "msgflip": message_flip(bit_index);
          default: counter_deposit(counter, 16'(value));
        endcase
      end
    join_none
  endtask
`else
  int upsets_applied = 0;
  int flips_applied = 0;

  // Refuse the upsets and flips, because a netlist has none of their flops
  task automatic injection_refused();
    error($sformatf("%s:%0d: '%s' needs the RTL hierarchy and cannot run on a netlist", stimulus_path,
                    line_number, chomp(line)));
  endtask

  task automatic upset_line();
    injection_refused();
  endtask

  task automatic flip_line();
    injection_refused();
  endtask

  task automatic signature_line();
    injection_refused();
  endtask
`endif

  function automatic int total_errors();
    return errors + amem_errors + cmp_errors + i2c_errors + rx_errors + tp_errors + fine_errors;
  endfunction

  // Stimulus reader

  // Read the next line that is not a comment
  function automatic void next_line();
    have_line = 1'b0;
    while ($fgets(line, stimulus_file) != 0) begin
      line_number++;
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      if ($sscanf(line, "%d %s", line_bunch, line_key) != 2) begin
        error($sformatf("%s:%0d: cannot read '%s'", stimulus_path, line_number, chomp(line)));
        continue;
      end
      have_line = 1'b1;
      return;
    end
  endfunction

  function automatic void open_stimulus();
    if (stimulus_file != 0) $fclose(stimulus_file);
    stimulus_file = $fopen(stimulus_path, "r");
    line_number = 0;
    end_seen = 1'b0;
    if (stimulus_file == 0) begin
      error($sformatf("cannot open %s", stimulus_path));
      return;
    end
    next_line();
  endfunction

  // Track the settings that the assertions need, at the STOP of each write
  function automatic void track_write(logic [7:0] address, int count, logic [511:0] value);
    for (int index = 0; index < count; index++) begin
      logic [7:0] data = value[8*index+:8];
      case (8'(address + index))
        8'h02: begin
          if (data[0] && !run_level) begin
            run_bunches = 0;
            depth_active = depth_register;
            gain_mode_loaded = gain_ctrl_register[1:0];
            u_tp_rx.boundary(bunch);
          end
          if (data[0]) run_level = 1'b1;
          else if (run_level) run_stop_grace = 16;
          cal_enable = data[1];
        end
        8'h03: begin
          if (data[1:0] != 0) u_rx.soft_reset_written();
`ifdef GR_FINE
          u_fine.soft_reset_written(data[1:0]);
`endif
          if (probe_sreset && data[1:0] != 0) begin
            logic [511:0] expected = '0;
            logic [511:0] mask = '0;
            expected[0] = run_level;
            mask[7:0] = 8'b0001_1101;
            u_i2c.probe($sformatf("STATUS after soft reset %0d", data[1:0]), 8'h47, 1, expected, mask);
          end
        end
        8'h06: begin
          depth_register = int'(data[5:0]);
          if (depth_register < 4) depth_register = 4;
          if (depth_register > COLUMNS) depth_register = COLUMNS;
        end
        8'h2E, 8'h2F: u_tp_rx.ctrl_byte(int'(address + index) - 'h2E, data);
        8'h30, 8'h31: ind_addr_register[8*(int'(address+index)-'h30)+:8] = data;
        8'h32, 8'h33, 8'h34, 8'h35, 8'h36, 8'h37, 8'h38, 8'h39:
        ind_data_register[8*(int'(address+index)-'h32)+:8] = data;
        8'h3A: statistics_command(data[1:0]);
        8'h3E, 8'h3F: gain_ctrl_register[8*(int'(address+index)-'h3E)+:8] = data;

        // Clear the counts kept for the counters that follow the frames
        8'h60, 8'h61: u_rx.cut_frames = 0;
        8'h64, 8'h65: u_rx.sreset_lost = 0;
        8'h66, 8'h67, 8'h68, 8'h69: u_rx.frames_sent = 0;
        default: ;
      endcase
    end
    depth_limit = depth_active > depth_register ? depth_active : depth_register;
  endfunction

  // Statistics runs started and their ends read back, for the cover points of the gain modes
  logic [1:0] stats_mode = 2'd0;
  logic stats_gain = 1'b0;
  logic stats_status_asked = 1'b0;
  int gain_stats_auto[2] = '{0, 0};
  int gain_stats_mode_abort = 0;

  // Note the mode in force at a statistics start, and whether the next IND_DATA read holds the status
  function automatic void statistics_command(logic [1:0] command);
    logic statistics_control = ind_addr_register[15:12] == 4'd2 && ind_addr_register[11:0] == 12'd0;
    if (command == 2'b10 && statistics_control && ind_data_register[8]) begin
      stats_mode = gain_mode_loaded;
      stats_gain = ind_data_register[4];
    end
    if (command[0]) stats_status_asked = statistics_control;
  endfunction

  // Count a statistics end that a status read shows, once the read has been checked against the model
  function automatic void statistics_read(logic [7:0] address, int count, logic [511:0] value);
    if (address != 8'h32 || count < 2 || !stats_status_asked) return;
    stats_status_asked = 1'b0;
    if (value[1] && !value[2] && stats_mode == 2'd1) gain_stats_auto[stats_gain]++;
    if (value[2] && value[9]) gain_stats_mode_abort++;
  endfunction

  final begin
    $display("  cover gain_stats_auto_low: %0d", gain_stats_auto[0]);
    $display("  cover gain_stats_auto_high: %0d", gain_stats_auto[1]);
    $display("  cover gain_stats_mode_abort: %0d", gain_stats_mode_abort);
  end

  int writes_seen = 0;
  int reads_seen = 0;

  always @(negedge clk_bx) begin
    if (u_i2c.writes_done != writes_seen) begin
      writes_seen = u_i2c.writes_done;
      track_write(u_i2c.last_address, u_i2c.last_count, u_i2c.last_value);
    end
    if (u_i2c.reads_done != reads_seen) begin
      reads_seen = u_i2c.reads_done;
      u_tp_rx.check_read(u_i2c.last_read_start, u_i2c.last_read_address, u_i2c.last_read_count,
                         u_i2c.last_read_value);
      statistics_read(u_i2c.last_read_address, u_i2c.last_read_count, u_i2c.last_read_value[511:0]);
    end
    if (run_stop_grace > 0) begin
      run_stop_grace--;
      if (run_stop_grace == 0) run_level = 1'b0;
    end
    if (run_level) run_bunches++;
  end

  // Apply every line of one bunch, half a bunch before it starts
  task automatic dispatch(int target);
    logic [7:0] code = 8'h00;
    bit have_code = 1'b0;
    int data;
    while (have_line && line_bunch <= target && !end_seen) begin
      int channel;
      int count;
      int span;
      int level;
      real offset;
      real width;
      logic [7:0] address;
      logic [511:0] value;
      string text;
      cell_t values;
      if (line_bunch < target) error($sformatf("%s:%0d: bunch %0d out of order", stimulus_path, line_number,
                                               line_bunch));
      case (line_key)
        "build": begin
          void'($sscanf(line, "%d %s %s", line_bunch, line_key, text));
          if (text != "cont") error($sformatf("%s:%0d: build %s is not the continuous build", stimulus_path,
                                              line_number, text));
        end
        "mode": begin
          void'($sscanf(line, "%d %s %s", line_bunch, line_key, text));
          lossy_stimulus = text == "lossy";
        end
        "fcmd": begin
          if (have_code) error($sformatf("%s:%0d: second fcmd line in bunch %0d", stimulus_path, line_number,
                                         target));
          void'($sscanf(line, "%d %s %h", line_bunch, line_key, code));
          have_code = 1'b1;
        end
        "disc": begin
          logic [31:0] flips;
          flips = '0;
          void'($sscanf(line, "%d %s %d %f %f %h", line_bunch, line_key, channel, offset, width, flips));
          u_disc.pulse(channel, BUNCH_PERIOD / 2 + offset * 1ns, width * 1ns);
          if (flips != '0) edge_flips(channel, BUNCH_PERIOD / 2 + offset * 1ns, flips);
        end
        "tot": begin
          int high;
          int low;
          int pulses;
          logic [31:0] flips;
          low = 1;
          pulses = 1;
          flips = '0;
          void'($sscanf(line, "%d %s %d %f %d %d %d %h", line_bunch, line_key, channel, offset, high, low, pulses,
                        flips));
          u_disc.tot(channel, BUNCH_PERIOD / 2 + offset * 1ns, high, low, pulses, core_period * TOT_PHASE * 1ns);
          if (flips != '0) edge_flips(channel, BUNCH_PERIOD / 2 + offset * 1ns, flips);
        end
        "clocks", "lock", "refflip", "skew", "taps": interpolator_line(line_key);
        "upset": upset_line();
        "pedflip", "tpflip": flip_line();
        "walkflip", "msgflip", "setcount": signature_line();
        "ext": begin
          void'($sscanf(line, "%d %s %f %f", line_bunch, line_key, offset, width));
          u_disc.pulse(-1, BUNCH_PERIOD / 2 + offset * 1ns, width * 1ns);
        end
        "gain": begin
          void'($sscanf(line, "%d %s %h", line_bunch, line_key, value));
          u_disc.set_gain(BUNCH_PERIOD / 2 + 1ns, value[CHANNELS-1:0]);
        end
        "valid": begin
          void'($sscanf(line, "%d %s %d", line_bunch, line_key, level));
          u_disc.set_valid(BUNCH_PERIOD / 2 + 1ns, level[0]);
        end
        "veto": u_disc.veto(BUNCH_PERIOD / 2 + 1ns, BUNCH_PERIOD - 2ns);
        "throttle": begin
          void'($sscanf(line, "%d %s %d", line_bunch, line_key, level));
          u_rx.set_throttle(level[0]);
        end
        "amdef", "amem": begin
          values = EMPTY_CELL;
          values.low_given = 1'b0;
          void'($sscanf(line, "%d %s %d %f %f %f %f", line_bunch, line_key, channel, values.charge,
                        values.charge_delay, values.time_value, values.time_delay));
          if (line_key == "amdef") u_amem.set_default(target, channel, values);
          else u_amem.set_override(target, channel, values);
        end
        "amdualdef", "amdual": begin
          values = EMPTY_CELL;
          if ($sscanf(line, "%d %s %d %f %f %f %f %f %f", line_bunch, line_key, channel, values.charge,
                      values.charge_delay, values.low_charge, values.low_delay, values.time_value,
                      values.time_delay) != 9)
            error($sformatf("%s:%0d: cannot read '%s'", stimulus_path, line_number, chomp(line)));
          if (line_key == "amdualdef") u_amem.set_default(target, channel, values);
          else u_amem.set_override(target, channel, values);
        end
        "wr": begin
          void'($sscanf(line, "%d %s %h %d %h %d", line_bunch, line_key, address, count, value, span));
          u_i2c.write(target, line_number, address, count, value, span);
        end
        "rd": begin
          void'($sscanf(line, "%d %s %h %d %d", line_bunch, line_key, address, count, span));
          u_i2c.read(target, line_number, address, count, span);
        end
        "end": begin
          void'($sscanf(line, "%d %s %d", line_bunch, line_key, drain));
          end_seen = 1'b1;
          end_bunch = target;
        end
        default: error($sformatf("%s:%0d: unknown keyword '%s'", stimulus_path, line_number, line_key));
      endcase
      if (!end_seen) next_line();
    end
    data = u_fcmd.drive(code);

    // A RESYNC is a phase boundary
    if (data == CMD_RESYNC && run_level) depth_active = depth_register;
    if (data == CMD_RESYNC) gain_mode_loaded = gain_ctrl_register[1:0];
    if (data == CMD_RESYNC) u_tp_rx.boundary(target);
    depth_limit = depth_active > depth_register ? depth_active : depth_register;
  endtask

  // Reset in traffic

  // Pull i_rst_n in the middle of a bunch, probe the registers, then replay the stimulus from bunch 0
  task automatic reset_in_traffic();
    logic [511:0] expected = '0;
    logic [COLUMNS-1:0] erased;
    $display("%0t bunch %0d: i_rst_n pulled low in traffic after %0d frames", $realtime, bunch, frames);
    u_i2c.flush();
    #($urandom_range(1000, 10000) * 1ps);
    rst_n = 1'b0;
    void'(u_amem.take_erased());
    repeat (RESET_BUNCHES) begin
      @(posedge clk_bx);
      bunch++;
    end
    erased = u_amem.take_erased();
    if (erased != '1) error($sformatf("columns %08x not erased during i_rst_n", ~erased));
    u_rx.restart();
    u_tp_rx.restart();
    fine_restart();
    u_amem.restart();
    u_fcmd.restart();
    u_i2c.restart();
    u_rx.set_throttle(1'b0);
    run_level = 1'b0;
    cal_enable = 1'b0;
    depth_register = COLUMNS;
    depth_active = COLUMNS;
    depth_limit = COLUMNS;
    #($urandom_range(1000, 10000) * 1ps);
    rst_n = 1'b1;
    released_at = bunches_run;

    // Read CHIP_ID and BUILD_INFO as the first access after the reset
    // Then the counters, CRC_CTRL, CRC_STATUS and both references, which i_rst_n clears. A probe goes to the
    // front of the queue, so this one is queued first.
    if (probe_sig) begin
      logic [511:0] mask = '0;
      mask[95:0] = '1;
      mask[159:128] = '1;
      mask[255:224] = '1;
      u_i2c.probe("counters, CRC_CTRL, CRC_STATUS and references after i_rst_n", 8'h7C, 32, '0, mask);
    end
    expected[15:0] = {8'h01, chip_id};
    u_i2c.probe("CHIP_ID and BUILD_INFO after i_rst_n", 8'h00, 2, expected, 512'hFFFF);
    do begin
      @(posedge clk_bx);
      bunch++;
    end while (!u_i2c.idle());
    repeat (50) begin
      @(posedge clk_bx);
      bunch++;
    end
    align_replay_clock();
    $display("%0t: stimulus replayed from bunch 0, %0d bunches after the release of i_rst_n", $realtime,
             bunches_run - released_at);
    errors += sig_restart(int'(bunches_run - released_at));
    open_stimulus();
    bunch = -1;
  endtask

  // Read the counters that a soft-reset window leaves to the frames received
  task automatic probe_window_counters();
    logic [511:0] expected = '0;
    logic [511:0] mask = '0;
    int truncated = u_rx.truncated_model + u_rx.cut_frames;
    expected[15:0] = 16'(truncated > 65535 ? 65535 : truncated);
    expected[47:32] = 16'(u_rx.sreset_lost);
    expected[79:48] = 32'(u_rx.frames_sent);
    mask[15:0] = '1;
    mask[79:32] = '1;
    $display("%0t bunch %0d: %0d frames cut, %0d events lost to soft resets by the frames received", $realtime,
             bunch, u_rx.cut_frames, u_rx.sreset_lost);
    u_i2c.probe("CNT_TRUNCATED, CNT_SRESET_LOST and CNT_FRAMES", 8'h60, 10, expected, mask);
    do begin
      @(posedge clk_bx);
      bunch++;
    end while (!u_i2c.idle());
  endtask

  // Main sequence

  initial begin
    int count;
    string model_root;
    logic [COLUMNS-1:0] erased;
    model_root = "build/test/cont_top/model";

    // Options
    $timeformat(-9, 1, " ns", 0);
    if (!$value$plusargs("case=%s", case_name)) begin
      $display("FAIL: tb_cont_top needs +case=NAME");
      $fatal(1, "no case");
    end
    stimulus_path = {"dv/tests/cases/", case_name, ".stim"};
    void'($value$plusargs("stim=%s", stimulus_path));
    if ($value$plusargs("unit_work=%s", model_root)) model_root = {model_root, "/model"};
    void'($value$plusargs("model_dir=%s", model_root));
    model_path = {model_root, "/", case_name};
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("throttle=%d", throttle_percent));
    void'($value$plusargs("chip_id=%h", chip_id));
    void'($value$plusargs("watchdog=%d", watchdog_bunches));
    void'($value$plusargs("loss_target=%f", loss_target));
    probe_sreset = $test$plusargs("probe_sreset");
    probe_sig = $test$plusargs("probe_sig");
    pass_figures = $test$plusargs("pass_figures");
    expect_overflow = $test$plusargs("expect_overflow");

    // Model outputs
    count = u_rx.load(model_path, stimulus_path);
    if (count < 0) begin
      $display("FAIL: cont_top %s: cannot read the model outputs in %s", case_name, model_path);
      $fatal(1, "no model outputs");
    end
    if (u_cmp.load({model_path, "/columns.txt"}, !u_rx.lossy) < 0 || u_i2c.load({model_path, "/reads.txt"},
                                                                                stimulus_path) < 0
        || u_tp_rx.load(model_path) < 0) begin
      $display("FAIL: cont_top %s: cannot read columns.txt, reads.txt or tp.txt in %s", case_name, model_path);
      $fatal(1, "no model outputs");
    end
    count = fine_load(model_path);
    if (count < 0) begin
      $display("FAIL: cont_top %s: cannot read line %0d of fine.txt in %s", case_name, -count - 1, model_path);
      $fatal(1, "no model outputs");
    end
    count = sig_load(model_path);
    if (count < 0) begin
      $display("FAIL: cont_top %s: cannot read line %0d of sig.txt in %s", case_name, -count - 1, model_path);
      $fatal(1, "no model outputs");
    end
    u_i2c.target = {3'b101, chip_id[3:0]};
    u_rx.random_throttle_percent(throttle_percent);
    if (watchdog_bunches == 0) begin
      watchdog_bunches = u_rx.end_bunch + u_rx.drain + 5000;
      if (reset_at >= 0) watchdog_bunches += reset_at + 10000;

      // The read of the feature after i_rst_n takes 32,100 bunches
      if (reset_at >= 0 && probe_sig) watchdog_bunches += 33000;
    end
    $display("tb_cont_top: case %s, stimulus %s, model %s", case_name, stimulus_path, model_path);
    $display("tb_cont_top: %0d frames expected%s, end at bunch %0d, drain %0d, core period %.4f ns",
             u_rx.expected_frames, u_rx.lossy ? " (lossy)" : "", u_rx.end_bunch, u_rx.drain, core_period);

    // Reset from a random phase of the bunch clock
    open_stimulus();
    repeat (RESET_BUNCHES) @(posedge clk_bx);
    erased = u_amem.take_erased();
    #($urandom_range(1000, 8000) * 1ps);
    rst_n = 1'b1;
    bunch = -1;
    checks_on = 1'b1;
    if (erased != '1) error($sformatf("columns %08x not erased during i_rst_n", ~erased));
    $display("%0t: i_rst_n released", $realtime);

    // Apply the lines of each bunch half a bunch ahead
    forever begin
      @(negedge clk_bx);
      if (reset_at >= 0 && bunch == reset_at) begin
        reset_at = -1;
        reset_in_traffic();
        continue;
      end
      if (!end_seen) dispatch(bunch + 1);
      else void'(u_fcmd.drive(8'h00));
      if (bunch > 0 && bunch % PROGRESS_BUNCHES == 0)
        $display("%0t bunch %0d: %0d frames, %0d accepts sent", $realtime, bunch, frames, accepts);
      if (end_seen && bunch > end_bunch && (frames >= u_rx.expected_frames || bunch > end_bunch + drain)) break;
      @(posedge clk_bx);
      bunch++;
    end

    // Wait for any further frame
    if (frames < u_rx.expected_frames)
      error($sformatf("drain ran out: %0d of %0d frames received %0d bunches after the end", frames,
                      u_rx.expected_frames, drain));
    repeat (TAIL_BUNCHES) begin
      @(posedge clk_bx);
      bunch++;
    end
    if (u_rx.window_count() > 0) probe_window_counters();
    finish_run();
  end

  // Stamps of the loss runs

  // Every channel word of an interpolator frame is counted here against the model, past the first word that
  // differs, so the run reports how many stamps are wrong and not only which frame
  int loss_frames_interp = 0;
  int loss_hit_words = 0;
  int loss_stamped = 0;
  int loss_hit_no_stamp = 0;
  int loss_stamps_off = 0;
  int loss_other_words = 0;
  int loss_other_no_stamp = 0;
  int loss_frames_skipped = 0;
  logic [31:0] loss_words[$];

  // Count the time fields of one frame, indexed as the receiver has just numbered it
  task automatic loss_tally_frame(logic [31:0] words[$]);
    int frame;
    int first;
    int index = 2;
    #1ps;
    frame = frames - 1;
    if (!words[0][TIME_SRC_BIT]) return;
    loss_frames_interp++;
    if (words[1][FLAG_DATA_LOST] || words[1][FLAG_OVERFLOW] || frame < 0 || frame >= u_rx.frame_first_word.size()
        || u_rx.frame_length[frame] != words.size()) begin
      loss_frames_skipped++;
      return;
    end
    first = u_rx.frame_first_word[frame];
    while (index < words.size() - 2) begin
      int kept = int'(words[index][6:0]);
      index++;
      for (int channel = 0; channel < kept && index < words.size() - 2; channel++) begin
        logic [31:0] want = u_rx.expected_words[first+index];
        logic [31:0] seen = words[index];
        logic [11:0] accepted[$];
        bit matched = 1'b0;
        accepted.push_back(want[11:0]);
        if (fine_fields.exists(fine_key(frame, index))) accepted = fine_fields[fine_key(frame, index)];
        foreach (accepted[option]) if (stamp_matches(accepted[option], seen[11:0])) matched = 1'b1;
        if (seen[25]) begin
          loss_hit_words++;
          if (seen[11:0] == NO_STAMP) loss_hit_no_stamp++;
          else loss_stamped++;
        end else begin
          loss_other_words++;
          if (seen[11:0] == NO_STAMP) loss_other_no_stamp++;
        end
        if (seen[31:24] !== want[31:24] || !matched) loss_stamps_off++;
        index++;
      end
    end
  endtask

  // Split o_up_data into frames as the receiver does
  always @(negedge clk_bx) begin
    logic [31:0] word;
    word = up_data;
    if (loss_target < 0.0 || !rst_n || $isunknown(word)) begin
      loss_words.delete();
    end else if (loss_words.size() == 0) begin
      if (word[31:28] == 4'hA) loss_words.push_back(word);
    end else begin
      loss_words.push_back(word);
      if (loss_words.size() == 2 && word[8:0] < 4) loss_words.delete();
      else if (loss_words.size() > 2 && loss_words.size() == int'(loss_words[1][8:0])) begin
        loss_tally_frame(loss_words);
        loss_words.delete();
      end
    end
  end

  function automatic void loss_report();
    if (loss_target < 0.0) return;
    $display("tb_cont_top: %0d frames with the interpolator, %0d of them not compared (lost or of another length)",
             loss_frames_interp, loss_frames_skipped);
    $display("tb_cont_top: %0d hit channel words, %0d with a stamp, %0d at 0x800, %0d words differing from the model",
             loss_hit_words, loss_stamped, loss_hit_no_stamp, loss_stamps_off);
    $display("tb_cont_top: %0d channel words without a hit, %0d of them at 0x800", loss_other_words,
             loss_other_no_stamp);
  endfunction

  // Overflow FIFO rule of the lossy runs

  localparam int OVERFLOW_FIFO_DEPTH = 8;
  localparam int FLAG_CMD_ERROR = 12;
  localparam int FLAG_CONFIG_CHANGE = 16;

  // A stored record has left the overflow FIFO at the latest when its frame starts, so a record may go beyond
  // the FIFO only while eight stored records accepted before it have not started. Each start is the bunch in
  // which header 0 is seen and each accept the bunch of its command on the pins, both later than inside the
  // chip, so the count can only be too high and the check never fails a chip that keeps the rule.
  int overflow_stored_starts[$];
  int overflow_stored = 0;
  int overflow_beyond = 0;
  int overflow_beyond_early = 0;
  int overflow_flag_errors = 0;
  int overflow_frame_start = 0;
  logic [31:0] overflow_words[$];

  // Sort one overflow record, indexed as the receiver has just numbered it
  task automatic overflow_check_frame(logic [31:0] words[$], int start);
    int frame;
    int waiting = 0;
    int accept;
    logic [31:0] want;
    logic [31:0] seen;
    logic [31:0] flags = '0;
    #1ps;
    frame = frames - 1;
    if (frame < 0 || frame >= u_rx.expected_frames || words.size() != 4 || !words[1][FLAG_OVERFLOW]) return;
    want = u_rx.expected_words[u_rx.frame_first_word[frame]+1];
    seen = words[1];
    accept = u_rx.frame_accept[frame];

    // Stored records keep their BCID and the flags taken at the accept
    if (!seen[FLAG_BCID_UNKNOWN]) begin
      seen[FLAG_SOFT_RESET] = 1'b0;
      overflow_stored++;
      overflow_stored_starts.push_back(start);
      flags[FLAG_OVERFLOW] = 1'b1;
      flags[FLAG_CMD_ERROR] = want[FLAG_CMD_ERROR];
      flags[FLAG_CONFIG_CHANGE] = want[FLAG_CONFIG_CHANGE];
      flags[FLAG_DATA_LOST] = want[FLAG_DATA_LOST] | seen[FLAG_DATA_LOST];
      if (seen[31:9] !== {want[31:20], flags[19:9]}) begin
        overflow_flag_errors++;
        error($sformatf("frame %0d event %0d: stored overflow record with BCID %0d and flags %03x, expected %0d %03x",
                        frame, words[0][23:0], seen[31:20], seen[19:9], want[31:20], flags[19:9]));
      end
      return;
    end

    // Records beyond the FIFO carry BCID 0 and two flags only
    overflow_beyond++;
    if (seen[31:9] !== {12'd0, 11'h202}) begin
      overflow_flag_errors++;
      error($sformatf("frame %0d event %0d: overflow record beyond the FIFO with BCID %0d and flags %03x", frame,
                      words[0][23:0], seen[31:20], seen[19:9]));
    end
    for (int index = overflow_stored_starts.size() - 1; index >= 0; index--) begin
      if (overflow_stored_starts[index] < accept) break;
      waiting++;
    end
    if (waiting < OVERFLOW_FIFO_DEPTH) begin
      overflow_beyond_early++;
      if (overflow_beyond_early <= 5)
        $display("%0t bunch %0d: frame %0d event %0d, accepted at bunch %0d with %0d stored records waiting, %s",
                 $realtime, bunch, frame, words[0][23:0], accept, waiting, "went beyond the overflow FIFO");
    end
  endtask

  // Split o_up_data into frames as the receiver does
  always @(negedge clk_bx) begin
    logic [31:0] word;
    word = up_data;
    if (!rst_n) overflow_stored_starts.delete();
    if (!u_rx.lossy || !rst_n || $isunknown(word)) begin
      overflow_words.delete();
    end else if (overflow_words.size() == 0) begin
      if (word[31:28] == 4'hA) begin
        overflow_words.push_back(word);
        overflow_frame_start = bunch;
      end
    end else begin
      overflow_words.push_back(word);
      if (overflow_words.size() == 2 && word[8:0] < 4) overflow_words.delete();
      else if (overflow_words.size() > 2 && overflow_words.size() == int'(overflow_words[1][8:0])) begin
        overflow_check_frame(overflow_words, overflow_frame_start);
        overflow_words.delete();
      end
    end
  end

  function automatic void overflow_report();
    if (!u_rx.lossy) return;
    $display("tb_cont_top: %0d overflow records stored, %0d beyond the overflow FIFO, %0d of them %s %0d waiting",
             overflow_stored, overflow_beyond, overflow_beyond_early, "accepted with fewer stored records than",
             OVERFLOW_FIFO_DEPTH);
    if (overflow_beyond_early > 0)
      error($sformatf("%0d overflow records went beyond the overflow FIFO while fewer than %0d stored records waited",
                      overflow_beyond_early, OVERFLOW_FIFO_DEPTH));
  endfunction

  // Column starts of the conversion time run

  bit conv_time = 1'b0;
  longint core_cycles = 0;
  logic rd_col_en_past = 1'b0;

  // Print every rise of o_rd_col_en with the core cycle, so that the periods can be taken per block. Only the
  // conversion time run follows the core clock here, so that the other runs spend nothing on each core cycle.
  initial begin
    conv_time = $test$plusargs("conv_time");
    if (conv_time) begin
      forever begin
        @(posedge clk_core);
        core_cycles++;
        if (rst_n && rd_col_en === 1'b1 && !rd_col_en_past)
          $display("conv_time: start at core cycle %0d, bunch %0d, column %0d, range %0d, rd_time %0b",
                   core_cycles, bunch, rd_col, ramp_range, rd_time);
        rd_col_en_past = rd_col_en === 1'b1;
      end
    end
  end

  // Final checks and the result line
  function automatic void finish_run();
    int lost = u_rx.lost;
    if (!u_i2c.idle()) error("I2C transfers still queued at the end");
    if (u_i2c.reads_checked != u_i2c.expected_reads.size())
      error($sformatf("%0d of %0d reads checked", u_i2c.reads_checked, u_i2c.expected_reads.size()));
    if (u_amem.committed != '0) error($sformatf("columns %08x still committed at the end", u_amem.committed));
    if (lossy_stimulus != u_rx.lossy) error("the stimulus mode and check.txt disagree on lossy");
    if (u_rx.max_lost >= 0 && lost > u_rx.max_lost)
      error($sformatf("%0d frames lost, more than max_lost %0d", lost, u_rx.max_lost));
    if (loss_target >= 0.0 && real'(lost) >= loss_target * real'(u_rx.expected_frames) && lost > 0)
      error($sformatf("%0d of %0d accepts lost data, not fewer than %.3f %%", lost, u_rx.expected_frames,
                      100.0 * loss_target));
    if (expect_overflow && u_rx.overflow_records == 0) error("no overflow record arrived");
    $display("tb_cont_top: %0d frames, %0d words, %0d lost (%0d overflow records), %0d captures, %0d conversions",
             frames, u_rx.words_received, lost, u_rx.overflow_records, u_amem.captures, u_amem.conversions);
    $display("tb_cont_top: %0d accepts, %0d corrected and %0d dropped fast commands, %0d comparator runs",
             accepts, corrected, dropped, u_cmp.runs);
    $display("tb_cont_top: %0d I2C writes, %0d reads, %0d bunches", u_i2c.writes_done, u_i2c.reads_done,
             bunches_run);
    if (upsets_applied + flips_applied > 0)
      $display("tb_cont_top: %0d upsets and %0d flips applied", upsets_applied, flips_applied);
    u_tp_rx.finish();
    finish_interpolator();
    loss_report();
    overflow_report();
`ifndef GR_GATES
    errors += u_sig_figures.report();
`endif
    foreach (u_cmp.resolutions_seen[resolution])
      $display("tb_cont_top: %0d comparator runs at %0d bits from o_ramp_range", u_cmp.resolutions_seen[resolution],
               resolution);
    $display("tb_cont_top: %0d dual comparator runs, %0d random levels on i_cmp_low while o_rd_dual was 0",
             u_cmp.dual_runs, u_cmp.garbage_changes);
    if (total_errors() == 0) begin
      $display("PASS: cont_top %s", case_name);
      $finish;
      return;
    end
    $display("FAIL: cont_top %s (%0d errors)", case_name, total_errors());
    $fatal(1, "cont_top failed");
  endfunction

  // Stamps of a run whose trigger-primitive link sends sums as well
  final begin
    if (u_tp_rx.data_words > 0 && fine_stamps_exact + fine_stamps_near > 0)
      $display("  cover fine_with_tp_link: %0d", fine_stamps_exact + fine_stamps_near);
  end

  // Stop a run that does not end
  always @(posedge clk_bx) begin
    bunches_run++;
    if (watchdog_bunches > 0 && bunches_run > longint'(watchdog_bunches) + longint'(RESET_BUNCHES)) begin
      $display("ERROR %0t bunch %0d: watchdog, no end after %0d bunches (%0d of %0d frames)", $realtime, bunch,
               watchdog_bunches, frames, u_rx.expected_frames);
      errors++;
      finish_run();
    end
  end

  // Assertions

  // A selected column lies within the active depth, and only while running
  a_col_sel_legal :
  assert property (@(negedge clk_bx) disable iff (!rst_n || !checks_on)
    col_sel_en |-> !$isunknown(col_sel) && int'(col_sel) < depth_limit && run_level)
  else error($sformatf("column %0d selected with depth %0d, run %0b", col_sel, depth_limit, run_level));

  // Bunch-domain outputs are known after the reset
  a_bx_outputs_known :
  assert property (@(negedge clk_bx) disable iff (!rst_n || !checks_on)
    !$isunknown({up_data, col_sel_en, col_erase, sda_oe, busy, chip_sat, cal_pulse, pwr_analog, pwr_adc, pwr_link}))
  else error("unknown bunch-domain output");

  // Core-domain outputs are known after the reset
  a_core_outputs_known :
  assert property (@(posedge clk_core) disable iff (!rst_n || !checks_on)
    !$isunknown({rd_col_en, ramp_reset, ramp_start, ramp_range, rd_dual})
        && (rd_col_en !== 1'b1 || !$isunknown({rd_col, rd_time})))
  else error("unknown core-domain output");

  // The ramp is held or running, never both
  a_ramp_exclusive :
  assert property (@(posedge clk_core) disable iff (!rst_n || !checks_on) !(ramp_reset && ramp_start))
  else error("o_ramp_reset and o_ramp_start both high");

  // A ramp runs only on a connected column
  a_ramp_on_column :
  assert property (@(posedge clk_core) disable iff (!rst_n || !checks_on) ramp_start |-> rd_col_en)
  else error("o_ramp_start without o_rd_col_en");

  // The column stays connected for both runs
  a_rd_col_stable :
  assert property (@(posedge clk_core) disable iff (!rst_n || !checks_on)
    rd_col_en && $past(rd_col_en) |-> $stable(rd_col))
  else error("o_rd_col changed while connected");

  // The run type changes only while the ramp is held at its start
  a_rd_time_in_reset :
  assert property (@(posedge clk_core) disable iff (!rst_n || !checks_on)
    rd_col_en && $past(rd_col_en) && $changed(rd_time) |-> ramp_reset)
  else error("o_rd_time changed outside o_ramp_reset");

  // The range changes only while the ramp is held at its start
  a_ramp_range_in_reset :
  assert property (@(posedge clk_core) disable iff (!rst_n || !checks_on) $changed(ramp_range) |-> ramp_reset)
  else error($sformatf("o_ramp_range changed to %0d outside o_ramp_reset", ramp_range));

  // The dual bit changes only while the ramp is held at its start
  a_rd_dual_in_reset :
  assert property (@(posedge clk_core) disable iff (!rst_n || !checks_on) $changed(rd_dual) |-> ramp_reset)
  else error($sformatf("o_rd_dual changed to %b outside o_ramp_reset", rd_dual));

  // The dual bit is 0 from i_rst_n to the first ramp reset
  logic ramp_since_reset = 1'b0;
  always @(posedge clk_core) begin
    if (!rst_n) ramp_since_reset <= 1'b0;
    else if (ramp_reset) ramp_since_reset <= 1'b1;
  end

  a_rd_dual_after_reset :
  assert property (@(posedge clk_core) disable iff (!rst_n || !checks_on)
    !ramp_since_reset && !ramp_reset |-> !rd_dual)
  else error("o_rd_dual is 1 before the first ramp reset after i_rst_n");

  // Power enables are high while running, and may fall once the chip sees the STOP that clears RUN
  a_power_running :
  assert property (@(negedge clk_bx) disable iff (!rst_n || !checks_on)
    run_level && run_stop_grace == 0 && run_bunches > 16 |-> pwr_analog && pwr_adc && pwr_link)
  else error("power enable low while running");

  // Calibration pulses only when enabled
  a_cal_enabled :
  assert property (@(negedge clk_bx) disable iff (!rst_n || !checks_on) cal_pulse |-> cal_enable)
  else error("o_cal_pulse without CTRL.CAL_EN");

endmodule
