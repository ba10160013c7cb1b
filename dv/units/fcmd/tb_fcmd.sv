// Fast command decoder testbench

module tb_fcmd;
  import gr_pkg::*;

  localparam real PERIOD = 25.0;
  localparam int CODES = 16;
  localparam int COMMANDS = 7;
  localparam int JUMP_SPAN = 256;
  localparam int ALIGN_CHANNEL = 17;

  // Codes listed in the specification's command table
  localparam logic [7:0] SPEC_CODES[COMMANDS] = '{8'h00, 8'h87, 8'h99, 8'h1E, 8'hAA, 8'h2D, 8'h33};

  // Expected outputs of one decision cycle
  typedef struct {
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
    logic cal_pulse;
    logic power;
    logic [ORBIT_W-1:0] orbit;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [7:0] fcmd = '0;
  logic run = 1'b0;
  logic cal_en = 1'b0;
  logic pwr_force = 1'b0;
  bcid_t bc0_offset = '0;
  chmask_t disc = '0;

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
  chmask_t o_hit;
  chmask_t o_gain;
  logic o_hit_any;
  chmask_t o_automask;
  logic [CH_W:0] o_cnt_automask_n;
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

  // Saturation from the column manager, passed through in this build.
  // It follows the bunch count, so it draws nothing from the seeded random stream.
  logic col_sat = 1'b0;

  always @(negedge clk) col_sat = (bunches % 37) < 5;

  // Settings applied at the next falling edge
  logic run_drive = 1'b0;
  logic cal_en_drive = 1'b0;
  logic pwr_force_drive = 1'b0;
  bcid_t bc0_offset_drive = '0;

  // Model state
  expect_t expected;
  logic [7:0] staged_code;
  logic staged_run;
  fcmd_dec_t previous_dec;
  logic previous_running;
  evnum_t next_event;
  logic have_jump;
  int jump_age;
  int checks = 0;
  int errors = 0;
  longint bunches = 0;

  // Statistics of the model
  int seen_sec = 0;
  int seen_ded = 0;
  int seen_bcid_wraps = 0;
  int seen_orbit_wraps = 0;
  int seen_jump_expiry = 0;
  int seen_boundaries = 0;
  int seen_cal_pulses = 0;

  always #(PERIOD / 2) clk = ~clk;

  gr_fcmd u_fcmd (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_fcmd           (fcmd),
      .i_run            (run),
      .i_cal_en         (cal_en),
      .i_pwr_force      (pwr_force),
      .i_bc0_offset     (bc0_offset),
      .i_start_acq      (1'b0),
      .i_start_conv_n   (1'b1),
      .i_fe_settle      (16'd0),
      .i_adc_settle     (16'd0),
      .i_hit_any        (o_hit_any),
      .i_col_sat        (col_sat),
      .i_event_end      (1'b0),
      .i_chain_dropping (1'b0),
      .i_sreset_done    (1'b0),
      .i_token          (1'b0),
      .i_end_readout    (1'b0),
      .i_token_wrong    (1'b0),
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

  // Capture path for the alignment check
  gr_trig u_trig (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_disc          (disc),
      .i_gain          ('0),
      .i_ext_trig      (1'b0),
      .i_trig_valid    (1'b0),
      .i_ch_mask       ('0),
      .i_ext_en        (1'b0),
      .i_valid_en      (1'b0),
      .i_automask_en   (1'b0),
      .i_rate_window   (16'd1000),
      .i_rate_limit    (16'd1000),
      .i_automask_clear('0),
      .i_running       (o_running),
      .o_hit           (o_hit),
      .o_gain          (o_gain),
      .o_hit_any       (o_hit_any),
      .o_automask      (o_automask),
      .o_cnt_automask_n(o_cnt_automask_n)
  );

  // Encode a data nibble from the specification's bit table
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

  // Decode by distance to the nearest code word
  function automatic void spec_decode(input logic [7:0] code, output int data, output logic sec,
                                      output logic ded);
    int best_distance;
    int best_count;
    best_distance = 9;
    best_count = 0;
    data = 0;
    for (int value = 0; value < CODES; value++) begin
      int distance;
      distance = $countones(code ^ spec_encode(value));
      if (distance < best_distance) begin
        best_distance = distance;
        best_count = 1;
        data = value;
      end else if (distance == best_distance) begin
        best_count++;
      end
    end
    sec = (best_distance == 1);
    ded = (best_distance >= 2);
    if (best_distance == 1 && best_count != 1) begin
      $error("FAIL: code %02h has %0d nearest code words", code, best_count);
    end
    if (ded) data = 0;
  endfunction

  function automatic fcmd_dec_t command_bits(int data);
    fcmd_dec_t dec;
    dec = '0;
    case (data)
      1: dec.bc0 = 1'b1;
      2: dec.accept = 1'b1;
      3: begin
        dec.accept = 1'b1;
        dec.bc0 = 1'b1;
      end
      4: dec.cal_pulse = 1'b1;
      5: dec.resync = 1'b1;
      6: dec.ecr = 1'b1;
      default: ;
    endcase
    return dec;
  endfunction

  // Reset values of the model
  task automatic model_reset();
    expected = '{default: '0};
    staged_code = '0;
    staged_run = 1'b0;
    previous_dec = '0;
    previous_running = 1'b0;
    next_event = '0;
    have_jump = 1'b0;
    jump_age = 0;
  endtask

  // Advance the model by the bunch staged at the previous edge
  task automatic model_edge();
    int data;
    logic sec;
    logic ded;
    fcmd_dec_t dec;
    bcid_t previous_bcid;
    if (!rst_n) begin
      model_reset();
      return;
    end
    spec_decode(staged_code, data, sec, ded);
    dec = command_bits(data);

    // Event number of this bunch's accept
    if (previous_dec.ecr) begin
      next_event = '0;
    end else if (previous_dec.accept && previous_running) begin
      next_event = next_event + 1'b1;
    end

    previous_bcid = expected.bcid;
    expected.ts   = expected.ts + 1'b1;
    if (dec.bc0 || dec.resync) begin
      expected.bcid = bc0_offset;
      have_jump = 1'b1;
      jump_age = 0;
      expected.jump_ts = expected.ts;
      expected.jump_prev_bcid = previous_bcid + 1'b1;
    end else begin
      expected.bcid = previous_bcid + 1'b1;
      if (expected.bcid == '0) seen_bcid_wraps++;
      jump_age++;
      if (have_jump && jump_age == JUMP_SPAN) seen_jump_expiry++;
    end
    expected.jump_valid = have_jump && jump_age < JUMP_SPAN;
    if (dec.bc0) begin
      expected.orbit = expected.orbit + 1'b1;
      if (expected.orbit == '0) seen_orbit_wraps++;
    end

    expected.dec = dec;
    expected.evnum = next_event;
    expected.boundary = dec.resync || (staged_run && !previous_running);
    expected.running = staged_run;
    expected.cmd_error = ded;
    expected.cnt_sec = sec;
    expected.cnt_ded = ded;
    expected.cal_pulse = dec.cal_pulse && cal_en;
    expected.power = staged_run || pwr_force;

    seen_sec += int'(sec);
    seen_ded += int'(ded);
    seen_boundaries += int'(expected.boundary);
    seen_cal_pulses += int'(expected.cal_pulse);

    previous_dec = dec;
    previous_running = staged_run;
    staged_code = fcmd;
    staged_run = run;
  endtask

  task automatic compare(string name, longint actual, longint wanted);
    checks++;
    if (actual != wanted) begin
      errors++;
      if (errors <= 20) begin
        $display("  mismatch at bunch %0d: %s is %0h, expected %0h", bunches, name, actual, wanted);
      end
    end
  endtask

  task automatic check_outputs();
    compare("o_ts", o_ts, expected.ts);
    compare("o_bcid", o_bcid, expected.bcid);
    compare("o_dec", o_dec, expected.dec);
    compare("o_evnum", o_evnum, expected.evnum);
    compare("o_running", o_running, expected.running);
    compare("o_boundary", o_boundary, expected.boundary);
    compare("o_jump_valid", o_jump_valid, expected.jump_valid);
    if (expected.jump_valid) begin
      compare("o_jump_ts", o_jump_ts, expected.jump_ts);
      compare("o_jump_prev_bcid", o_jump_prev_bcid, expected.jump_prev_bcid);
    end
    compare("o_cmd_error", o_cmd_error, expected.cmd_error);
    compare("o_cnt_sec", o_cnt_sec, expected.cnt_sec);
    compare("o_cnt_ded", o_cnt_ded, expected.cnt_ded);
    compare("o_cal_pulse", o_cal_pulse, expected.cal_pulse);
    compare("o_pwr_analog", o_pwr_analog, expected.power);
    compare("o_pwr_adc", o_pwr_adc, expected.power);
    compare("o_pwr_link", o_pwr_link, expected.power);
    compare("o_status_bcid", o_status_bcid, expected.bcid);
    compare("o_status_evcount", o_status_evcount, expected.evnum);
    compare("o_status_orbit", o_status_orbit, expected.orbit);
    compare("o_status_running", o_status_running, expected.running);
    compare("o_chip_sat", o_chip_sat, col_sat);
    compare("train outputs", {
            o_wrap,
            o_conv_start,
            o_train_sat,
            o_map_valid,
            o_map_lost,
            o_busy,
            o_phase,
            o_cnt_wrong_phase,
            o_status_train
            }, 0);
  endtask

  // Follow every edge in the model and check the outputs just after it
  always @(posedge clk) begin
    model_edge();
    bunches++;
    #1;
    check_outputs();
  end

  // Drive the command of the next bunch; the outputs then show the bunch before it
  task automatic bunch(logic [7:0] code);
    @(negedge clk);
    fcmd = code;
    run = run_drive;
    cal_en = cal_en_drive;
    pwr_force = pwr_force_drive;
    bc0_offset = bc0_offset_drive;
    @(posedge clk);
    #2;
  endtask

  task automatic command(int data, logic [7:0] error_mask = '0);
    bunch(spec_encode(data) ^ error_mask);
  endtask

  task automatic idle(int count);
    repeat (count) command(CMD_IDLE);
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

  // Every code word with no, one and two bit errors
  task automatic test_codes();
    int sec_before;
    int ded_before;
    $display("test codes: every code word with 0, 1 and 2 bit errors");
    for (int data = 0; data < COMMANDS; data++) begin
      logic [7:0] code;
      code = spec_encode(data);
      expect_true($sformatf("code of command %0d is %02h", data, SPEC_CODES[data]),
                  code == SPEC_CODES[data]);
    end
    run_drive = 1'b1;
    cal_en_drive = 1'b1;
    idle(3);
    sec_before = seen_sec;
    ded_before = seen_ded;
    for (int data = 0; data < COMMANDS; data++) begin
      command(data);
      for (int first = 0; first < 8; first++) begin
        command(data, 8'(1 << first));
        for (int second = first + 1; second < 8; second++) begin
          command(data, 8'((1 << first) | (1 << second)));
        end
      end
    end
    idle(3);
    expect_true("56 corrected single errors", seen_sec - sec_before == COMMANDS * 8);
    expect_true("196 dropped double errors", seen_ded - ded_before == COMMANDS * 28);

    // Reserved data values act as IDLE
    for (int data = COMMANDS; data < CODES; data++) begin
      command(data);
      command(data, 8'(1 << (data % 8)));
    end
    idle(3);
  endtask

  task automatic test_bcid();
    $display("test bcid: wrap, BC0 offset and orbit");
    run_drive = 1'b0;
    bc0_offset_drive = '0;
    command(CMD_BC0);
    idle(4100);
    expect_true("BCID wrapped", seen_bcid_wraps > 0);
    for (int round = 0; round < 8; round++) begin
      bc0_offset_drive = bcid_t'($urandom);
      command(round % 2 == 0 ? CMD_BC0 : CMD_ACCEPT_BC0);
      idle(1);
      expect_true("BCID is the offset", o_bcid == bc0_offset_drive);
      idle($urandom_range(0, 40));
      command(CMD_RESYNC);
      idle(1);
      expect_true("RESYNC loads the offset", o_bcid == bc0_offset_drive);
      idle(3);
    end

    // Offset change without BC0 does nothing
    bc0_offset_drive = 12'hABC;
    idle(5);
    bc0_offset_drive = 12'hFFF;
    command(CMD_BC0);
    idle(1);
    expect_true("BCID is 0xFFF after BC0", o_bcid == 12'hFFF);
    idle(1);
    expect_true("BCID wraps after 0xFFF", o_bcid == 12'h000);
  endtask

  task automatic test_orbit_wrap();
    $display("test orbit: 65,540 BC0 commands");
    for (int count = 0; count < 65540; count++) begin
      command(count % 3 == 0 ? CMD_ACCEPT_BC0 : CMD_BC0);
    end
    idle(2);
    expect_true("orbit wrapped", seen_orbit_wraps > 0);
  endtask

  task automatic test_events();
    evnum_t first;
    $display("test events: ECR, accepts and run state");
    run_drive = 1'b1;
    idle(2);
    repeat (5) begin
      command(CMD_ACCEPT);
      idle($urandom_range(0, 3));
    end
    command(CMD_ECR);
    command(CMD_ACCEPT);
    command(CMD_ACCEPT);
    expect_true("accept after ECR is event 0", o_dec.accept && o_evnum == '0);
    command(CMD_ACCEPT_BC0);
    expect_true("next accept is event 1", o_dec.accept && o_evnum == 24'd1);
    idle(1);
    expect_true("ACCEPT_BC0 is event 2", o_dec.accept && o_dec.bc0 && o_evnum == 24'd2);
    command(CMD_ECR);
    idle(4);
    command(CMD_ACCEPT);
    idle(1);
    expect_true("accept after ECR and idles is event 0", o_dec.accept && o_evnum == '0);

    // A RESYNC or ECR in the bunch after an accept acts after it
    idle(2);
    command(CMD_ACCEPT);
    command(CMD_RESYNC);
    expect_true("accept before a RESYNC is event 1",
                o_dec.accept && o_evnum == 24'd1 && !o_boundary);
    command(CMD_ECR);
    expect_true("RESYNC after the accept is its own boundary",
                o_dec.resync && o_boundary && o_evnum == 24'd2);
    command(CMD_ACCEPT);
    command(CMD_ACCEPT);
    expect_true("accept after an ECR is event 0", o_dec.accept && o_evnum == '0);
    command(CMD_ECR);
    expect_true("accept right before an ECR keeps its number", o_dec.accept && o_evnum == 24'd1);
    idle(2);
    expect_true("ECR clears the counter after the accept", o_evnum == '0);

    // Accepts outside the run are not numbered
    run_drive = 1'b0;
    idle(2);
    first = o_evnum;
    repeat (4) command(CMD_ACCEPT);
    idle(2);
    expect_true("accepts outside the run do not count", o_evnum == first);
    run_drive = 1'b1;
    idle(2);
  endtask

  task automatic test_jump();
    bcid_t bcid_then;
    $display("test jump: record of BC0 and RESYNC");
    run_drive = 1'b1;
    bc0_offset_drive = 12'd100;
    idle(300);
    expect_true("no jump yet or expired", !o_jump_valid || seen_jump_expiry > 0);
    idle(17);
    command(CMD_RESYNC);
    bcid_then = o_bcid;
    idle(1);
    expect_true("jump record of RESYNC",
                o_jump_valid && o_jump_ts == o_ts && o_jump_prev_bcid == bcid_t'(bcid_then + 1'b1));
    idle(JUMP_SPAN - 1);
    expect_true("jump valid for its span", o_jump_valid);
    idle(1);
    expect_true("jump expired after its span", !o_jump_valid);
    command(CMD_BC0);
    bcid_then = o_bcid;
    idle(1);
    expect_true("jump record of BC0",
                o_jump_valid && o_jump_prev_bcid == bcid_t'(bcid_then + 1'b1));
    command(CMD_ACCEPT_BC0);
    idle(JUMP_SPAN + 3);
  endtask

  task automatic test_run();
    int boundaries;
    $display("test run: start, stop, RESYNC boundaries, power and calibration");
    run_drive = 1'b0;
    pwr_force_drive = 1'b0;
    idle(5);
    expect_true("power off outside the run", !o_pwr_analog);
    boundaries = seen_boundaries;
    run_drive  = 1'b1;
    idle(2);
    expect_true("run start is a boundary", o_boundary && o_running);
    idle(3);
    run_drive = 1'b0;
    idle(3);
    expect_true("run stop is no boundary", seen_boundaries == boundaries + 1);
    command(CMD_RESYNC);
    idle(1);
    expect_true("RESYNC outside the run is a boundary", o_boundary && !o_running);
    pwr_force_drive = 1'b1;
    idle(2);
    expect_true("power forced", o_pwr_analog && o_pwr_adc && o_pwr_link);
    pwr_force_drive = 1'b0;
    run_drive = 1'b1;
    command(CMD_RESYNC);
    idle(1);
    expect_true("run start and RESYNC together", o_boundary && o_dec.resync && o_running);
    cal_en_drive = 1'b0;
    command(CMD_CAL_PULSE);
    idle(1);
    expect_true("no pulse without CAL_EN", !o_cal_pulse && o_dec.cal_pulse);
    cal_en_drive = 1'b1;
    command(CMD_CAL_PULSE);
    idle(1);
    expect_true("pulse with CAL_EN", o_cal_pulse);
    idle(1);
    expect_true("pulse is one bunch long", !o_cal_pulse);
    idle(2);
  endtask

  // Count where the accept and the hit of the alignment channel meet
  logic monitor_on = 1'b0;
  int   meet_both = 0;
  int   meet_accept = 0;
  int   meet_hit = 0;

  always @(negedge clk) begin
    #(PERIOD / 2 - 0.5);
    if (monitor_on) begin
      if (o_dec.accept && o_hit[ALIGN_CHANNEL]) meet_both++;
      else if (o_dec.accept) meet_accept++;
      else if (o_hit[ALIGN_CHANNEL]) meet_hit++;
    end
  end

  task automatic pulse(int channel, real delay, real width);
    #(delay);
    disc[channel] = 1'b1;
    #(width);
    disc[channel] = 1'b0;
  endtask

  // Hits and commands of the same bunch meet in one decision cycle
  task automatic test_alignment();
    localparam int ACCEPT_STEP = 3;
    $display("test alignment: command and hit of one bunch");
    run_drive = 1'b1;
    idle(4);
    for (int shift = -2; shift <= 2; shift++) begin
      for (int phase = 0; phase < 4; phase++) begin
        meet_both = 0;
        meet_accept = 0;
        meet_hit = 0;
        monitor_on = 1'b1;
        for (int step = 0; step < 8; step++) begin
          command(step == ACCEPT_STEP ? CMD_ACCEPT : CMD_IDLE);
          if (step == ACCEPT_STEP + shift) begin
            fork
              pulse(ALIGN_CHANNEL, 1.0 + 5.0 * phase, 1.0);
            join_none
          end
        end
        idle(4);
        monitor_on = 1'b0;
        if (shift == 0) begin
          expect_true($sformatf("hit and accept meet (phase %0d)", phase),
                      meet_both == 1 && meet_accept == 0 && meet_hit == 0);
        end else begin
          expect_true($sformatf(
                      "hit %0d bunches off the accept stays apart (phase %0d)", shift, phase),
                      meet_both == 0 && meet_accept == 1 && meet_hit == 1);
        end
      end
    end
  endtask

  // Random commands, bit errors, settings and resets
  task automatic test_random(int count);
    $display("test random: %0d bunches", count);
    for (int index = 0; index < count; index++) begin
      int pick;
      int data;
      logic [7:0] error_mask;
      pick = $urandom_range(0, 99);
      if (pick < 55) data = CMD_IDLE;
      else if (pick < 72) data = CMD_ACCEPT;
      else if (pick < 77) data = CMD_BC0;
      else if (pick < 80) data = CMD_ACCEPT_BC0;
      else if (pick < 85) data = CMD_CAL_PULSE;
      else if (pick < 88) data = CMD_RESYNC;
      else if (pick < 93) data = CMD_ECR;
      else data = $urandom_range(COMMANDS, CODES - 1);
      pick = $urandom_range(0, 99);
      error_mask = '0;
      if (pick < 10) begin
        error_mask = 8'(1 << $urandom_range(0, 7));
      end else if (pick < 15) begin
        int first;
        int second;
        first = $urandom_range(0, 7);
        second = (first + $urandom_range(1, 7)) % 8;
        error_mask = 8'((1 << first) | (1 << second));
      end
      if ($urandom_range(0, 99) == 0) run_drive = !run_drive;
      if ($urandom_range(0, 99) == 0) cal_en_drive = !cal_en_drive;
      if ($urandom_range(0, 199) == 0) pwr_force_drive = !pwr_force_drive;
      if ($urandom_range(0, 99) == 0) bc0_offset_drive = bcid_t'($urandom);
      if ($urandom_range(0, 1999) == 0) apply_reset($urandom_range(1, 3));
      command(data, error_mask);
      if (index % 5000 == 4999) $display("  %0d bunches, %0d checks", index + 1, checks);
    end
  endtask

  // Stop a run that hangs
  initial begin
    int limit;
    if (!$value$plusargs("bunches=%d", limit)) limit = 20000;
    #((limit + 200000) * PERIOD);
    $error("FAIL: tb_fcmd watchdog expired");
    $finish;
  end

  initial begin
    string test;
    int random_bunches;
    if (!$value$plusargs("test=%s", test)) test = "all";
    if (!$value$plusargs("bunches=%d", random_bunches)) random_bunches = 20000;
    $display("tb_fcmd: test %s", test);
    model_reset();
    apply_reset(4);

    if (test == "all" || test == "directed") begin
      test_codes();
      test_bcid();
      test_events();
      test_jump();
      test_run();
      test_alignment();
      test_orbit_wrap();
    end

    if (test == "all" || test == "random") begin
      test_random(random_bunches);
    end

    if (errors == 0 && checks > 0) begin
      $display("tb_fcmd: %0d checks over %0d bunches", checks, bunches);
      $display("tb_fcmd: %0d corrected, %0d dropped, %0d boundaries, %0d calibration pulses",
               seen_sec, seen_ded, seen_boundaries, seen_cal_pulses);
      $display("PASS: tb_fcmd %s", test);
    end else begin
      $display("tb_fcmd: %0d of %0d checks wrong", errors, checks);
      $error("FAIL: tb_fcmd %s", test);
    end
    $finish;
  end

endmodule
