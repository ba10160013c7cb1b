// Wilkinson conversion testbench

`timescale 1ps / 1ps

module tb_wilk #(
    parameter gr_pkg::build_e BUILD = gr_pkg::BUILD_CONT,
    parameter int CHANNELS = 64,
    parameter int COLUMNS = 32
);
  import gr_pkg::*;

  localparam int PERIOD = 2604;
  localparam int MODE_NORMAL = 0;
  localparam int MODE_NEVER = 1;
  localparam int MODE_STUCK = 2;
  localparam int WATCHDOG_CYCLES = 3_000_000;

  // Worst-case cycles per column from the specification table, R = 8 to 12
  localparam int SPEC_CYCLES[5] = '{760, 1272, 2296, 4344, 8440};

  // Expected output entry
  typedef struct {
    core_tag_e tag;
    logic [PAYLOAD_W-1:0] payload;
    int channel;
    logic hit;
    logic gain;
    real charge_value;
    real time_value;
    int charge_mode;
    int time_mode;
    int resolution;
  } expect_t;

  // Column waiting for conversion
  typedef struct {
    int column;
    int resolution;
    int reset_cycles;
    int settle_cycles;
    chmask_t enable;
    real latest[2];
    bit all_fire[2];
  } conversion_t;

  logic clk;
  logic rst_n;
  logic s_valid;
  logic s_ready;
  stream_t s_data;
  logic [CH_MAX-1:0] cmp;
  logic rd_col_en;
  col_t rd_col;
  logic rd_time;
  logic ramp_reset;
  logic ramp_start;
  res_t ramp_range;
  logic abort;
  logic evb_room;
  logic drain_ready;
  logic c_valid;
  logic c_ready;
  core_ent_t c_data;
  logic cnt_timeout;
  logic cnt_stuck;

  // Loop bounds kept in variables, so that Verilator does not unroll the stimulus loops
  int channel_count = CHANNELS;
  int column_count = COLUMNS;
  int mask_width = CH_MAX;
  int run_count = 2;

  // Knobs
  int ready_percent;
  int drain_percent;
  int room_percent;
  int valid_percent;
  bit source_enable;

  // Model state
  stream_t source_queue[$];
  expect_t expect_queue[$];
  conversion_t conversion_queue[$];
  real stored_value[COLUMNS][2][CHANNELS];
  int stored_mode[COLUMNS][2][CHANNELS];
  chmask_t model_mask;
  int model_resolution;
  int model_reset;
  int model_settle;
  int next_column;
  int outstanding_columns;

  int errors;
  int checked_channels;
  int checked_entries;
  longint cycle;
  real worst_error;
  int fire_token;
  longint column_accept_cycle[$];

  // Column fault counts seen and expected
  int timeout_columns;
  int stuck_columns;
  int timeout_expected;
  int stuck_expected;

  // ---------------------------------------------------------------------------
  // Clock, watchdog and device

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
      $display("FAIL: tb_wilk watchdog");
      $finish;
    end
  end

  gr_wilk #(
      .BUILD   (BUILD),
      .CHANNELS(CHANNELS),
      .COLUMNS (COLUMNS)
  ) dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_s_valid    (s_valid),
      .o_s_ready    (s_ready),
      .i_s_data     (s_data),
      .i_cmp        (cmp),
      .o_rd_col_en  (rd_col_en),
      .o_rd_col     (rd_col),
      .o_rd_time    (rd_time),
      .o_ramp_reset (ramp_reset),
      .o_ramp_start (ramp_start),
      .o_ramp_range (ramp_range),
      .i_abort      (abort),
      .i_evb_room   (evb_room),
      .i_drain_ready(drain_ready),
      .o_c_valid    (c_valid),
      .i_c_ready    (c_ready),
      .o_c_data     (c_data),
      .o_cnt_timeout(cnt_timeout),
      .o_cnt_stuck  (cnt_stuck),
      .i_fine_done      ('1),
      .o_stamp_req_valid(),
      .o_stamp_req      (),
      .i_stamp_req_ready(1'b1),
      .i_stamp_rsp_valid(1'b0),
      .i_stamp_rsp      ('0),
      .o_cnt_no_stamp   ()
  );

  // ---------------------------------------------------------------------------
  // Stream source

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      s_valid <= 1'b0;
    end else begin
      if (s_valid && s_ready) begin
        void'(source_queue.pop_front());
      end
      if (s_valid && !s_ready) begin
        s_valid <= 1'b1;
      end else if (source_enable && source_queue.size() > 0 && $urandom_range(
              99
          ) < valid_percent) begin
        s_valid <= 1'b1;
        s_data  <= source_queue[0];
      end else begin
        s_valid <= 1'b0;
      end
    end
  end

  // Record accepted columns and check the room condition
  always @(posedge clk) begin
    if (rst_n && !abort && s_valid && s_ready && s_data.tag == ENT_COLUMN) begin
      column_accept_cycle.push_back(cycle);
      if (!evb_room) begin
        $error("column accepted without event builder room");
        errors++;
      end
    end
  end

  // Count the column fault pulses, never during an abort or a reset
  always @(posedge clk) begin
    if (cnt_timeout || cnt_stuck) begin
      if (!rst_n || abort) begin
        $error("fault count during %s", abort ? "an abort" : "a reset");
        errors++;
      end
      timeout_columns += int'(cnt_timeout);
      stuck_columns += int'(cnt_stuck);
    end
  end

  // Random flow control
  always @(posedge clk) begin
    c_ready <= ($urandom_range(99) < ready_percent);
    drain_ready <= ($urandom_range(99) < drain_percent);
    evb_room <= ($urandom_range(99) < room_percent);
  end

  // ---------------------------------------------------------------------------
  // Comparators: each rises (v + d) periods after the ramp starts and falls in the next ramp reset.
  // The ramp runs at the slope that o_ramp_range asks for, 2^(4 - r) times the 12-bit slope, so a
  // value stored at the column's resolution is crossed on time only when the pin gives that
  // resolution.

  initial begin
    cmp = '0;
    fire_token = 0;
    forever begin
      @(posedge ramp_reset or posedge ramp_start);
      if (ramp_reset) begin
        fire_token++;
        #(PERIOD / 5);
        cmp = '0;
        #(PERIOD / 5);
        for (int channel = 0; channel < channel_count; channel++) begin
          if (stored_mode[rd_col][rd_time][channel] == MODE_STUCK) begin
            cmp[channel] = 1'b1;
          end
        end
      end else begin
        fire_token++;
        for (int channel = 0; channel < channel_count; channel++) begin
          if (stored_mode[rd_col][rd_time][channel] == MODE_NORMAL) begin
            fire(channel, ramp_periods(stored_value[rd_col][rd_time][channel]), fire_token);
          end
        end
      end
    end
  end

  // Core periods the ramp takes to reach a value given in LSB at the column's resolution
  function automatic real ramp_periods(real value);
    real charge;
    real slope;
    int  steps;
    charge = value * real'(1 << (RES_MAX - current.resolution));
    steps  = RES_MAX - RES_MIN - int'(ramp_range);
    slope  = (steps >= 0) ? real'(1 << steps) : 1.0 / real'(1 << -steps);
    return charge / slope;
  endfunction

  task automatic fire(int channel, real value, int token);
    real delay;
    longint offset;
    delay  = real'($urandom) / 4294967296.0;
    offset = longint'((value + delay) * PERIOD);
    if (offset % PERIOD == 0) begin
      offset++;
    end
    fork
      begin
        #(offset);
        if (fire_token == token) begin
          cmp[channel] = 1'b1;
        end
      end
    join_none
  endtask

  // ---------------------------------------------------------------------------
  // Conversion pin checks

  conversion_t current;
  logic ramp_reset_q;
  logic ramp_start_q;
  logic rd_col_en_q;
  longint run_lengths[$];

  always @(posedge clk) begin
    static longint phase_start = 0;
    static int run_index = 0;
    if (!rst_n || abort) begin
      ramp_reset_q <= 1'b0;
      ramp_start_q <= 1'b0;
      rd_col_en_q  <= 1'b0;
    end else begin
      ramp_reset_q <= ramp_reset;
      ramp_start_q <= ramp_start;
      rd_col_en_q  <= rd_col_en;
      if (rd_col_en && !rd_col_en_q) begin
        if (conversion_queue.size() == 0) begin
          $error("conversion started with no column pending");
          errors++;
        end else begin
          current   = conversion_queue.pop_front();
          run_index = 0;
          if (rd_col != col_t'(current.column)) begin
            $error("read column %0d, expected %0d", rd_col, current.column);
            errors++;
          end
        end
      end
      if (!ramp_reset && ramp_reset_q) begin
        if (cycle - phase_start != longint'((current.reset_cycles == 0) ? 1 : current.reset_cycles))
        begin
          $error("ramp reset lasted %0d cycles, expected %0d", cycle - phase_start,
                 current.reset_cycles);
          errors++;
        end
        phase_start = cycle;
      end
      if (ramp_start && !ramp_start_q) begin
        if (cycle - phase_start != longint'(current.settle_cycles)) begin
          $error("ramp settle lasted %0d cycles, expected %0d", cycle - phase_start,
                 current.settle_cycles);
          errors++;
        end
        phase_start = cycle;
      end
      if (!ramp_start && ramp_start_q) begin
        run_lengths.push_back(cycle - phase_start);
        if (cycle - phase_start > longint'((1 << current.resolution) + 2)) begin
          $error("ramp ran %0d cycles at %0d bits", cycle - phase_start, current.resolution);
          errors++;
        end
        if (current.all_fire[run_index[0]]
            && real'(cycle - phase_start) > current.latest[run_index[0]] + 4.0) begin
          $error("run %0d lasted %0d cycles after the last comparator fired at %f", run_index,
                 cycle - phase_start, current.latest[run_index[0]]);
          errors++;
        end
        run_index++;
      end
      if (ramp_reset && !ramp_reset_q) begin
        phase_start = cycle;
        if (rd_time != run_index[0]) begin
          $error("read-time select %0d in run %0d", rd_time, run_index);
          errors++;
        end
      end
      if (ramp_start && ramp_reset) begin
        $error("ramp reset and start together");
        errors++;
      end
      if ((ramp_reset || ramp_start) && ramp_range != res_t'(current.resolution - RES_MIN)) begin
        $error("ramp range %0d while converting at %0d bits", ramp_range, current.resolution);
        errors++;
      end
    end
    check_ramp_range();
  end

  // The ramp range reads 12 bits after a reset without an abort (i_rst_n), and changes only
  // while o_ramp_reset is high, also through an abort and a core soft reset
  logic hard_reset_q;
  res_t ramp_range_q;
  int   ramp_range_changes;

  task automatic check_ramp_range();
    if (hard_reset_q && ramp_range != res_t'(RES_MAX - RES_MIN)) begin
      $error("ramp range %0d in reset, expected %0d", ramp_range, RES_MAX - RES_MIN);
      errors++;
    end
    if (!hard_reset_q && ramp_range != ramp_range_q) begin
      ramp_range_changes++;
      if (!ramp_reset) begin
        $error("ramp range changed from %0d to %0d with o_ramp_reset low", ramp_range_q,
               ramp_range);
        errors++;
      end
    end
    hard_reset_q <= !rst_n && !abort;
    ramp_range_q <= ramp_range;
  endtask

  // ---------------------------------------------------------------------------
  // Output checker

  function automatic real code_error(code_t code, int resolution, real value);
    real scaled;
    scaled = real'(code) / real'(1 << (RES_MAX - resolution));
    return (scaled > value) ? scaled - value : value - scaled;
  endfunction

  task automatic check_code(string name, int channel, code_t code, int mode, real value,
                            int resolution);
    int  full_scale;
    real difference;
    full_scale = ((1 << resolution) - 1) << (RES_MAX - resolution);
    if (code % (1 << (RES_MAX - resolution)) != 0) begin
      $error("channel %0d %s code %0d is not at 12-bit weight for %0d bits", channel, name, code,
             resolution);
      errors++;
    end
    case (mode)
      MODE_NEVER: begin
        if (int'(code) != full_scale) begin
          $error("channel %0d %s: never-firing code %0d, expected %0d", channel, name, code,
                 full_scale);
          errors++;
        end
      end
      MODE_STUCK: begin
        if (code != 0) begin
          $error("channel %0d %s: stuck code %0d, expected 0", channel, name, code);
          errors++;
        end
      end
      default: begin
        difference = code_error(code, resolution, value);
        if (difference > worst_error) begin
          worst_error = difference;
        end
        if (difference > 1.0) begin
          $error("channel %0d %s: code %0d at %0d bits is %f LSB from %f", channel, name, code,
                 resolution, difference, value);
          errors++;
        end
      end
    endcase
  endtask

  always @(posedge clk) begin
    if (rst_n && !abort && c_valid && c_ready) begin
      expect_t expected;
      core_channel_t channel_word;
      if (expect_queue.size() == 0) begin
        $error("unexpected output entry, tag %0d", c_data.tag);
        errors++;
      end else begin
        expected = expect_queue.pop_front();
        checked_entries++;
        if (c_data.tag != expected.tag) begin
          $error("output tag %0d, expected %0d", c_data.tag, expected.tag);
          errors++;
        end else if (expected.tag == CORE_CHANNEL) begin
          channel_word = core_channel_t'(c_data.payload[$bits(core_channel_t)-1:0]);
          checked_channels++;
          if (int'(channel_word.ch) != expected.channel || channel_word.hit != expected.hit
              || channel_word.gain != expected.gain || channel_word.ped_stale) begin
            $error("channel word ch %0d hit %0d gain %0d, expected ch %0d hit %0d gain %0d",
                   channel_word.ch, channel_word.hit, channel_word.gain, expected.channel,
                   expected.hit, expected.gain);
            errors++;
          end
          if (c_data.payload[PAYLOAD_W-1:$bits(core_channel_t)] != '0) begin
            $error("channel entry has bits set above the channel word");
            errors++;
          end
          if (channel_word.timeout != (expected.charge_mode == MODE_NEVER
                                       || expected.time_mode == MODE_NEVER)) begin
            $error("channel %0d timeout flag %0d", expected.channel, channel_word.timeout);
            errors++;
          end
          if (channel_word.stuck != (expected.charge_mode == MODE_STUCK
                                     || expected.time_mode == MODE_STUCK)) begin
            $error("channel %0d stuck flag %0d", expected.channel, channel_word.stuck);
            errors++;
          end
          check_code("charge", expected.channel, channel_word.charge, expected.charge_mode,
                     expected.charge_value, expected.resolution);
          check_code("time", expected.channel, channel_word.time_code, expected.time_mode,
                     expected.time_value, expected.resolution);
        end else if (c_data.payload != expected.payload) begin
          $error("output entry tag %0d payload %h, expected %h", c_data.tag, c_data.payload,
                 expected.payload);
          errors++;
        end
        if (expected.tag == CORE_COL_END) begin
          outstanding_columns--;
          timeout_expected += int'(expected.payload[COL_END_TIMEOUT]);
          stuck_expected += int'(expected.payload[COL_END_STUCK]);
          if (timeout_columns != timeout_expected || stuck_columns != stuck_expected) begin
            $error("column %0d ended after %0d timeout and %0d stuck counts, expected %0d and %0d",
                   c_data.payload[COL_W-1:0], timeout_columns, stuck_columns, timeout_expected,
                   stuck_expected);
            errors++;
            timeout_expected = timeout_columns;
            stuck_expected   = stuck_columns;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus

  task automatic push_config(int resolution, int reset_cycles, int settle_cycles, chmask_t mask);
    ent_config_t config_entry;
    stream_t entry;
    expect_t expected;
    config_entry = '0;
    config_entry.cfg.ch_mask = mask;
    config_entry.cfg.res_code = res_t'(resolution - RES_MIN);
    config_entry.cfg.ramp_reset = 8'(reset_cycles);
    config_entry.cfg.ramp_settle = 8'(settle_cycles);
    config_entry.cfg.ped_sub_en = 2'($urandom);
    config_entry.cfg.ped_sup_en = 2'($urandom);
    config_entry.cfg.trunc_limit = wcnt_t'($urandom);
    config_entry.cfg.derand_high_water = wcnt_t'($urandom);
    entry.tag = ENT_CONFIG;
    entry.payload = PAYLOAD_W'(config_entry);
    source_queue.push_back(entry);
    expected = '{tag: CORE_CONFIG, payload: entry.payload, default: 0};
    expect_queue.push_back(expected);
    model_mask = mask;
    model_resolution = resolution;
    model_reset = reset_cycles;
    model_settle = settle_cycles;
  endtask

  task automatic push_event();
    ent_event_t event_entry;
    stream_t entry;
    expect_t expected;
    event_entry = '0;
    event_entry.ncol = ncol_t'($urandom_range(4));
    event_entry.evnum = evnum_t'($urandom);
    event_entry.bcid = bcid_t'($urandom);
    event_entry.flags = flags_t'($urandom);
    entry.tag = ENT_EVENT;
    entry.payload = PAYLOAD_W'(event_entry);
    source_queue.push_back(entry);
    expected = '{tag: CORE_EVENT, payload: entry.payload, default: 0};
    expect_queue.push_back(expected);
  endtask

  // Push a column; kind 0 spreads values over the range, 1 keeps them low, 2 never fires
  task automatic push_column(int kind, int never_percent, int stuck_percent);
    ent_column_t column_entry;
    stream_t entry;
    expect_t expected;
    conversion_t conversion;
    chmask_t enable;
    int column;
    int top;
    logic any_timeout;
    logic any_stuck;
    column = next_column;
    next_column = (next_column + 1) % COLUMNS;
    top = (1 << model_resolution) - 2;
    enable = ~model_mask & chmask_t'((65'd1 << CHANNELS) - 65'd1);
    column_entry.col = col_t'(column);
    column_entry.bcid = bcid_t'($urandom);
    column_entry.wrap = wrap_t'($urandom);
    column_entry.offset = offset_t'($urandom);
    column_entry.last = 1'($urandom);
    column_entry.hit = {$urandom, $urandom};
    column_entry.gain = {$urandom, $urandom};
    for (int run = 0; run < run_count; run++) begin
      for (int channel = 0; channel < channel_count; channel++) begin
        real value;
        int  pick;
        pick = $urandom_range(999);
        case (kind)
          1: value = real'($urandom_range(40 * 1000)) / 1000.0;
          default: value = real'($urandom_range(top * 1000)) / 1000.0;
        endcase
        if (pick < 20) begin
          value = 0.0;
        end else if (pick < 40) begin
          value = real'(top);
        end
        stored_value[column][run][channel] = value;
        stored_mode[column][run][channel]  = MODE_NORMAL;
        if (kind == 2 || $urandom_range(99) < never_percent) begin
          stored_mode[column][run][channel] = MODE_NEVER;
        end else if ($urandom_range(99) < stuck_percent) begin
          stored_mode[column][run][channel] = MODE_STUCK;
        end
      end
    end
    entry.tag = ENT_COLUMN;
    entry.payload = PAYLOAD_W'(column_entry);
    source_queue.push_back(entry);
    expected = '{tag: CORE_COLUMN, payload: entry.payload, default: 0};
    expect_queue.push_back(expected);
    any_timeout = 1'b0;
    any_stuck   = 1'b0;
    for (int channel = 0; channel < channel_count; channel++) begin
      if (enable[channel]) begin
        expected = '{
            tag: CORE_CHANNEL,
            payload: '0,
            channel: channel,
            hit: column_entry.hit[channel],
            gain: column_entry.gain[channel],
            charge_value: stored_value[column][0][channel],
            time_value: stored_value[column][1][channel],
            charge_mode: stored_mode[column][0][channel],
            time_mode: stored_mode[column][1][channel],
            resolution: model_resolution
        };
        expect_queue.push_back(expected);
        any_timeout |= (expected.charge_mode == MODE_NEVER || expected.time_mode == MODE_NEVER);
        any_stuck |= (expected.charge_mode == MODE_STUCK || expected.time_mode == MODE_STUCK);
      end
    end
    expected = '{tag: CORE_COL_END, payload: '0, default: 0};
    expected.payload[COL_W-1:0] = col_t'(column);
    expected.payload[COL_END_TIMEOUT] = any_timeout;
    expected.payload[COL_END_STUCK] = any_stuck;
    expect_queue.push_back(expected);
    conversion.column = column;
    conversion.resolution = model_resolution;
    conversion.reset_cycles = model_reset;
    conversion.settle_cycles = model_settle;
    conversion.enable = enable;
    for (int run = 0; run < run_count; run++) begin
      conversion.latest[run]   = 0.0;
      conversion.all_fire[run] = 1'b1;
      for (int channel = 0; channel < channel_count; channel++) begin
        if (enable[channel]) begin
          if (stored_mode[column][run][channel] == MODE_NEVER) begin
            conversion.all_fire[run] = 1'b0;
          end else if (stored_mode[column][run][channel] == MODE_NORMAL
                       && stored_value[column][run][channel] + 1.0 > conversion.latest[run]) begin
            conversion.latest[run] = stored_value[column][run][channel] + 1.0;
          end
        end
      end
    end
    conversion_queue.push_back(conversion);
    outstanding_columns++;
  endtask

  // Wait until fewer than the given number of columns are outstanding
  task automatic wait_outstanding(int limit);
    while (outstanding_columns > limit) begin
      @(posedge clk);
    end
  endtask

  task automatic wait_drained();
    wait_outstanding(0);
    while (expect_queue.size() != 0 || source_queue.size() != 0) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
  endtask

  function automatic chmask_t random_mask(int percent);
    chmask_t mask;
    mask = '0;
    for (int channel = 0; channel < mask_width; channel++) begin
      mask[channel] = ($urandom_range(99) < percent);
    end
    return mask;
  endfunction

  // Drop every pending entry, as the crossing does in a soft-reset handshake. A core soft reset
  // holds the unit in reset inside the abort.
  task automatic do_abort(int cycles, bit soft_reset);
    @(negedge clk);
    abort = 1'b1;
    source_queue.delete();
    expect_queue.delete();
    conversion_queue.delete();
    outstanding_columns = 0;
    if (soft_reset) begin
      @(negedge clk);
      rst_n = 1'b0;
      repeat (cycles) @(negedge clk);
      rst_n = 1'b1;
    end
    repeat (cycles) @(posedge clk);
    #1;
    if (rd_col_en || ramp_reset || ramp_start || c_valid) begin
      $error("outputs not idle after abort");
      errors++;
    end
    timeout_expected = timeout_columns;
    stuck_expected = stuck_columns;
    abort = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Tests

  task automatic test_random(int columns);
    $display("random conversion: %0d columns, resolutions 8 to 12, backpressure", columns);
    for (int index = 0; index < columns; index++) begin
      if (index % 6 == 0) begin
        int resolution;
        resolution = RES_MIN + (index / 6) % 5;
        if (index >= 30) begin
          resolution = $urandom_range(RES_MAX, RES_MIN);
        end
        push_config(resolution, $urandom_range(12), $urandom_range(6),
                    (index % 12 == 6) ? random_mask(30) : '0);
        $display("  config: %0d bits, mask %h", model_resolution, model_mask);
      end
      if ($urandom_range(2) == 0) begin
        push_event();
      end
      push_column((model_resolution >= 11 && index % 3 != 0) ? 1 : 0, 3, 3);
      wait_outstanding(3);
      if (index % 5 == 4) begin
        $display("  %0d columns queued, %0d channels checked", index + 1, checked_channels);
      end
    end
    wait_drained();
  endtask

  task automatic test_special();
    $display("special cases: every comparator never fires, stuck, one channel enabled");
    push_config(8, 1, 0, '0);
    push_column(2, 0, 0);
    push_column(0, 0, 100);
    push_column(0, 30, 30);
    push_config(9, 0, 0, ~chmask_t'(64'h1 << 5));
    push_column(0, 0, 0);
    push_column(2, 0, 0);
    push_config(10, 3, 2, '1);
    push_column(0, 0, 0);
    push_event();
    push_config(8, 2, 1, 64'h8000_0000_0000_0001);
    push_column(1, 0, 0);
    wait_drained();
  endtask

  task automatic test_abort();
    $display("abort in the middle of a run");
    for (int trial = 0; trial < 6; trial++) begin
      int wait_cycles;
      push_config(RES_MIN + trial % 5, $urandom_range(8), $urandom_range(4), '0);
      push_event();
      push_column(0, 5, 5);
      push_column(0, 5, 5);
      wait_cycles = $urandom_range(20 + (1 << (RES_MIN + trial % 5)) * 3);
      repeat (wait_cycles) @(posedge clk);
      $display("  abort%s after %0d cycles (rd_col_en %0d ramp %0d range %0d)",
               trial % 2 ? " with core soft reset" : "", wait_cycles, rd_col_en, ramp_start,
               ramp_range);
      do_abort($urandom_range(12, 2), trial % 2 == 1);
      repeat ($urandom_range(5)) @(posedge clk);
      push_config(RES_MIN + (trial + 2) % 5, $urandom_range(8), $urandom_range(4), '0);
      push_column(0, 0, 0);
      push_column(1, 0, 0);
      wait_drained();
    end
  endtask

  // Back-to-back columns with every comparator at full scale and default ramp counts
  task automatic test_measure();
    int per_column[5];
    int run_overhead;
    int failures;
    longint train_total;
    ready_percent = 100;
    drain_percent = 100;
    room_percent = 100;
    valid_percent = 100;
    failures = 0;
    $display("conversion time, default ramp counts (40, 40), every comparator at full scale");
    for (int resolution = RES_MIN; resolution <= RES_MAX; resolution++) begin
      push_config(resolution, 40, 40, '0);
      wait_drained();
      column_accept_cycle.delete();
      run_lengths.delete();
      for (int index = 0; index < 4; index++) begin
        push_column(2, 0, 0);
      end
      wait_drained();
      per_column[resolution-RES_MIN] = int'(column_accept_cycle[3] - column_accept_cycle[2]);
      run_overhead = 40 + 40 + int'(run_lengths[0]) - (1 << resolution);
      if (int'(column_accept_cycle[2] - column_accept_cycle[1]) != per_column[resolution-RES_MIN])
      begin
        $error("column period not steady at %0d bits", resolution);
        errors++;
      end
      if (run_overhead > 120) begin
        $error("reset, settle and tail take %0d cycles per run, above 120", run_overhead);
        errors++;
      end
    end
    $display("");
    $display("  %0d channels", CHANNELS);
    $display("   R   cycles/column   spec   time/column   single-column rate   fixed cycles");
    for (int resolution = RES_MIN; resolution <= RES_MAX; resolution++) begin
      int  cycles;
      real micro;
      cycles = per_column[resolution-RES_MIN];
      micro  = real'(cycles) * PERIOD / 1.0e6;
      $display("  %2d   %13d   %4d   %8.2f us   %14.1f kHz   %12d", resolution, cycles,
               SPEC_CYCLES[resolution-RES_MIN], micro, 1.0e3 / micro,
               cycles - 2 * (1 << resolution) - CHANNELS);
      if (cycles > SPEC_CYCLES[resolution-RES_MIN]) begin
        $error("%0d cycles per column at %0d bits, specification allows %0d", cycles, resolution,
               SPEC_CYCLES[resolution-RES_MIN]);
        failures++;
      end
    end
    $display("  reset, settle and tail: %0d cycles per run (at most 120)", run_overhead);
    if (BUILD == BUILD_TRAIN) begin
      train_total = longint'(per_column[4]) * COLUMNS;
      $display(
          "  %0d columns at 12 bits: %0d cycles (at most 137,800 before ADC settling and handshake)",
          COLUMNS, train_total);
      if (train_total > 137_800) begin
        $error("train conversion %0d cycles over budget", train_total);
        failures++;
      end
    end
    errors += failures;
    $display("");
  endtask

  // ---------------------------------------------------------------------------
  // Main

  initial begin
    bit measure;
    bit abort_test;
    errors = 0;
    checked_channels = 0;
    checked_entries = 0;
    cycle = 0;
    worst_error = 0.0;
    next_column = 0;
    outstanding_columns = 0;
    timeout_columns = 0;
    stuck_columns = 0;
    timeout_expected = 0;
    stuck_expected = 0;
    abort = 1'b0;
    rst_n = 1'b0;
    source_enable = 1'b1;
    ready_percent = 70;
    drain_percent = 80;
    room_percent = 60;
    valid_percent = 70;
    for (int column = 0; column < column_count; column++) begin
      for (int run = 0; run < run_count; run++) begin
        for (int channel = 0; channel < channel_count; channel++) begin
          stored_mode[column][run][channel]  = MODE_NEVER;
          stored_value[column][run][channel] = 0.0;
        end
      end
    end
    measure = $test$plusargs("measure");
    abort_test = $test$plusargs("abort");
    $display("tb_wilk: %0d channels, %0d columns", CHANNELS, COLUMNS);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    if (measure) begin
      test_measure();
    end else if (abort_test) begin
      test_abort();
      test_special();
    end else begin
      test_special();
      test_random(36);
    end

    $display("checked %0d entries, %0d channel words, worst code error %0.3f LSB", checked_entries,
             checked_channels, worst_error);
    $display("ramp range changed %0d times, each in ramp reset", ramp_range_changes);
    $display("fault counts: %0d columns with a timeout, %0d with a stuck comparator",
             timeout_columns, stuck_columns);
    if (errors == 0 && checked_entries > 0) begin
      $display("PASS: tb_wilk");
    end else begin
      $display("FAIL: tb_wilk, %0d errors", errors);
      $error("tb_wilk failed");
    end
    $finish;
  end

endmodule
