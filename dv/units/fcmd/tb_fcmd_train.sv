// Train sequencer testbench

module tb_fcmd_train;
  import gr_pkg::*;

  localparam real PERIOD = 200.0;
  localparam int CODES = 16;
  localparam int TRAIN_NUMBERS = 1 << TRAIN_NUM_W;
  localparam int BCIDS = 1 << BCID_W;
  localparam int WRAPS = 1 << WRAP_W;

  // Expected outputs of one decision cycle
  typedef struct {
    ts_t ts;
    bcid_t bcid;
    wrap_t wrap;
    fcmd_dec_t dec;
    logic cmd_error;
    logic cnt_sec;
    logic cal_pulse;
    logic running;
    logic boundary;
    logic conv_start;
    logic train_sat;
    logic map_valid;
    logic map_lost;
    logic chip_sat;
    logic busy;
    train_phase_e phase;
    logic wrong_phase;
    logic pwr_analog;
    logic pwr_adc;
    logic pwr_link;
    train_num_t train;
    train_num_t next_train;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // Bunch inputs, set at the falling edge before the bunch
  logic [7:0] fcmd = '0;
  logic start_acq = 1'b0;
  logic start_conv_n = 1'b1;
  logic cal_en = 1'b1;

  // Registered inputs from the other units, set at the rising edge
  logic pwr_force = 1'b0;
  logic [15:0] fe_settle = 16'd10;
  logic [15:0] adc_settle = 16'd6;
  logic hit_any = 1'b0;
  logic col_sat = 1'b0;
  logic event_end = 1'b0;
  logic dropping = 1'b0;
  logic sreset_done = 1'b0;
  logic token = 1'b0;
  logic end_readout = 1'b0;
  logic token_wrong = 1'b0;

  ts_t o_ts;
  bcid_t o_bcid;
  fcmd_dec_t o_dec;
  evnum_t o_evnum;
  logic o_running;
  logic o_boundary;
  logic o_jump_valid;
  ts_t o_jump_ts;
  bcid_t o_jump_prev_bcid;
  logic o_cmd_error;
  logic o_cnt_sec;
  logic o_cnt_ded;
  logic o_cal_pulse;
  logic o_pwr_analog;
  logic o_pwr_adc;
  logic o_pwr_link;
  bcid_t o_status_bcid;
  evnum_t o_status_evcount;
  logic [ORBIT_W-1:0] o_status_orbit;
  logic o_status_running;
  wrap_t o_wrap;
  logic o_conv_start;
  logic o_train_sat;
  logic o_map_valid;
  logic o_map_lost;
  logic o_chip_sat;
  logic o_busy;
  train_phase_e o_phase;
  logic o_cnt_wrong_phase;
  logic o_status_train;

  always #(PERIOD / 2) clk = ~clk;

  gr_fcmd #(
      .BUILD(BUILD_TRAIN)
  ) u_fcmd (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_fcmd           (fcmd),
      .i_run            (1'b0),
      .i_cal_en         (cal_en),
      .i_pwr_force      (pwr_force),
      .i_bc0_offset     (12'hA5A),
      .i_start_acq      (start_acq),
      .i_start_conv_n   (start_conv_n),
      .i_fe_settle      (fe_settle),
      .i_adc_settle     (adc_settle),
      .i_hit_any        (hit_any),
      .i_col_sat        (col_sat),
      .i_event_end      (event_end),
      .i_chain_dropping (dropping),
      .i_sreset_done    (sreset_done),
      .i_token          (token),
      .i_end_readout    (end_readout),
      .i_token_wrong    (token_wrong),
      .o_ts             (o_ts),
      .o_bcid           (o_bcid),
      .o_dec            (o_dec),
      .o_evnum          (o_evnum),
      .o_running        (o_running),
      .o_boundary       (o_boundary),
      .o_jump_valid     (o_jump_valid),
      .o_jump_ts        (o_jump_ts),
      .o_jump_prev_bcid (o_jump_prev_bcid),
      .o_cmd_error      (o_cmd_error),
      .o_cnt_sec        (o_cnt_sec),
      .o_cnt_ded        (o_cnt_ded),
      .o_cal_pulse      (o_cal_pulse),
      .o_pwr_analog     (o_pwr_analog),
      .o_pwr_adc        (o_pwr_adc),
      .o_pwr_link       (o_pwr_link),
      .o_status_bcid    (o_status_bcid),
      .o_status_evcount (o_status_evcount),
      .o_status_orbit   (o_status_orbit),
      .o_status_running (o_status_running),
      .o_wrap           (o_wrap),
      .o_conv_start     (o_conv_start),
      .o_train_sat      (o_train_sat),
      .o_map_valid      (o_map_valid),
      .o_map_lost       (o_map_lost),
      .o_chip_sat       (o_chip_sat),
      .o_busy           (o_busy),
      .o_phase          (o_phase),
      .o_cnt_wrong_phase(o_cnt_wrong_phase),
      .o_status_train   (o_status_train)
  );

  // ---------------------------------------------------------------------------
  // Model of the specification

  expect_t expected;
  longint bunch_index;
  logic [7:0] staged_code;
  logic staged_acq;
  logic staged_conv_n;
  logic previous_acq;
  logic previous_conv_n;
  logic acq_level_on;
  longint rise_bunch;
  longint fall_bunch;
  logic conversion_started;
  logic acquired_earlier;
  logic link_model;
  logic end_waiting;
  train_num_t next_number;

  int checks = 0;
  int errors = 0;
  longint bunches = 0;

  // What the runs went through
  int seen_trains = 0;
  int seen_conversions = 0;
  int seen_readouts = 0;
  int seen_wrong = 0;
  int seen_lost = 0;
  int seen_saturated = 0;
  int seen_bcid_wraps = 0;
  int seen_number_wraps = 0;
  int seen_kept_ends = 0;
  int seen_phase_sreset[6];
  int seen_phase_token[6];

  function automatic logic [7:0] spec_encode(int data);
    logic [3:0] d;
    logic [7:0] code;
    d = 4'(data);
    code[2] = d[0];
    code[4] = d[1];
    code[5] = d[2];
    code[6] = d[3];
    code[3] = d[1] ^ d[2] ^ d[3];
    code[1] = d[0] ^ d[2] ^ d[3];
    code[0] = d[0] ^ d[1] ^ d[3];
    code[7] = ^code[6:0];
    return code;
  endfunction

  // Nearest code word; BC0, ACCEPT and RESYNC change nothing in this build
  function automatic void spec_decode(input logic [7:0] code, output fcmd_dec_t dec,
                                      output logic sec, output logic ded);
    int best_distance;
    int data;
    best_distance = 9;
    data = 0;
    for (int value = 0; value < CODES; value++) begin
      int distance;
      distance = $countones(code ^ spec_encode(value));
      if (distance < best_distance) begin
        best_distance = distance;
        data = value;
      end
    end
    sec = best_distance == 1;
    ded = best_distance >= 2;
    dec = '0;
    if (!ded) begin
      dec.cal_pulse = data == CMD_CAL_PULSE;
      dec.ecr = data == CMD_ECR;
    end
  endfunction

  task automatic model_reset();
    acquired_earlier = 1'b0;
    expected = '{phase: PHASE_IDLE, default: '0};
    bunch_index = 0;
    staged_code = '0;
    staged_acq = 1'b0;
    staged_conv_n = 1'b1;
    previous_acq = 1'b0;
    previous_conv_n = 1'b1;
    acq_level_on = 1'b0;
    rise_bunch = 0;
    fall_bunch = 0;
    conversion_started = 1'b0;
    link_model = 1'b0;
    end_waiting = 1'b0;
    next_number = '0;
  endtask

  // Decide the bunch sampled at the previous edge, with the unit inputs of this cycle
  task automatic model_edge();
    logic rise;
    logic fall;
    logic conv_fall;
    logic rise_taken;
    logic fall_taken;
    logic conv_taken;
    logic ended;
    logic lost;
    logic sat_seen;
    logic ecr;
    logic sec;
    logic ded;
    fcmd_dec_t dec;
    train_phase_e phase_before;
    logic acquired_before;
    if (!rst_n) begin
      model_reset();
      return;
    end
    phase_before = expected.phase;
    acquired_before = expected.running;

    // Fast command of this bunch
    spec_decode(staged_code, dec, sec, ded);
    expected.dec = dec;
    expected.cmd_error = ded;
    expected.cnt_sec = sec;
    expected.cal_pulse = dec.cal_pulse && cal_en;
    ecr = dec.ecr;

    // Handshake edges, judged by the phase the previous bunch left
    rise = staged_acq && !previous_acq;
    fall = !staged_acq && previous_acq;
    conv_fall = !staged_conv_n && previous_conv_n;
    rise_taken = rise && (phase_before == PHASE_IDLE || phase_before == PHASE_DONE);
    fall_taken = fall && phase_before == PHASE_ACQUISITION && acq_level_on;
    conv_taken = conv_fall && phase_before == PHASE_ACQUISITION && !staged_acq;
    expected.wrong_phase = (rise && !rise_taken) || (fall && !fall_taken) || (conv_fall && !conv_taken) ||
        token_wrong;
    seen_wrong += int'(expected.wrong_phase);

    // Phase table. An end of train event that comes while the chain unit drops
    // a cut map ends CONVERSION in the first bunch clock without a drop.
    ended = 1'b0;
    lost  = 1'b0;
    case (phase_before)
      PHASE_IDLE, PHASE_DONE: if (rise_taken) expected.phase = PHASE_ACQUISITION;
      PHASE_ACQUISITION: if (conv_taken) expected.phase = PHASE_CONVERSION;
      PHASE_CONVERSION: begin
        if (sreset_done) begin
          lost  = 1'b1;
          ended = 1'b1;
        end else if ((event_end || end_waiting) && !dropping) begin
          ended = 1'b1;
        end
        if (event_end && dropping) seen_kept_ends++;
        if (ended) expected.phase = PHASE_CONVERTED;
      end
      PHASE_CONVERTED: begin
        if (token) expected.phase = PHASE_READOUT;
        else if (sreset_done) lost = 1'b1;
      end
      PHASE_READOUT: if (end_readout) expected.phase = PHASE_DONE;
      default: ;
    endcase
    end_waiting = phase_before == PHASE_CONVERSION && !ended && (event_end || end_waiting);
    if (sreset_done) seen_phase_sreset[phase_before]++;
    if (token) seen_phase_token[phase_before]++;
    if (lost) seen_lost++;
    if (rise_taken) seen_trains++;
    if (phase_before == PHASE_READOUT && end_readout) seen_readouts++;

    // Acquisition after FE_SETTLE bunches, at BCID 0 and wrap count 0
    if (rise_taken) begin
      acq_level_on = 1'b1;
      rise_bunch   = bunch_index;
    end
    if (fall_taken) acq_level_on = 1'b0;
    expected.boundary = rise_taken;
    if (!acq_level_on) begin
      expected.running = 1'b0;
    end else if (!expected.running && bunch_index - rise_bunch >= longint'(fe_settle)) begin
      expected.running = 1'b1;
    end
    if (expected.running && !acquired_before) begin
      expected.bcid = '0;
      expected.wrap = '0;
    end else begin
      expected.bcid = expected.bcid + 1'b1;
      if (expected.bcid == '0) begin
        expected.wrap = expected.wrap + 1'b1;
        seen_bcid_wraps++;
      end
    end

    // Conversion ADC_SETTLE bunches after the fall of start-conversion
    expected.conv_start = 1'b0;
    if (conv_taken) begin
      fall_bunch = bunch_index;
      conversion_started = 1'b0;
      seen_conversions++;
    end
    // It also waits two bunches after acquisition ends, for the last decisions
    if ((conv_taken || (phase_before == PHASE_CONVERSION && !conversion_started && !sreset_done)) &&
        bunch_index - fall_bunch >= longint'(adc_settle) && !acquired_before && !acquired_earlier) begin
      expected.conv_start = 1'b1;
      conversion_started  = 1'b1;
    end

    // Saturation
    sat_seen = col_sat && phase_before == PHASE_ACQUISITION;
    if (sat_seen && !expected.train_sat) seen_saturated++;
    if (rise_taken) expected.train_sat = 1'b0;
    if (sat_seen) expected.train_sat = 1'b1;
    expected.chip_sat = (expected.chip_sat || sat_seen || expected.conv_start) && !ended;

    // Map
    if (rise_taken) expected.map_lost = 1'b0;
    if (lost) expected.map_lost = 1'b1;
    expected.map_valid = expected.phase == PHASE_CONVERTED && !expected.map_lost;

    // Busy from the first acquired hit; the hits of this cycle are those of the previous bunch
    if (hit_any && acquired_before) expected.busy = 1'b1;
    acquired_earlier = acquired_before;
    if (phase_before == PHASE_READOUT && end_readout) expected.busy = 1'b0;

    // Power
    expected.pwr_analog = acq_level_on || pwr_force;
    expected.pwr_adc = expected.phase == PHASE_CONVERSION || pwr_force;
    if (token && !end_readout) link_model = 1'b1;
    if (end_readout) link_model = 1'b0;
    expected.pwr_link   = link_model || pwr_force;

    // Train number, taken at the accepted fall; ECR clears the next one
    expected.next_train = next_number;
    if (conv_taken) begin
      expected.train = next_number;
      next_number = next_number + 1'b1;
      if (next_number == '0) seen_number_wraps++;
    end
    if (ecr) next_number = '0;

    expected.ts = expected.ts + 1'b1;
    bunch_index++;
    previous_acq = staged_acq;
    previous_conv_n = staged_conv_n;
    staged_code = fcmd;
    staged_acq = start_acq;
    staged_conv_n = start_conv_n;
  endtask

  task automatic compare(string name, longint actual, longint wanted);
    checks++;
    if (actual != wanted) begin
      errors++;
      if (errors <= 30) begin
        $display("  mismatch at bunch %0d: %s is %0h, expected %0h (phase %s)", bunches, name,
                 actual, wanted, expected.phase.name());
      end
    end
  endtask

  task automatic check_outputs();
    compare("o_ts", o_ts, expected.ts);
    compare("o_bcid", o_bcid, expected.bcid);
    compare("o_wrap", o_wrap, expected.wrap);
    compare("o_dec", o_dec, expected.dec);
    compare("o_cmd_error", o_cmd_error, expected.cmd_error);
    compare("o_cnt_sec", o_cnt_sec, expected.cnt_sec);
    compare("o_cnt_ded", o_cnt_ded, expected.cmd_error);
    compare("o_cal_pulse", o_cal_pulse, expected.cal_pulse);
    compare("o_running", o_running, expected.running);
    compare("o_boundary", o_boundary, expected.boundary);
    compare("o_conv_start", o_conv_start, expected.conv_start);
    compare("o_train_sat", o_train_sat, expected.train_sat);
    compare("o_map_valid", o_map_valid, expected.map_valid);
    compare("o_map_lost", o_map_lost, expected.map_lost);
    compare("o_chip_sat", o_chip_sat, expected.chip_sat);
    compare("o_busy", o_busy, expected.busy);
    compare("o_phase", o_phase, expected.phase);
    compare("o_cnt_wrong_phase", o_cnt_wrong_phase, expected.wrong_phase);
    compare("o_pwr_analog", o_pwr_analog, expected.pwr_analog);
    compare("o_pwr_adc", o_pwr_adc, expected.pwr_adc);
    compare("o_pwr_link", o_pwr_link, expected.pwr_link);
    compare("o_evnum", o_evnum, evnum_t'(expected.train));
    compare("o_status_evcount", o_status_evcount, evnum_t'(expected.next_train));
    compare("o_status_bcid", o_status_bcid, expected.bcid);
    compare("o_status_running", o_status_running, expected.running);
    compare("o_status_train", o_status_train, !(expected.phase inside {PHASE_IDLE, PHASE_DONE}));
    compare("o_status_orbit", o_status_orbit, 0);
    compare("o_jump_valid", o_jump_valid, 0);
  endtask

  // ---------------------------------------------------------------------------
  // Other units, written from their part of the specification

  // Shadows: loaded at the edge after the boundary, or after the STOP of an open transaction
  logic [15:0] fe_register = 16'd10;
  logic [15:0] adc_register = 16'd6;
  logic i2c_open = 1'b0;
  logic load_owed = 1'b0;

  always @(posedge clk) begin
    if ((o_boundary || load_owed) && !i2c_open) begin
      fe_settle  <= fe_register;
      adc_settle <= adc_register;
    end
    load_owed <= (o_boundary || load_owed) && i2c_open;
  end

  // Core: reports the end of the train event some bunches after the stream starts
  int core_delay_min = 1;
  int core_delay_max = 30;
  int core_due = -1;
  bit core_hold = 1'b0;
  int events_sent = 0;

  always @(posedge clk) begin
    event_end <= 1'b0;
    if (!rst_n || sreset_done) begin
      core_due = -1;
    end else if (o_conv_start) begin
      core_due = $urandom_range(core_delay_min, core_delay_max);
    end else if (core_due > 0 && !core_hold) begin
      core_due--;
    end
    if (core_due == 0 && rst_n) begin
      event_end <= 1'b1;
      core_due = -1;
      events_sent++;
    end
  end

  // Chain unit: takes the token, sends a record and passes the token on. A
  // record that took a map is cut when drop_max is above 0, and the rest of the
  // map is then dropped for drop_min to drop_max bunch clocks.
  bit token_owed = 1'b0;
  bit holding = 1'b0;
  bit record_map = 1'b0;
  int record_left = 0;
  int record_min = 2;
  int record_max = 40;
  int drop_left = 0;
  int drop_min = 0;
  int drop_max = 0;

  // A token that meets the end of a record waits one bunch clock for it.
  always @(posedge clk) begin
    bit passing;
    token <= 1'b0;
    token_wrong <= 1'b0;
    end_readout <= 1'b0;
    passing = 1'b0;
    if (!rst_n) begin
      holding = 1'b0;
      token_owed = 1'b0;
      record_left = 0;
      drop_left = 0;
    end else begin
      if (drop_left > 0) drop_left--;
      if (holding) begin
        record_left--;
        if (record_left == 0) begin
          end_readout <= 1'b1;
          holding = 1'b0;
          passing = 1'b1;
          if (record_map && drop_max > 0) drop_left = $urandom_range(drop_min, drop_max);
        end
      end
      if (token_owed && !passing) begin
        token_owed = 1'b0;
        if (holding) begin
          token_wrong <= 1'b1;
        end else begin
          token <= 1'b1;
          holding = 1'b1;
          record_map = o_map_valid;
          record_left = $urandom_range(record_min, record_max) + 1;
        end
      end
    end
    dropping <= drop_left > 0;
  end

  // ---------------------------------------------------------------------------
  // Running the model

  always @(posedge clk) begin
    model_edge();
    bunches++;
    #1;
    check_outputs();
  end

  // Stimulus of the next bunch; the outputs then show the bunch before it
  task automatic bunch(int data = CMD_IDLE, logic [7:0] error_mask = '0);
    @(negedge clk);
    fcmd = spec_encode(data) ^ error_mask;
    @(posedge clk);
    #2;
  endtask

  task automatic idle(int count);
    repeat (count) bunch();
  endtask

  task automatic set_acq(logic level);
    @(negedge clk);
    start_acq = level;
  endtask

  task automatic set_conv_n(logic level);
    @(negedge clk);
    start_conv_n = level;
  endtask

  task automatic set_both(logic acq, logic conv_n);
    @(negedge clk);
    start_acq = acq;
    start_conv_n = conv_n;
  endtask

  task automatic give_token();
    @(negedge clk);
    token_owed = 1'b1;
  endtask

  task automatic soft_reset();
    @(posedge clk);
    sreset_done <= 1'b1;
    @(posedge clk);
    sreset_done <= 1'b0;
    #2;
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic expect_true(string what, logic condition);
    checks++;
    if (!condition) begin
      errors++;
      $display("  check failed at bunch %0d: %s", bunches, what);
    end
  endtask

  task automatic wait_phase(train_phase_e phase, int limit = 200000);
    for (int count = 0; count < limit && o_phase != phase; count++) idle(1);
    expect_true($sformatf("phase %s reached", phase.name()), o_phase == phase);
  endtask

  // One whole train, hits in some bunches
  task automatic train(int acquire, int hit_pct = 20, int gap = 2);
    set_both(1'b1, 1'b1);
    repeat (acquire) begin
      @(posedge clk);
      hit_any <= $urandom_range(0, 99) < hit_pct;
    end
    @(posedge clk);
    hit_any <= 1'b0;
    set_acq(1'b0);
    idle(gap);
    set_conv_n(1'b0);
    wait_phase(PHASE_CONVERTED);
    set_conv_n(1'b1);
    give_token();
    wait_phase(PHASE_DONE);
  endtask

  // ---------------------------------------------------------------------------
  // Tests

  task automatic test_phases();
    int first_bunch;
    $display("test phases: two whole trains, then FE_SETTLE and ADC_SETTLE at 0 and above 2");
    fe_register  = 16'd10;
    adc_register = 16'd6;
    expect_true("IDLE after reset", o_phase == PHASE_IDLE && !o_status_train);
    set_acq(1'b1);
    idle(1);
    expect_true("rise is a boundary in ACQUISITION",
                o_boundary && o_phase == PHASE_ACQUISITION && o_pwr_analog);
    first_bunch = 0;
    while (!o_running) begin
      idle(1);
      first_bunch++;
    end
    expect_true("acquisition after FE_SETTLE bunches at BCID 0",
                first_bunch == 10 && o_bcid == 0 && o_wrap == 0);
    @(posedge clk);
    hit_any <= 1'b1;
    @(posedge clk);
    hit_any <= 1'b0;
    idle(2);
    expect_true("busy after the first hit", o_busy);
    set_acq(1'b0);
    idle(1);
    expect_true("acquisition ends with the fall",
                !o_running && !o_pwr_analog && o_phase == PHASE_ACQUISITION);
    set_conv_n(1'b0);
    idle(1);
    expect_true("CONVERSION after the fall of start-conversion",
                o_phase == PHASE_CONVERSION && o_pwr_adc);
    first_bunch = 0;
    while (!o_conv_start) begin
      idle(1);
      first_bunch++;
    end
    expect_true("stream starts ADC_SETTLE bunches later with saturation",
                first_bunch == 6 && o_chip_sat);
    wait_phase(PHASE_CONVERTED);
    expect_true("map valid, saturation off", o_map_valid && !o_chip_sat && !o_pwr_adc);
    set_conv_n(1'b1);
    give_token();
    idle(2);
    expect_true("READOUT with the link on", o_phase == PHASE_READOUT && o_pwr_link && o_busy);
    wait_phase(PHASE_DONE);
    idle(1);
    expect_true("DONE, busy and link off", !o_busy && !o_pwr_link && !o_status_train);
    train(30);

    fe_register  = 16'd0;
    adc_register = 16'd0;
    train(5);
    train(5);
    fe_register  = 16'd1;
    adc_register = 16'd1;
    train(5);
    train(5);
    fe_register  = 16'd3;
    adc_register = 16'd2;
    train(8, 50, 0);
    train(8, 50, 0);
  endtask

  task automatic test_settle_large();
    $display("test settle: FE_SETTLE 3000 and 65535, ADC_SETTLE 5000");
    fe_register  = 16'd3000;
    adc_register = 16'd5000;
    train(2);
    train(3100);
    fe_register  = 16'hFFFF;
    adc_register = 16'd0;
    train(65540, 0);
    expect_true("BCID wrapped inside a train", seen_bcid_wraps > 0);
    fe_register  = 16'd10;
    adc_register = 16'd6;
    train(12);
  endtask

  // Acquisition over 16 BCID wraps
  task automatic test_wrap();
    $display("test wrap: one acquisition of %0d bunches", WRAPS * BCIDS + 100);
    fe_register = 16'd0;
    train(2);
    train(WRAPS * BCIDS + 100, 0);
    expect_true("wrap count wrapped", seen_bcid_wraps > WRAPS);
    fe_register = 16'd10;
  endtask

  // Every edge in every phase where the table refuses it
  task automatic test_wrong_phase();
    int count_before;
    $display("test wrong: refused edges in every phase");
    fe_register = 16'd2;
    adc_register = 16'd3;
    core_hold = 1'b1;

    // DONE: fall of start-conversion
    count_before = seen_wrong;
    set_acq(1'b0);
    set_conv_n(1'b0);
    set_conv_n(1'b1);
    idle(2);
    expect_true("fall of start-conversion in DONE counted", seen_wrong == count_before + 1);

    // ACQUISITION: start-conversion while start-acquisition is high, and a rise after the fall
    set_acq(1'b1);
    idle(4);
    count_before = seen_wrong;
    set_conv_n(1'b0);
    set_conv_n(1'b1);
    idle(1);
    expect_true("fall of start-conversion during acquisition counted",
                seen_wrong == count_before + 1);
    set_acq(1'b0);
    set_acq(1'b1);
    set_acq(1'b0);
    idle(2);
    expect_true("rise in ACQUISITION and its fall counted",
                seen_wrong == count_before + 3 && o_phase == PHASE_ACQUISITION);

    // CONVERSION: rise and fall of start-acquisition, start-conversion again
    set_conv_n(1'b0);
    idle(1);
    expect_true("CONVERSION", o_phase == PHASE_CONVERSION);
    set_conv_n(1'b1);
    count_before = seen_wrong;
    set_acq(1'b1);
    set_acq(1'b0);
    set_conv_n(1'b0);
    set_conv_n(1'b1);
    idle(2);
    expect_true("three refused edges in CONVERSION", seen_wrong == count_before + 3);

    // Several refused edges in one bunch count once
    count_before = seen_wrong;
    set_both(1'b1, 1'b0);
    set_both(1'b0, 1'b1);
    idle(2);
    expect_true("one count per bunch", seen_wrong == count_before + 2);
    core_hold = 1'b0;
    wait_phase(PHASE_CONVERTED);

    // CONVERTED and READOUT
    count_before = seen_wrong;
    set_both(1'b1, 1'b0);
    set_both(1'b0, 1'b1);
    idle(2);
    expect_true("edges in CONVERTED counted",
                seen_wrong == count_before + 2 && o_phase == PHASE_CONVERTED);
    record_min = 20;
    record_max = 20;
    give_token();
    idle(3);
    expect_true("READOUT", o_phase == PHASE_READOUT);
    count_before = seen_wrong;
    set_acq(1'b1);
    give_token();
    set_acq(1'b0);
    set_conv_n(1'b0);
    set_conv_n(1'b1);
    idle(3);
    expect_true("edges and a second token in READOUT counted", seen_wrong == count_before + 4);
    wait_phase(PHASE_DONE);
    record_min   = 2;
    record_max   = 40;

    // DONE: fall of start-conversion alone
    count_before = seen_wrong;
    set_conv_n(1'b0);
    set_conv_n(1'b1);
    idle(2);
    expect_true("fall of start-conversion in DONE counted", seen_wrong == count_before + 1);

    // Start-conversion with the rise, then both falls in one bunch
    set_both(1'b1, 1'b0);
    idle(2);
    expect_true("train starts, start-conversion refused",
                o_phase == PHASE_ACQUISITION && seen_wrong == count_before + 2);
    set_conv_n(1'b1);
    set_both(1'b0, 1'b0);
    idle(1);
    expect_true("both falls in one bunch start conversion", o_phase == PHASE_CONVERSION);
    set_conv_n(1'b1);
    wait_phase(PHASE_CONVERTED);
    give_token();
    wait_phase(PHASE_DONE);
    fe_register  = 16'd10;
    adc_register = 16'd6;
  endtask

  // A completed soft reset in every phase, and in the bunches around its edges
  task automatic test_soft_reset();
    $display("test sreset: a soft reset in every phase");
    fe_register  = 16'd3;
    adc_register = 16'd4;
    idle(2);
    soft_reset();
    expect_true("soft reset in DONE changes nothing", o_phase == PHASE_DONE && !o_map_lost);
    set_acq(1'b1);
    idle(2);
    soft_reset();
    idle(3);
    soft_reset();
    @(posedge clk);
    hit_any <= 1'b1;
    @(posedge clk);
    hit_any <= 1'b0;
    set_acq(1'b0);
    soft_reset();
    set_conv_n(1'b0);
    idle(1);
    set_conv_n(1'b1);
    soft_reset();
    expect_true(
        "soft reset while waiting for ADC_SETTLE loses the map",
        o_phase == PHASE_CONVERTED && o_map_lost && !o_map_valid && !o_chip_sat && !o_pwr_adc);
    idle(10);
    expect_true("conversion never starts", o_phase == PHASE_CONVERTED);
    soft_reset();
    give_token();
    wait_phase(PHASE_DONE);
    expect_true("lost map reported until the next train", o_map_lost);
    give_token();
    idle(50);

    // In CONVERSION after the stream started, and in CONVERTED
    core_hold = 1'b1;
    train_to(PHASE_CONVERSION);
    idle(8);
    soft_reset();
    expect_true("soft reset in CONVERSION", o_phase == PHASE_CONVERTED && o_map_lost);
    core_hold = 1'b0;
    give_token();
    wait_phase(PHASE_DONE);
    train_to(PHASE_CONVERTED);
    idle(3);
    soft_reset();
    expect_true("soft reset in CONVERTED",
                o_phase == PHASE_CONVERTED && o_map_lost && !o_map_valid);
    give_token();
    wait_phase(PHASE_DONE);

    // With the token in the same bunch clock, in READOUT and in IDLE
    record_min = 20;
    record_max = 20;
    train_to(PHASE_CONVERTED);
    fork
      give_token();
      begin
        @(negedge clk);
        @(posedge clk);
        sreset_done <= 1'b1;
        @(posedge clk);
        sreset_done <= 1'b0;
      end
    join
    idle(1);
    expect_true("token takes the map before the soft reset",
                o_phase == PHASE_READOUT && !o_map_lost);
    soft_reset();
    expect_true("soft reset in READOUT", o_phase == PHASE_READOUT);
    wait_phase(PHASE_DONE);
    record_min = 2;
    record_max = 40;
    apply_reset(2);
    idle(2);
    soft_reset();
    expect_true("soft reset in IDLE", o_phase == PHASE_IDLE);
    fe_register  = 16'd10;
    adc_register = 16'd6;
  endtask

  // Drive a train until it reaches a phase
  task automatic train_to(train_phase_e phase);
    set_both(1'b1, 1'b1);
    if (phase == PHASE_ACQUISITION) return;
    idle(6);
    set_acq(1'b0);
    set_conv_n(1'b0);
    if (phase == PHASE_CONVERSION) begin
      idle(1);
      set_conv_n(1'b1);
      return;
    end
    wait_phase(PHASE_CONVERTED);
    set_conv_n(1'b1);
    if (phase == PHASE_CONVERTED) return;
    give_token();
    wait_phase(phase);
  endtask

  // Convert and read out a train whose acquisition has ended
  task automatic finish_train();
    set_conv_n(1'b0);
    wait_phase(PHASE_CONVERTED);
    set_conv_n(1'b1);
    give_token();
    wait_phase(PHASE_DONE);
  endtask

  // The token in every phase
  task automatic test_token();
    $display("test token: the token in every phase");
    fe_register  = 16'd4;
    adc_register = 16'd4;
    record_min   = 3;
    record_max   = 6;
    apply_reset(3);
    give_token();
    idle(10);
    expect_true("token in IDLE answered, phase kept",
                o_phase == PHASE_IDLE && seen_phase_token[PHASE_IDLE] > 0);
    core_hold = 1'b1;
    set_acq(1'b1);
    idle(2);
    give_token();
    idle(12);
    set_acq(1'b0);
    set_conv_n(1'b0);
    idle(1);
    set_conv_n(1'b1);
    give_token();
    idle(12);
    expect_true("tokens in ACQUISITION and CONVERSION keep the phase", o_phase == PHASE_CONVERSION);
    core_hold = 1'b0;
    wait_phase(PHASE_CONVERTED);
    give_token();
    idle(1);
    give_token();
    wait_phase(PHASE_DONE);
    give_token();
    idle(12);
    expect_true("token in DONE keeps the phase", o_phase == PHASE_DONE);
    record_min   = 2;
    record_max   = 40;
    fe_register  = 16'd10;
    adc_register = 16'd6;
  endtask

  // i_rst_n in every phase
  task automatic test_reset();
    train_phase_e phases[5] = '{
        PHASE_ACQUISITION,
        PHASE_CONVERSION,
        PHASE_CONVERTED,
        PHASE_READOUT,
        PHASE_DONE
    };
    $display("test reset: i_rst_n in every phase of a train");
    record_min = 30;
    record_max = 30;
    foreach (phases[index]) begin
      core_hold = phases[index] == PHASE_CONVERSION;
      train_to(phases[index]);
      idle(1);
      expect_true($sformatf("in %s before the reset", phases[index].name()),
                  o_phase == phases[index]);
      apply_reset($urandom_range(1, 3));
      idle(1);
      expect_true("IDLE after the reset",
                  o_phase == PHASE_IDLE || start_acq && o_phase == PHASE_ACQUISITION);
      set_both(1'b0, 1'b1);
      idle(3);
      core_hold = 1'b0;
      if (o_phase == PHASE_ACQUISITION) finish_train();
    end

    // Inputs already active when the reset ends
    set_both(1'b1, 1'b0);
    apply_reset(2);
    idle(2);
    expect_true("active inputs after the reset give edges", o_phase == PHASE_ACQUISITION);
    set_both(1'b0, 1'b1);
    idle(2);
    finish_train();
    record_min = 2;
    record_max = 40;
  endtask

  task automatic test_pwr_force();
    $display("test power: CTRL.PWR_FORCE in every phase");
    @(posedge clk);
    pwr_force <= 1'b1;
    idle(2);
    expect_true("forced on in IDLE", o_pwr_analog && o_pwr_adc && o_pwr_link);
    train(20);
    expect_true("still forced after a train", o_pwr_analog && o_pwr_adc && o_pwr_link);
    @(posedge clk);
    pwr_force <= 1'b0;
    idle(2);
    expect_true("off again in DONE", !o_pwr_analog && !o_pwr_adc && !o_pwr_link);
  endtask

  // Train numbers, ECR around the fall of start-conversion, and the wrap at 16,384
  task automatic test_number();
    int offsets[5] = '{-2, -1, 0, 1, 3};
    $display("test number: train numbers, ECR and the wrap");
    fe_register  = 16'd0;
    adc_register = 16'd0;
    apply_reset(2);
    core_delay_min = 1;
    core_delay_max = 2;
    record_min = 1;
    record_max = 2;
    train(1);
    expect_true("first train is 0", o_evnum == 0 && o_status_evcount == 1);
    train(1);
    expect_true("second train is 1", o_evnum == 1 && o_status_evcount == 2);
    foreach (offsets[index]) begin
      train_num_t number_before;
      train(1);
      number_before = train_num_t'(o_status_evcount);
      set_both(1'b1, 1'b1);
      idle(2);
      set_acq(1'b0);
      fork
        begin
          if (offsets[index] < 0) repeat (-offsets[index]) @(negedge clk);
          set_conv_n(1'b0);
        end
        begin
          if (offsets[index] > 0) repeat (offsets[index]) @(negedge clk);
          @(negedge clk);
          fcmd = spec_encode(CMD_ECR);
          @(negedge clk);
          fcmd = spec_encode(CMD_IDLE);
        end
      join
      wait_phase(PHASE_CONVERTED);
      set_conv_n(1'b1);
      give_token();
      wait_phase(PHASE_DONE);
      $display("  ECR %0d bunches after the fall: train %0d, next %0d", offsets[index], o_evnum,
               o_status_evcount);
      if (offsets[index] < 0) begin
        expect_true("ECR before the fall numbers this train 0",
                    o_evnum == 0 && o_status_evcount == 1);
      end else begin
        expect_true("ECR from the fall on numbers the next train 0",
                    o_evnum == evnum_t'(number_before) && o_status_evcount == 0);
      end
    end
    $display("  %0d trains to the wrap of the number", TRAIN_NUMBERS);
    for (int count = 0; count < TRAIN_NUMBERS + 3; count++) begin
      set_acq(1'b1);
      set_both(1'b0, 1'b0);
      finish_train();
      if (count % 4096 == 4095) $display("  %0d trains, %0d checks", count + 1, checks);
    end
    expect_true("train number wrapped", seen_number_wraps > 0 && o_status_evcount < 8);
    core_delay_min = 1;
    core_delay_max = 30;
    record_min = 2;
    record_max = 40;
    fe_register = 16'd10;
    adc_register = 16'd6;
  endtask

  // Saturation during acquisition, ignored outside it, and held to the end of CONVERSION
  task automatic test_saturation();
    $display("test saturation: columns short during and outside acquisition");
    fe_register  = 16'd2;
    adc_register = 16'd5;
    @(posedge clk);
    col_sat <= 1'b1;
    idle(3);
    expect_true("no saturation outside a train", !o_chip_sat && !o_train_sat);
    @(posedge clk);
    col_sat <= 1'b0;
    set_acq(1'b1);
    idle(8);
    @(posedge clk);
    col_sat <= 1'b1;
    @(posedge clk);
    col_sat <= 1'b0;
    #2;
    expect_true("saturation one bunch clock after the column manager", o_chip_sat && o_train_sat);
    idle(4);
    set_acq(1'b0);
    idle(6);
    expect_true("saturation held after the columns came back", o_chip_sat);
    set_conv_n(1'b0);
    idle(1);
    set_conv_n(1'b1);
    @(posedge clk);
    col_sat <= 1'b1;
    wait_phase(PHASE_CONVERTED);
    expect_true("saturation ends with CONVERSION", !o_chip_sat && o_train_sat);
    @(posedge clk);
    col_sat <= 1'b0;
    give_token();
    wait_phase(PHASE_DONE);

    // The next train starts unsaturated; the column manager reports late in ACQUISITION
    set_acq(1'b1);
    idle(2);
    expect_true("saturation cleared by the next train", !o_train_sat && !o_chip_sat);
    set_acq(1'b0);
    idle(3);
    @(posedge clk);
    col_sat <= 1'b1;
    set_conv_n(1'b0);
    @(posedge clk);
    col_sat <= 1'b0;
    set_conv_n(1'b1);
    wait_phase(PHASE_CONVERTED);
    give_token();
    wait_phase(PHASE_DONE);
    fe_register  = 16'd10;
    adc_register = 16'd6;
  endtask

  // Fast commands: BC0, RESYNC and ACCEPT change nothing, CAL_PULSE and errors as usual
  task automatic test_commands();
    $display("test commands: every command with and without bit errors in a train");
    set_acq(1'b1);
    for (int data = 0; data < CODES; data++) begin
      for (int enable = 0; enable < 2; enable++) begin
        cal_en = enable[0];
        bunch(data);
        bunch(data, 8'(1 << (data % 8)));
        bunch(data, 8'(3 << (data % 7)));
      end
    end
    cal_en = 1'b1;
    bunch(CMD_IDLE);
    set_acq(1'b0);
    set_conv_n(1'b0);
    wait_phase(PHASE_CONVERTED);
    set_conv_n(1'b1);
    give_token();
    wait_phase(PHASE_DONE);
  endtask

  // Wait for the core's next end of train event
  task automatic wait_event_end(int limit = 1000);
    int sent_before;
    sent_before = events_sent;
    for (int count = 0; count < limit && events_sent == sent_before; count++) idle(1);
    expect_true("end of train event sent", events_sent != sent_before);
  endtask

  // Wait in bunch clocks until the drop of a cut map has ended
  task automatic wait_drop_end(int limit = 1000);
    for (int count = 0; count < limit && dropping; count++) idle(1);
    expect_true("drop ended", !dropping);
  endtask

  // Cut the record of a converted train, which leaves a drop of span bunch clocks
  task automatic cut_train(int span);
    drop_min = span;
    drop_max = span;
    train(4);
    drop_min = 0;
    drop_max = 0;
    expect_true("drop after the cut record", dropping);
  endtask

  // Take a train to CONVERSION and let the core end its train event
  task automatic convert_during_drop();
    train_to(PHASE_CONVERSION);
    wait_event_end();
    idle(2);
    expect_true("end of train event kept during the drop",
                o_phase == PHASE_CONVERSION && o_chip_sat && !o_map_valid && dropping);
  endtask

  // Expect CONVERSION to go on without an end of train event of its own
  task automatic expect_no_early_end(string what);
    core_hold = 1'b1;
    train_to(PHASE_CONVERSION);
    idle(30);
    expect_true(what, o_phase == PHASE_CONVERSION && o_chip_sat && !o_map_valid);
    core_hold = 1'b0;
    wait_phase(PHASE_CONVERTED);
    expect_true("map valid after the end of train event", o_map_valid && !o_chip_sat);
    give_token();
    wait_phase(PHASE_DONE);
  endtask

  // End of train events while the chain unit drops the rest of a cut map
  task automatic test_drop();
    $display("test drop: end of train events during the drop of a cut map");
    fe_register = 16'd2;
    adc_register = 16'd1;
    core_delay_min = 1;
    core_delay_max = 1;
    record_min = 5;
    record_max = 5;
    idle(4);

    // The end waits for the drop and ends CONVERSION in the first bunch clock without it
    $display("  end kept until the drop ends");
    cut_train(200);
    convert_during_drop();
    while (dropping) begin
      expect_true("saturated and no map while dropping",
                  o_phase == PHASE_CONVERSION && o_chip_sat && !o_map_valid);
      idle(1);
    end
    expect_true("CONVERSION at the fall of the drop", o_phase == PHASE_CONVERSION && o_chip_sat);
    idle(1);
    expect_true("CONVERTED in the first bunch clock without a drop",
                o_phase == PHASE_CONVERTED && o_map_valid && !o_chip_sat && !o_pwr_adc);
    give_token();
    wait_phase(PHASE_DONE);
    expect_no_early_end("ended end of train event not kept for the next train");

    // A soft reset during the wait loses the map, and the end of the drop changes nothing
    $display("  soft reset while the end is kept");
    cut_train(200);
    convert_during_drop();
    soft_reset();
    expect_true("soft reset during the wait loses the map",
                o_phase == PHASE_CONVERTED && o_map_lost && !o_map_valid && !o_chip_sat);
    wait_drop_end();
    idle(3);
    expect_true("map still lost after the drop",
                o_phase == PHASE_CONVERTED && o_map_lost && !o_map_valid);
    give_token();
    wait_phase(PHASE_DONE);
    expect_no_early_end("end of train event lost to a soft reset not kept for the next train");

    // A soft reset in the bunch clock in which the drop ends
    $display("  soft reset as the drop ends");
    cut_train(200);
    convert_during_drop();
    wait (drop_left == 1);
    soft_reset();
    expect_true("soft reset at the end of the drop loses the map",
                o_phase == PHASE_CONVERTED && o_map_lost && !o_map_valid);
    give_token();
    wait_phase(PHASE_DONE);

    // The end of train event in the last bunch clock of the drop. The core is
    $display("  end in the last bunch clock of the drop");
    // let go just after an edge, so that it sends the event at the next one.
    cut_train(200);
    core_hold = 1'b1;
    train_to(PHASE_CONVERSION);
    wait (drop_left == 2);
    #1;
    core_hold = 1'b0;
    wait_event_end(4);
    expect_true("end of train event in the last bunch clock of the drop",
                event_end && dropping && o_phase == PHASE_CONVERSION);
    idle(1);
    expect_true("end kept in the last bunch clock of the drop",
                !dropping && o_phase == PHASE_CONVERSION && o_chip_sat);
    idle(1);
    expect_true("CONVERTED in the first bunch clock without a drop",
                o_phase == PHASE_CONVERTED && o_map_valid && !o_chip_sat);
    give_token();
    wait_phase(PHASE_DONE);

    // i_rst_n during the wait
    $display("  i_rst_n while the end is kept");
    cut_train(200);
    convert_during_drop();
    apply_reset(2);
    wait_drop_end();
    expect_no_early_end("end of train event lost to i_rst_n not kept for the next train");

    core_delay_min = 1;
    core_delay_max = 30;
    record_min = 2;
    record_max = 40;
    fe_register = 16'd10;
    adc_register = 16'd6;
  endtask

  // Random handshakes, soft resets, tokens, settings and commands
  logic start_acq_next = 1'b0;
  logic conv_n_next = 1'b1;
  logic token_next = 1'b0;
  logic soft_next = 1'b0;
  logic col_next = 1'b0;

  task automatic test_random(int count);
    $display("test random: %0d bunches", count);
    core_delay_min = 0;
    core_delay_max = 40;
    for (int index = 0; index < count; index++) begin
      int pick;
      int data;
      pick = $urandom_range(0, 999);

      // Handshake: mostly in order, sometimes out of it
      if (pick < 12) start_acq_next = !start_acq_next;
      else if (pick < 20) conv_n_next = !conv_n_next;
      else if (pick < 24) token_next = 1'b1;
      else if (pick < 40 && o_phase == PHASE_IDLE || o_phase == PHASE_DONE && pick < 60)
        start_acq_next = 1'b1;
      else if (pick < 80 && o_phase == PHASE_ACQUISITION && start_acq)
        start_acq_next = $urandom_range(0, 20) != 0;
      else if (pick < 200 && o_phase == PHASE_ACQUISITION && !start_acq) conv_n_next = 1'b0;
      else if (pick < 300 && o_phase == PHASE_CONVERTED) token_next = 1'b1;
      if (conv_n_next == 1'b0 && $urandom_range(0, 3) == 0) conv_n_next = 1'b1;

      // Settings, soft resets and the core's unit inputs
      if ($urandom_range(0, 299) == 0) fe_register = 16'($urandom_range(0, 12));
      if ($urandom_range(0, 299) == 0) adc_register = 16'($urandom_range(0, 12));
      if ($urandom_range(0, 199) == 0) i2c_open = !i2c_open;
      if ($urandom_range(0, 399) == 0) pwr_force <= !pwr_force;
      if ($urandom_range(0, 99) == 0) cal_en = !cal_en;
      if ($urandom_range(0, 499) == 0) soft_next = 1'b1;
      if ($urandom_range(0, 199) == 0) col_next = !col_next;
      record_min = 1;
      record_max = $urandom_range(1, 60);
      drop_min = 1;
      drop_max = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, 300);
      if ($urandom_range(0, 19999) == 0) apply_reset($urandom_range(1, 3));

      pick = $urandom_range(0, 99);
      if (pick < 80) data = CMD_IDLE;
      else if (pick < 86) data = CMD_ECR;
      else if (pick < 92) data = CMD_CAL_PULSE;
      else data = $urandom_range(0, CODES - 1);
      random_bunch(data, $urandom_range(0, 19) == 0 ? 8'(1 << $urandom_range(0, 7)) : 8'h00);
      if (index % 20000 == 19999) begin
        $display(
            "  %0d bunches, %0d checks, %0d trains, %0d read out, %0d wrong edges, %0d maps lost",
            index + 1, checks, seen_trains, seen_readouts, seen_wrong, seen_lost);
      end
    end
    i2c_open = 1'b0;
    drop_min = 0;
    drop_max = 0;
    expect_true("end of train events kept during a drop", seen_kept_ends > 0);
  endtask

  task automatic random_bunch(int data, logic [7:0] error_mask);
    @(negedge clk);
    fcmd = spec_encode(data) ^ error_mask;
    start_acq = start_acq_next;
    start_conv_n = conv_n_next;
    if (token_next) token_owed = 1'b1;
    token_next = 1'b0;
    @(posedge clk);
    sreset_done <= soft_next;
    soft_next = 1'b0;
    col_sat <= col_next;
    hit_any <= $urandom_range(0, 9) == 0;
    #2;
  endtask

  // Stop a run that hangs
  initial begin
    int limit;
    realtime span;
    if (!$value$plusargs("bunches=%d", limit)) limit = 0;
    span = (limit + 500000) * PERIOD;
    #(span);
    $error("FAIL: tb_fcmd_train watchdog expired");
    $finish;
  end

  initial begin
    string test;
    int random_bunches;
    if (!$value$plusargs("test=%s", test)) test = "all";
    if (!$value$plusargs("bunches=%d", random_bunches)) random_bunches = 50000;
    $display("tb_fcmd_train: test %s", test);
    model_reset();
    apply_reset(4);

    if (test == "all" || test == "directed") begin
      test_phases();
      test_wrong_phase();
      test_soft_reset();
      test_token();
      test_reset();
      test_pwr_force();
      test_saturation();
      test_commands();
      test_number();
    end
    if (test == "all" || test == "drop") begin
      test_drop();
    end
    if (test == "all" || test == "settle") begin
      test_settle_large();
      test_wrap();
    end
    if (test == "all" || test == "random") begin
      test_random(random_bunches);
    end

    for (int phase = 0; phase < 6; phase++) begin
      train_phase_e named;
      named = train_phase_e'(phase);
      $display("tb_fcmd_train: %s: %0d soft resets, %0d tokens", named.name(),
               seen_phase_sreset[phase], seen_phase_token[phase]);
    end
    $display(
        "tb_fcmd_train: %0d trains, %0d conversions, %0d read out, %0d maps lost, %0d saturated",
        seen_trains, seen_conversions, seen_readouts, seen_lost, seen_saturated);
    $display("tb_fcmd_train: %0d wrong-phase counts, %0d BCID wraps, %0d train number wraps",
             seen_wrong, seen_bcid_wraps, seen_number_wraps);
    $display("tb_fcmd_train: %0d end of train events kept during a drop", seen_kept_ends);
    if (errors == 0 && checks > 0) begin
      $display("tb_fcmd_train: %0d checks over %0d bunches", checks, bunches);
      $display("PASS: tb_fcmd_train %s", test);
    end else begin
      $display("tb_fcmd_train: %0d of %0d checks wrong", errors, checks);
      $error("FAIL: tb_fcmd_train %s", test);
    end
    $finish;
  end

endmodule
