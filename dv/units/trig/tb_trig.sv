// Discriminator capture testbench

module tb_trig #(
    parameter int CHANNELS  = 64,
    parameter int PERIOD_PS = 25000
);
  import gr_pkg::*;

  localparam int HALF_PS = PERIOD_PS / 2;
  localparam int GUARD_PS = 200;
  localparam int CHECK_LEAD_PS = 100;
  localparam int SETTLE_PS = 1000;
  localparam int MIN_GAP_PS = 1000;
  localparam int RING = 64;
  localparam int EXT = CH_MAX;
  localparam chmask_t BUILD_MASK = CH_MAX'({CHANNELS{1'b1}});

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  chmask_t disc = '0;
  chmask_t gain = '0;
  logic ext_trig = 1'b0;
  logic trig_valid = 1'b0;
  chmask_t ch_mask = '0;
  logic ext_en = 1'b0;
  logic valid_en = 1'b0;
  logic automask_en = 1'b0;
  logic [15:0] rate_window = 16'd100;
  logic [15:0] rate_limit = 16'd100;
  chmask_t automask_clear = '0;
  logic running = 1'b0;

  chmask_t o_hit;
  chmask_t o_gain;
  logic o_hit_any;
  chmask_t o_automask;
  logic [CH_W:0] o_cnt_automask_n;

  // Settings for the next decision cycle
  logic rst_n_drive = 1'b0;
  chmask_t ch_mask_drive = '0;
  logic ext_en_drive = 1'b0;
  logic valid_en_drive = 1'b0;
  logic automask_en_drive = 1'b0;
  logic [15:0] rate_window_drive = 16'd100;
  logic [15:0] rate_limit_drive = 16'd100;
  chmask_t clear_drive = '0;
  logic running_drive = 1'b0;

  // Stimulus knobs: mean gap between pulses in bunches, 0 for none
  int mean_gap[CH_MAX+1];
  int valid_percent = 50;

  // What the inputs did in each bunch, by bunch number modulo RING
  chmask_t disc_ring[RING];
  logic ext_ring[RING];
  chmask_t gain_ring[RING];
  logic valid_ring[RING];

  // Model state
  chmask_t previous_disc;
  logic previous_running;
  logic sample_lost;
  chmask_t automask;
  int rate_count[CH_MAX];
  int window_position;
  int pending_new;

  int checks = 0;
  int errors = 0;
  int hits_seen = 0;
  int ext_hits_seen = 0;
  int vetoed_by_valid = 0;
  int masked_total = 0;
  int most_new_at_once = 0;
  int cycles = 0;

  always #(HALF_PS * 1ps) clk = ~clk;

  gr_trig #(
      .CHANNELS(CHANNELS)
  ) u_trig (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_disc          (disc),
      .i_gain          (gain),
      .i_ext_trig      (ext_trig),
      .i_trig_valid    (trig_valid),
      .i_ch_mask       (ch_mask),
      .i_ext_en        (ext_en),
      .i_valid_en      (valid_en),
      .i_automask_en   (automask_en),
      .i_rate_window   (rate_window),
      .i_rate_limit    (rate_limit),
      .i_automask_clear(automask_clear),
      .i_running       (running),
      .o_hit           (o_hit),
      .o_gain          (o_gain),
      .o_hit_any       (o_hit_any),
      .o_automask      (o_automask),
      .o_cnt_automask_n(o_cnt_automask_n)
  );

  function automatic longint now_ps();
    return longint'($realtime * 1000.0);
  endfunction

  // Bunch n runs from the rising edge at HALF_PS + n * PERIOD_PS to the next
  function automatic longint bunch_of(longint time_ps);
    return (time_ps - HALF_PS) / PERIOD_PS;
  endfunction

  // Move a time out of the guard band around each clock edge. The falling
  // edges are kept clear too because Verilator can miss a falling-edge flop
  // update when a testbench delay ends at the same time.
  function automatic longint clear_of_edges(longint time_ps);
    longint phase;
    phase = time_ps % HALF_PS;
    if (phase < GUARD_PS) return time_ps + GUARD_PS - phase;
    if (phase > HALF_PS - GUARD_PS) return time_ps + HALF_PS - phase + GUARD_PS;
    return time_ps;
  endfunction

  task automatic wait_until(longint time_ps);
    longint delay;
    delay = time_ps - now_ps();
    if (delay > 0) #(delay * 1ps);
  endtask

  function automatic longint pulse_width();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 30) return 1000;
    if (pick < 70) return longint'($urandom_range(1000, PERIOD_PS));
    return longint'($urandom_range(PERIOD_PS, 4 * PERIOD_PS));
  endfunction

  // Drive random pulses on one discriminator, or the external trigger above them
  task automatic drive_pulses(int channel);
    longint start_ps;
    longint end_ps;
    forever begin
      if (mean_gap[channel] == 0) begin
        #(PERIOD_PS * 1ps);
      end else begin
        start_ps = now_ps() + MIN_GAP_PS +
            longint'($urandom_range(0, 2 * mean_gap[channel] * PERIOD_PS));
        start_ps = clear_of_edges(start_ps);
        end_ps = clear_of_edges(start_ps + pulse_width());
        wait_until(start_ps);
        if (mean_gap[channel] == 0) continue;
        for (longint bunch = bunch_of(start_ps); bunch <= bunch_of(end_ps); bunch++) begin
          if (channel == EXT) ext_ring[bunch%RING] = 1'b1;
          else disc_ring[bunch%RING][channel] = 1'b1;
        end
        if (channel == EXT) ext_trig = 1'b1;
        else disc[channel] = 1'b1;
        wait_until(end_ps);
        if (channel == EXT) ext_trig = 1'b0;
        else disc[channel] = 1'b0;
      end
    end
  endtask

  // Change the gains and the validation level once a bunch at a random phase
  task automatic drive_levels();
    longint bunch;
    longint phase_ps;
    forever begin
      @(posedge clk);
      bunch = bunch_of(now_ps());
      phase_ps = longint'($urandom_range(GUARD_PS, PERIOD_PS - 2 * GUARD_PS));
      wait_until(clear_of_edges(now_ps() + phase_ps));
      gain = {$urandom, $urandom};
      trig_valid = $urandom_range(0, 99) < valid_percent;
      gain_ring[bunch%RING] = gain;
      valid_ring[bunch%RING] = trig_valid;
    end
  endtask

  task automatic model_reset();
    previous_disc = '0;
    previous_running = 1'b0;
    sample_lost = 1'b1;
    automask = '0;
    window_position = 0;
    pending_new = 0;
    for (int channel = 0; channel < CH_MAX; channel++) rate_count[channel] = 0;
  endtask

  task automatic compare(string name, chmask_t actual, chmask_t wanted, longint bunch);
    checks++;
    if (actual !== wanted) begin
      errors++;
      if (errors <= 20) begin
        $display("  mismatch for bunch %0d: %s is %h, expected %h", bunch, name, actual, wanted);
      end
    end
  endtask

  // Check the decision cycle of one bunch and step the model past it
  task automatic check_bunch(longint bunch);
    chmask_t sample;
    logic ext_sample;
    chmask_t level;
    logic valid_sample;
    chmask_t disc_edge;
    chmask_t candidate;
    chmask_t hit;
    chmask_t set;
    chmask_t kept;
    chmask_t fresh;
    int window_length;
    int position;
    logic window_restart;
    logic window_last;
    int slot;
    slot = int'(bunch % RING);

    if (!rst_n) begin
      compare("o_hit in reset", o_hit, '0, bunch);
      model_reset();
    end else begin
      sample = disc_ring[slot] & BUILD_MASK;
      ext_sample = ext_ring[slot];
      level = gain_ring[slot] & BUILD_MASK;
      valid_sample = valid_ring[slot];
      if (sample_lost) begin
        sample = '0;
        ext_sample = 1'b0;
        level = '0;
        valid_sample = 1'b0;
        sample_lost = 1'b0;
      end

      // Hits from the first bunch of each pulse, external trigger in every bunch it covers
      disc_edge = sample & ~previous_disc;
      candidate = disc_edge;
      if (ext_en && ext_sample) candidate = BUILD_MASK;
      hit = candidate & ~ch_mask & ~automask & BUILD_MASK;
      if (valid_en && !valid_sample) begin
        if (hit != '0) vetoed_by_valid++;
        hit = '0;
      end

      compare("o_hit", o_hit, hit, bunch);
      compare("o_hit_any", chmask_t'(o_hit_any), chmask_t'(hit != '0), bunch);
      compare("o_gain", o_gain, level, bunch);
      compare("o_automask", o_automask, automask, bunch);
      compare("o_cnt_automask_n", chmask_t'(o_cnt_automask_n), chmask_t'(pending_new), bunch);
      hits_seen += $countones(hit);
      if (ext_en && ext_sample && hit != '0) ext_hits_seen++;

      // Rate counters over the window, a new window with the first bunch of a run
      window_restart = running && !previous_running;
      window_length = (rate_window == 0) ? 1 : int'(rate_window);
      position = window_restart ? 0 : window_position;
      window_last = position + 1 >= window_length;
      set = '0;
      for (int channel = 0; channel < CHANNELS; channel++) begin
        int count;
        count = (window_restart ? 0 : rate_count[channel]) + int'(disc_edge[channel]);
        if (automask_en && disc_edge[channel] && count > int'(rate_limit)) set[channel] = 1'b1;
        rate_count[channel] = window_last ? 0 : count;
      end
      window_position = window_last ? 0 : position + 1;
      previous_running = running;

      // Sticky masks, cleared by a write of 1
      kept = automask & ~automask_clear & BUILD_MASK;
      fresh = set & ~kept;
      automask = kept | set;
      pending_new = $countones(fresh);
      masked_total += pending_new;
      if (pending_new > most_new_at_once) most_new_at_once = pending_new;

      previous_disc = sample;

    end

    disc_ring[slot] = '0;
    ext_ring[slot]  = 1'b0;
  endtask

  // Apply the settings after an edge and check that bunch's decision cycle before the next
  task automatic cycle();
    longint bunch;
    @(posedge clk);
    bunch = bunch_of(now_ps()) - 1;
    #(SETTLE_PS * 1ps);
    rst_n = rst_n_drive;
    ch_mask = ch_mask_drive;
    ext_en = ext_en_drive;
    valid_en = valid_en_drive;
    automask_en = automask_en_drive;
    rate_window = rate_window_drive;
    rate_limit = rate_limit_drive;
    automask_clear = clear_drive;
    clear_drive = '0;
    running = running_drive;
    wait_until(HALF_PS + (bunch + 2) * PERIOD_PS - CHECK_LEAD_PS);
    check_bunch(bunch);
    cycles++;
  endtask

  task automatic run_cycles(int count);
    repeat (count) cycle();
  endtask

  task automatic expect_true(string what, logic condition);
    checks++;
    if (!condition) begin
      errors++;
      $display("  check failed after %0d cycles: %s", cycles, what);
    end
  endtask

  // Pulse one channel for 1 ns early in the next bunch
  task automatic pulse_next_bunch(int channel);
    longint start_ps;
    @(posedge clk);
    start_ps = now_ps() + 3000;
    wait_until(start_ps);
    disc_ring[bunch_of(start_ps)%RING][channel] = 1'b1;
    disc[channel] = 1'b1;
    wait_until(start_ps + 1000);
    disc[channel] = 1'b0;
  endtask

  // Give one channel separate hits, three bunches apart
  task automatic directed_hits(int channel, int count);
    repeat (count) begin
      fork
        pulse_next_bunch(channel);
      join_none
      run_cycles(3);
    end
  endtask

  task automatic set_gaps(int low, int high);
    for (int channel = 0; channel < CH_MAX; channel++) begin
      mean_gap[channel] = $urandom_range(low, high);
    end
  endtask

  task automatic defaults();
    ch_mask_drive = '0;
    ext_en_drive = 1'b0;
    valid_en_drive = 1'b0;
    automask_en_drive = 1'b0;
    rate_window_drive = 16'd1000;
    rate_limit_drive = 16'd1000;
    running_drive = 1'b1;
    mean_gap[EXT] = 0;
  endtask

  task automatic test_pulses();
    int hits_before;
    $display("test pulses: widths from 1 ns to four bunches at random phase");
    defaults();
    set_gaps(1, 6);
    hits_before = hits_seen;
    run_cycles(3000);
    expect_true("hits were seen", hits_seen - hits_before > 1000);
    set_gaps(0, 0);
    run_cycles(10);
  endtask

  task automatic test_masks();
    $display("test masks: static channel mask");
    defaults();
    set_gaps(1, 4);
    repeat (50) begin
      ch_mask_drive = {$urandom, $urandom};
      run_cycles($urandom_range(5, 40));
    end
    ch_mask_drive = '1;
    run_cycles(50);
    expect_true("every channel masked gives no hit", o_hit == '0);
  endtask

  task automatic test_external();
    int ext_before;
    $display("test external: trigger on every unmasked channel");
    defaults();
    set_gaps(20, 60);
    mean_gap[EXT] = 3;
    ext_en_drive = 1'b1;
    ext_before = ext_hits_seen;
    repeat (40) begin
      ch_mask_drive = ($urandom_range(0, 1) == 1) ? {$urandom, $urandom} : '0;
      run_cycles($urandom_range(5, 40));
    end
    expect_true("external triggers were seen", ext_hits_seen - ext_before > 50);
    ext_en_drive = 1'b0;
    run_cycles(300);
    mean_gap[EXT] = 0;
  endtask

  task automatic test_validation();
    int vetoed_before;
    $display("test validation: hits kept only with the validation level");
    defaults();
    set_gaps(1, 5);
    mean_gap[EXT]  = 8;
    valid_percent  = 50;
    vetoed_before  = vetoed_by_valid;
    valid_en_drive = 1'b1;
    run_cycles(1000);
    ext_en_drive = 1'b1;
    run_cycles(500);
    expect_true("validation removed hits", vetoed_by_valid - vetoed_before > 100);
    valid_percent = 100;
    run_cycles(200);
    valid_en_drive = 1'b0;
    valid_percent  = 0;
    run_cycles(200);
    valid_percent = 50;
    mean_gap[EXT] = 0;
  endtask

  task automatic test_rate();
    chmask_t noisy;
    int masked_before;
    $display("test rate: automatic masks above the rate limit");
    defaults();
    clear_drive = '1;
    noisy = '0;
    for (int channel = 0; channel < CH_MAX; channel++) begin
      if (channel % 5 == 1) noisy[channel] = 1'b1;
      mean_gap[channel] = noisy[channel] ? 1 : 200;
    end
    noisy &= BUILD_MASK;
    automask_en_drive = 1'b1;
    rate_window_drive = 16'd40;
    rate_limit_drive = 16'd3;
    masked_before = masked_total;
    run_cycles(400);
    expect_true("noisy channels masked", (o_automask & noisy) == noisy);
    expect_true("each masked channel counted once", masked_total - masked_before == $countones(
                automask));

    // Cleared masks of noisy channels come back
    clear_drive = noisy & {CH_MAX / 2{2'b01}};
    run_cycles(1);
    run_cycles(200);
    expect_true("cleared noisy channels masked again", (o_automask & noisy) == noisy);

    // Quiet channels stay clear once cleared
    set_gaps(0, 0);
    run_cycles(10);
    clear_drive = '1;
    run_cycles(300);
    expect_true("no mask after clearing quiet channels", o_automask == '0);

    // No masks while disabled
    for (int channel = 0; channel < CH_MAX; channel++) mean_gap[channel] = noisy[channel] ? 1 : 0;
    automask_en_drive = 1'b0;
    run_cycles(200);
    expect_true("no mask with AUTOMASK_EN clear", o_automask == '0);
    automask_en_drive = 1'b1;
    run_cycles(200);
    expect_true("masks once enabled", (o_automask & noisy) == noisy);

    // Hits count outside the run, and a run starts a new window
    set_gaps(0, 0);
    run_cycles(10);
    clear_drive = '1;
    rate_window_drive = 16'd1000;
    rate_limit_drive = 16'd2;
    running_drive = 1'b0;
    run_cycles(2);
    running_drive = 1'b1;
    run_cycles(2);
    running_drive = 1'b0;
    directed_hits(3, 2);
    running_drive = 1'b1;
    directed_hits(3, 1);
    expect_true("three hits across a run start do not mask", o_automask == '0);
    directed_hits(3, 2);
    expect_true("three hits inside the run mask", o_automask == chmask_t'(1 << 3));
    running_drive = 1'b0;
    clear_drive   = '1;
    directed_hits(3, 3);
    expect_true("three hits outside the run mask", o_automask == chmask_t'(1 << 3));
    running_drive = 1'b1;


    // Window 0 counts as 1, so limit 0 masks on every hit, several at once
    set_gaps(2, 8);
    rate_window_drive = 16'd0;
    rate_limit_drive  = 16'd0;
    repeat (60) begin
      clear_drive = '1;
      run_cycles($urandom_range(1, 12));
    end
    expect_true("several channels masked in one cycle", most_new_at_once > 1);

    // Window and limit changed inside a window
    repeat (40) begin
      rate_window_drive = 16'($urandom_range(0, 60));
      rate_limit_drive  = 16'($urandom_range(0, 12));
      if ($urandom_range(0, 3) == 0) clear_drive = {$urandom, $urandom};
      run_cycles($urandom_range(1, 50));
    end
    set_gaps(0, 0);
    clear_drive = '1;
    run_cycles(10);
  endtask

  task automatic test_reset();
    $display("test reset: bunch reset in traffic");
    defaults();
    set_gaps(1, 5);
    mean_gap[EXT] = 6;
    ext_en_drive = 1'b1;
    automask_en_drive = 1'b1;
    rate_window_drive = 16'd30;
    rate_limit_drive = 16'd4;
    repeat (30) begin
      run_cycles($urandom_range(1, 60));
      rst_n_drive = 1'b0;
      run_cycles($urandom_range(1, 3));
      rst_n_drive = 1'b1;
    end
    run_cycles(20);
  endtask

  // Every setting changes at random
  task automatic test_random(int count);
    int done;
    $display("test random: %0d bunches", count);
    done = 0;
    while (done < count) begin
      int length;
      set_gaps(0, 12);
      mean_gap[EXT] = $urandom_range(0, 10);
      valid_percent = $urandom_range(0, 100);
      ch_mask_drive = ($urandom_range(0, 2) == 0) ? {$urandom, $urandom} : '0;
      ext_en_drive = $urandom_range(0, 1);
      valid_en_drive = $urandom_range(0, 1);
      automask_en_drive = $urandom_range(0, 1);
      rate_window_drive = 16'($urandom_range(0, 80));
      rate_limit_drive = 16'($urandom_range(0, 20));
      running_drive = $urandom_range(0, 4) != 0;
      length = $urandom_range(1, 200);
      for (int step = 0; step < length; step++) begin
        if ($urandom_range(0, 19) == 0) clear_drive = {$urandom, $urandom};
        rst_n_drive = $urandom_range(0, 499) != 0;
        cycle();
      end
      rst_n_drive = 1'b1;
      done += length;
      if (done / 5000 != (done - length) / 5000) begin
        $display("  %0d bunches, %0d checks", done, checks);
      end
    end
  endtask

  // Stop a run that hangs
  initial begin
    int limit;
    longint limit_ps;
    if (!$value$plusargs("bunches=%d", limit)) limit = 20000;
    limit_ps = (longint'(limit) + 40000) * PERIOD_PS;
    #(limit_ps * 1ps);
    $error("FAIL: tb_trig watchdog expired");
    $finish;
  end

  initial begin
    string test;
    int random_bunches;
    if (!$value$plusargs("test=%s", test)) test = "all";
    if (!$value$plusargs("bunches=%d", random_bunches)) random_bunches = 20000;
    $display("tb_trig: %0d channels, bunch period %0d ps, test %s", CHANNELS, PERIOD_PS, test);

    for (int slot = 0; slot < RING; slot++) begin
      disc_ring[slot]  = '0;
      ext_ring[slot]   = 1'b0;
      gain_ring[slot]  = '0;
      valid_ring[slot] = 1'b0;
    end
    for (int channel = 0; channel <= CH_MAX; channel++) mean_gap[channel] = 0;
    model_reset();
    for (int channel = 0; channel <= CH_MAX; channel++) begin
      fork
        automatic int index = channel;
        drive_pulses(index);
      join_none
    end
    fork
      drive_levels();
    join_none

    // Hold reset, then release it
    @(posedge clk);
    run_cycles(4);
    rst_n_drive = 1'b1;
    run_cycles(4);

    if (test == "all" || test == "directed") begin
      test_pulses();
      test_masks();
      test_external();
      test_validation();
      test_rate();
      test_reset();
    end
    if (test == "all" || test == "random") begin
      test_random(random_bunches);
    end

    if (errors == 0 && checks > 0) begin
      $display("tb_trig: %0d checks over %0d cycles, %0d hits, %0d masks set", checks, cycles,
               hits_seen, masked_total);
      $display("PASS: tb_trig %0d channels %s", CHANNELS, test);
    end else begin
      $display("tb_trig: %0d of %0d checks wrong", errors, checks);
      $error("FAIL: tb_trig %0d channels %s", CHANNELS, test);
    end
    $finish;
  end

endmodule

// Continuous build: 64 channels at 40 MHz
module tb_trig_cont;
  tb_trig #(
      .CHANNELS (gr_pkg::CONT_CHANNELS),
      .PERIOD_PS(25000)
  ) u_tb ();
endmodule

// Train build: 36 channels at 5 MHz
module tb_trig_train;
  tb_trig #(
      .CHANNELS (gr_pkg::TRAIN_CHANNELS),
      .PERIOD_PS(200000)
  ) u_tb ();
endmodule
