// Trigger-primitive unit testbench

`timescale 1ps / 1ps

module tb_tp;
  import gr_pkg::*;
  import tp_model_pkg::*;

  localparam int PERIOD = 2604;
  localparam int DRIVE_DELAY = 1;
  localparam int DISC_DELAY = PERIOD / 4;
  localparam int WATCHDOG_EDGES = 300_000;
  localparam int MAX_ERRORS = 30;

  // Core-cycle pipeline of gr_tp, from the table in doc/architecture.rst
  localparam latency_t LATENCY = '{
      tag: 2,
      judge: 2,
      push: 2,
      request: 1,
      add: 2,
      apply: 1,
      final_read: 1,
      write: 3,
      lost: 2,
      answer: 2,
      write_answer: 1,
      push_sees_pop: 1'b0
  };

  typedef struct {
    longint start;
    longint stop;
  } pulse_t;

  logic clk;
  logic rst_n;
  logic hard_rst_n;
  logic [TP_CH-1:0] disc;
  ts_t ts;
  logic [TP_CH-1:0] mask;
  logic mreq_valid;
  ind_req_t mreq_data;
  logic mrsp_valid;
  ind_rsp_t mrsp_data;
  logic res_valid;
  tp_slot_t res_slot;
  tp_entry_t res_data;
  logic cnt_lost;
  logic [TP_SCAN_INDEX_W-1:0] scan_index;
  logic [TP_SCAN_W-1:0] scan_data;
  logic table_write;

  // Loop bounds kept in variables, so that Verilator does not unroll the stimulus loops
  int channel_count = TP_CH;
  int cell_count = TP_CELLS;

  tp_model model;
  string test_name;
  int errors;
  longint edge_count;

  // Stimulus schedules
  pulse_t pulses[TP_CH][$];
  longint last_stop[TP_CH];
  longint steps[$];
  real bunch_time;
  real ratio;
  int pulses_sent;

  // Settings window
  bit request_pending;
  ind_req_t request;
  ind_rsp_t request_answer;
  bit request_answered;
  int accesses;
  int access_errors;
  int first_cycle_accesses;

  // Reset tracking
  bit rst_q;
  longint release_edge;
  int steps_since_reset;
  int writes_since_reset;
  int slot_step[TP_SLOTS];
  int soft_resets;
  int hard_resets;

  // Counts for the report
  int writes_checked;
  int error_entries;
  int lost_pulses;
  int first_cycle_pulses;
  int dropped_writes;
  int lost_in_reset;
  int across_reset;

  // ---------------------------------------------------------------------------
  // Clock and device

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  gr_tp #(
      .CHANNELS(TP_CH)
  ) dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_hard_rst_n(hard_rst_n),
      .i_disc      (disc),
      .i_ts        (ts),
      .i_mask      (mask),
      .i_mreq_valid(mreq_valid),
      .i_mreq_data (mreq_data),
      .o_mrsp_valid(mrsp_valid),
      .o_mrsp_data (mrsp_data),
      .i_scan_index(scan_index),
      .o_scan_data (scan_data),
      .o_table_write(table_write),
      .o_res_valid (res_valid),
      .o_res_slot  (res_slot),
      .o_res_data  (res_data),
      .o_cnt_lost  (cnt_lost)
  );

  // ---------------------------------------------------------------------------
  // Bunch steps

  // Draw the step edges from the bunch-to-core ratio
  function automatic longint step_edge(int index);
    while (steps.size() <= index) begin
      bunch_time += ratio;
      steps.push_back(longint'(bunch_time));
    end
    return steps[index];
  endfunction

  // First and last start edge of a pulse whose tag is the bunch of future step index
  function automatic longint bunch_first_start(int index);
    return step_edge(index) - LATENCY.tag - 1;
  endfunction

  function automatic longint bunch_last_start(int index);
    return step_edge(index + 1) - LATENCY.tag - 2;
  endfunction

  // ---------------------------------------------------------------------------
  // Pulses

  function automatic bit channel_free(int ch, longint start);
    return start >= last_stop[ch] + 1 && start > edge_count;
  endfunction

  // High after edge start, low after edge start + tot, so exactly tot edges sample it high
  task automatic pulse(int ch, longint start, int tot);
    if (!channel_free(ch, start) || tot < 1) begin
      $error("stimulus: pulse on channel %0d at edge %0d overlaps or is in the past", ch, start);
      errors++;
      return;
    end
    pulses[ch].push_back('{start: start, stop: start + tot});
    last_stop[ch] = start + tot;
    pulses_sent++;
  endtask

  task automatic drive_disc();
    for (int ch = 0; ch < channel_count; ch++) begin
      if (pulses[ch].size() > 0) begin
        if (pulses[ch][0].start == edge_count) disc[ch] = 1'b1;
        if (pulses[ch][0].stop == edge_count) begin
          disc[ch] = 1'b0;
          void'(pulses[ch].pop_front());
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Checks at each edge, then the model

  task automatic check_write();
    write_t expected;
    while (model.writes.size() > 0 && model.writes[0].cycle < edge_count) begin
      expected = model.writes.pop_front();
      $error("edge %0d: no write of slot %0d, bunch %0d", expected.cycle, expected.slot,
             expected.data.tag);
      errors++;
    end
    if (model.writes.size() > 0 && model.writes[0].cycle == edge_count) begin
      expected = model.writes.pop_front();
      if (!res_valid) begin
        $error("edge %0d: no write of slot %0d, bunch %0d", edge_count, expected.slot,
               expected.data.tag);
        errors++;
      end else if (res_slot != expected.slot || res_data != expected.data) begin
        $error(
            "edge %0d: write slot %0d tag %0d error %0d codes %h %h %h %h, expected slot %0d tag %0d error %0d codes %h %h %h %h",
            edge_count, res_slot, res_data.tag, res_data.error, res_data.code[3], res_data.code[2],
            res_data.code[1], res_data.code[0], expected.slot, expected.data.tag,
            expected.data.error, expected.data.code[3], expected.data.code[2],
            expected.data.code[1], expected.data.code[0]);
        errors++;
      end
      writes_checked++;
      error_entries += int'(expected.data.error);
    end else if (res_valid) begin
      $error("edge %0d: unexpected write of slot %0d, bunch %0d", edge_count, res_slot,
             res_data.tag);
      errors++;
    end
  endtask

  // Every step after the suppression gives one write, and a slot is written once in 64 steps
  task automatic check_write_rule(bit stepped);
    if (res_valid) begin
      writes_since_reset++;
      if (slot_step[res_slot] >= 0 && steps_since_reset - slot_step[res_slot] < TP_SLOTS) begin
        $error("edge %0d: slot %0d written again %0d steps after its last write", edge_count,
               res_slot, steps_since_reset - slot_step[res_slot]);
        errors++;
      end
      slot_step[res_slot] = steps_since_reset;
    end
    if (stepped) begin
      int expected_writes = steps_since_reset - 1 - TP_FINAL_AGE;
      if (expected_writes < 0) expected_writes = 0;
      if (writes_since_reset != expected_writes) begin
        $error("edge %0d: %0d writes after %0d steps since the reset, expected %0d", edge_count,
               writes_since_reset, steps_since_reset, expected_writes);
        errors++;
        writes_since_reset = expected_writes;
      end
    end
  endtask

  task automatic check_lost();
    bit expected = model.lost_at(edge_count);
    if (cnt_lost) lost_pulses++;
    if (cnt_lost && !rst_q) lost_in_reset++;
    if (cnt_lost != expected) begin
      $error("edge %0d: o_cnt_lost %0d, expected %0d", edge_count, cnt_lost, expected);
      errors++;
    end
  endtask

  task automatic check_answer();
    bit expected = model.answer_due == edge_count;
    if (mrsp_valid && !expected) begin
      $error("edge %0d: answer without a request due", edge_count);
      errors++;
    end else if (!mrsp_valid && expected) begin
      $error("edge %0d: no answer to the %s of index %0d", edge_count,
             request.write ? "write" : "read", request.index);
      errors++;
    end else if (mrsp_valid && mrsp_data != model.answer_data) begin
      $error("edge %0d: %s of index %0d answered error %0d data %h, expected error %0d data %h",
             edge_count, request.write ? "write" : "read", request.index, mrsp_data.error,
             mrsp_data.data, model.answer_data.error, model.answer_data.data);
      errors++;
    end
    if (expected) begin
      request_answer   = mrsp_data;
      request_answered = 1'b1;
    end
  endtask

  task automatic sample ();
    bit stepped;

    // Skip the outputs at the first edge, which no reset edge has reached yet.
    // The pending lost count drains through a core soft reset, so o_cnt_lost
    // is checked in reset too.
    if (edge_count > 1) begin
      check_lost();
      if (!rst_q && (res_valid || mrsp_valid)) begin
        $error("edge %0d: write or answer in reset", edge_count);
        errors++;
      end
      if ($isunknown({res_valid, cnt_lost, mrsp_valid})
          || (res_valid && $isunknown({res_slot, res_data}))
          || (mrsp_valid && $isunknown(mrsp_data))) begin
        $error("edge %0d: unknown bits on a write, an answer or o_cnt_lost", edge_count);
        errors++;
      end
      if (rst_q) begin
        check_write();
        check_answer();
      end
    end
    stepped = rst_n && rst_q && ts != model.ts_last;
    if (rst_n && !rst_q) begin
      release_edge = edge_count;
      steps_since_reset = 0;
      writes_since_reset = 0;
      foreach (slot_step[s]) slot_step[s] = -TP_SLOTS;
    end
    if (stepped) steps_since_reset++;
    if (rst_n && rst_q) check_write_rule(stepped);
    if (mreq_valid && rst_n && edge_count == release_edge) first_cycle_accesses++;
    check_scan();
    model.step(edge_count, rst_n, hard_rst_n, disc, ts, mask, mreq_valid, mreq_data);
    rst_q = rst_n;
  endtask

  // ---------------------------------------------------------------------------
  // Settings scan

  logic [TP_SCAN_INDEX_W-1:0] scan_index_q;
  logic [TP_SCAN_W-1:0] scan_expected;
  int scan_follow_index;
  longint scan_follow_until;
  int scan_checks;
  int scan_checks_at_write;
  int table_writes;

  // Scan data is the word of the previous edge's index as it stood before that
  // edge, and o_table_write follows the edge at which a write loads
  task automatic check_scan();
    bit loaded;
    loaded = model.loads.size() > 0;

    // The scan register takes its first known value at the second edge in reset
    if (edge_count > 2) begin
      if (scan_data !== scan_expected) begin
        $error("edge %0d: settings scan of index %0d gave %h, expected %h", edge_count, scan_index_q, scan_data,
               scan_expected);
        errors++;
      end
      if (table_write !== loaded) begin
        $error("edge %0d: o_table_write %b, settings write loaded %b", edge_count, table_write, loaded);
        errors++;
      end
      scan_checks++;
      if (edge_count < scan_follow_until && int'(scan_index_q) == scan_follow_index) scan_checks_at_write++;
    end
    if (table_write) table_writes++;
    if (loaded) begin
      void'(model.loads.pop_front());
      scan_follow_index = int'(model.write_request.index);
      scan_follow_until = edge_count + 3;
    end
    scan_index_q = scan_index;
    scan_expected = model.scan_word(int'(scan_index));
  endtask

  // Follow a waiting write and the edges after it loads, else step through every index
  function automatic logic [TP_SCAN_INDEX_W-1:0] next_scan_index();
    if ((model.write_waiting || model.loads.size() > 0) && int'(model.write_request.index) < TP_SCAN_WORDS) begin
      return TP_SCAN_INDEX_W'(model.write_request.index);
    end
    if (edge_count < scan_follow_until && scan_follow_index < TP_SCAN_WORDS) return TP_SCAN_INDEX_W'(scan_follow_index);
    return TP_SCAN_INDEX_W'(edge_count * 5);
  endfunction

  // ---------------------------------------------------------------------------
  // Main loop: sample and check at the edge, drive the synchronous inputs just
  // after it and the discriminators a quarter period later

  initial begin
    edge_count = 0;
    rst_q = 1'b0;
    forever begin
      @(posedge clk);
      edge_count++;
      if (edge_count > WATCHDOG_EDGES) begin
        $display("FAIL: tb_tp watchdog after %0d edges", edge_count);
        $fatal(1, "tb_tp: watchdog");
      end
      sample ();
      if (errors > MAX_ERRORS) begin
        $display("FAIL: tb_tp %s, stopped after %0d errors", test_name, errors);
        $fatal(1, "tb_tp: too many errors");
      end
      #(DRIVE_DELAY);
      if (step_edge(0) == edge_count + 1) begin
        ts <= ts + 1'b1;
        void'(steps.pop_front());
      end
      scan_index <= next_scan_index();
      mreq_valid <= 1'b0;
      if (request_pending) begin
        mreq_valid <= 1'b1;
        mreq_data  <= request;
        request_pending = 1'b0;
      end
      #(DISC_DELAY - DRIVE_DELAY);
      drive_disc();
    end
  end

  // Wait until a future step has been sampled
  task automatic wait_step(int index);
    longint wait_until = step_edge(index);
    while (edge_count < wait_until) wait_edges(1);
  endtask

  // Resume just after the drives of an edge
  task automatic wait_edges(int count);
    repeat (count) @(posedge clk);
    #(DRIVE_DELAY + 1);
  endtask

  // ---------------------------------------------------------------------------
  // Settings window

  // Drive a request from the next edge, or at once for the first cycle after a reset
  task automatic access (bit write, int index, logic [63:0] data, output ind_rsp_t answer,
                         input bit at_once = 1'b0);
    request = '{write: write, target: IND_TP_SETTINGS, index: 12'(index), data: data};
    request_answered = 1'b0;
    if (at_once) begin
      mreq_valid = 1'b1;
      mreq_data  = request;
    end else begin
      request_pending = 1'b1;
    end
    while (!request_answered) wait_edges(1);
    answer = request_answer;
    accesses++;
    if (answer.error) access_errors++;
  endtask

  task automatic write_setting(int index, logic [63:0] data);
    ind_rsp_t answer;
    access (1'b1, index, data, answer);
  endtask

  function automatic logic [63:0] channel_word(int offset, int cell_number, bit enable);
    tp_channel_cfg_t cfg;
    cfg = '{enable: enable, cell_index: tp_cell_t'(cell_number), offset: TP_OFFSET_W'(offset)};
    return 64'(cfg);
  endfunction

  task automatic set_channel(int ch, int offset, int cell_number, bit enable);
    write_setting(TP_IND_CHANNEL_BASE + ch, channel_word(offset, cell_number, enable));
  endtask

  task automatic set_threshold(int cell_number, int value);
    write_setting(TP_IND_THR_BASE + cell_number, 64'(value));
  endtask

  // Wait until every closure has been added and the new settings are in force
  task automatic settle(int bunches);
    longint wait_until = step_edge(bunches);
    for (int ch = 0; ch < channel_count; ch++) begin
      if (last_stop[ch] + 400 > wait_until) wait_until = last_stop[ch] + 400;
    end
    while (edge_count < wait_until) wait_edges(1);
  endtask

  // ---------------------------------------------------------------------------
  // Resets

  task automatic release_resets();
    rst_n = 1'b1;
    hard_rst_n = 1'b1;
  endtask

  task automatic soft_reset(int edges);
    rst_n = 1'b0;
    wait_edges(edges);
    release_resets();
    soft_resets++;
  endtask

  task automatic hard_reset(int edges);
    rst_n = 1'b0;
    hard_rst_n = 1'b0;
    wait_edges(edges);
    release_resets();
    hard_resets++;
  endtask

  // ---------------------------------------------------------------------------
  // Traffic

  // Random pulses over a number of bunches, with the rate in percent per channel
  // and bunch. A burst is four short pulses back to back.
  task automatic random_traffic(int bunches, int rate, int long_percent, int mask_percent,
                                int burst_percent = 0);
    for (int bunch = 0; bunch < bunches; bunch++) begin
      longint base = step_edge(2);
      for (int ch = 0; ch < channel_count; ch++) begin
        if ($urandom_range(99) < rate) begin
          longint start = base + longint'($urandom_range(9));
          int tot = $urandom_range(12, 1);
          if ($urandom_range(99) < 20) tot = $urandom_range(60, 1);
          if ($urandom_range(99) < long_percent) tot = $urandom_range(320, 200);
          if (channel_free(ch, start)) begin
            pulse(ch, start, tot);
            if ($urandom_range(99) < burst_percent) begin
              for (int k = 0; k < 3; k++) pulse(ch, last_stop[ch] + 1, $urandom_range(2, 1));
            end
          end
        end
      end

      // Set a few mask bits and clear most
      if ($urandom_range(99) < mask_percent) begin
        mask[$urandom_range(channel_count-1)] = ($urandom_range(99) < 15);
      end
      wait_step(1);
      if (bunch % 200 == 199) begin
        $display("  bunch %0d: %0d pulses, %0d entries checked, %0d lost", bunch + 1, pulses_sent,
                 writes_checked, model.losses);
      end
    end
  endtask

  // Random channel settings and thresholds. With a skew above 0 that share of the
  // channels goes to cell 0 and the rest to random cells.
  task automatic random_settings(int offset_max, int disable_percent, int skew);
    for (int ch = 0; ch < channel_count; ch++) begin
      int target = ch / TP_CHANNELS_PER_CELL;
      if (skew > 0) target = ($urandom_range(99) < skew) ? 0 : $urandom_range(TP_CELLS - 1);
      set_channel(ch, $urandom_range(offset_max), target, $urandom_range(99) >= disable_percent);
    end
    for (int cell_number = 0; cell_number < cell_count; cell_number++) begin
      set_threshold(cell_number, $urandom_range(99) < 50 ? 0 : $urandom_range(40));
    end
  endtask

  // Spread a sum over the given channels, one pulse each, tagged with one bunch
  task automatic place_sum(int channels[$], int value, int index);
    int count;
    int base_tot;
    int extra;
    longint start;
    if (value == 0) return;
    count = (value + TP_TOT_MAX - 1) / TP_TOT_MAX;
    if (count > channels.size()) begin
      $error("stimulus: sum %0d needs %0d channels, %0d given", value, count, channels.size());
      errors++;
      return;
    end
    base_tot = value / count;
    extra = value % count;
    for (int k = 0; k < count; k++) begin
      start = bunch_first_start(index) +
          longint'($urandom_range(int'(bunch_last_start(index) - bunch_first_start(index))));
      pulse(channels[k], start, base_tot + (k < extra ? 1 : 0));
    end
  endtask

  // Channels of a cell in the default map
  function automatic void cell_channels(int cell_number, ref int channels[$]);
    channels.delete();
    for (int k = 0; k < TP_CHANNELS_PER_CELL; k++) begin
      channels.push_back(cell_number * TP_CHANNELS_PER_CELL + k);
    end
  endfunction

  task automatic map_all(int cell_number);
    for (int ch = 0; ch < channel_count; ch++) set_channel(ch, 0, cell_number, 1'b1);
    settle(2);
  endtask

  task automatic map_default();
    for (int ch = 0; ch < channel_count; ch++) set_channel(ch, 0, ch / TP_CHANNELS_PER_CELL, 1'b1);
    settle(2);
  endtask

  // ---------------------------------------------------------------------------
  // Runs

  task automatic test_random(int bunches);
    $display("random traffic: %0d bunches, ratio %0.2f", bunches, ratio);
    random_settings(6, 10, 0);
    settle(2);
    random_traffic(bunches / 2, 25, 3, 20);

    // Crowd cell 0 so that its queues overflow
    random_settings(3, 5, 60);
    settle(2);
    random_traffic(bunches / 2, 40, 2, 20, 10);
    settle(TP_FINAL_AGE + 2);
  endtask

  task automatic test_saturate();
    int tots[8] = '{254, 255, 256, 300, 700, 255, 1, 2};
    $display("saturated TOT, re-arm after the fall, pulses high across resets");
    for (int ch = 0; ch < 8; ch++) begin
      pulse(ch, bunch_first_start(2 + ch), tots[ch]);
      pulse(ch, last_stop[ch] + 1, 3);
      pulse(ch, last_stop[ch] + 1, TP_TOT_MAX);
      pulse(ch, last_stop[ch] + 2, 1);
    end
    settle(TP_FINAL_AGE + 2);

    // High across a soft reset, then one pulse right after the fall
    for (int ch = 8; ch < 16; ch++) pulse(ch, edge_count + 4, 60 + 40 * (ch - 8));
    wait_edges(12);
    soft_reset(8);
    across_reset++;
    for (int ch = 8; ch < 16; ch++) pulse(ch, last_stop[ch] + 1 + (ch % 2), 5 + ch);
    settle(TP_FINAL_AGE + 2);

    // High across i_rst_n
    for (int ch = 16; ch < 24; ch++) pulse(ch, edge_count + 4, 300 + ch);
    wait_edges(12);
    hard_reset(10);
    across_reset++;
    for (int ch = 16; ch < 24; ch++) pulse(ch, last_stop[ch] + 1, 250 + ch);
    settle(TP_FINAL_AGE + 2);
  endtask

  task automatic test_offsets();
    $display("offsets at, above and below the TOT");
    for (int ch = 0; ch < channel_count; ch++) begin
      set_channel(ch, (ch * 37) % 256, ch / TP_CHANNELS_PER_CELL, 1'b1);
    end
    set_channel(0, 255, 0, 1'b1);
    set_channel(1, 254, 0, 1'b1);
    settle(2);
    for (int round = 0; round < 6; round++) begin
      longint start = bunch_first_start(2);
      for (int ch = 0; ch < channel_count; ch++) begin
        int offset = int'(model.table_channel[ch].offset);
        int tot;
        case (round)
          0: tot = offset;
          1: tot = offset + 1;
          2: tot = offset - 1;
          3: tot = offset + 2;
          default: tot = $urandom_range(TP_TOT_MAX, 1);
        endcase
        if (tot < 1) tot = 1;
        if (tot > 300) tot = 300;
        if (channel_free(ch, start + ch % 9)) pulse(ch, start + ch % 9, tot);
      end
      settle(1);
    end
    settle(TP_FINAL_AGE + 2);
  endtask

  task automatic test_enable_mask();
    $display("TP_EN bits and mask bits");
    for (int ch = 0; ch < channel_count; ch++) begin
      set_channel(ch, 0, ch / TP_CHANNELS_PER_CELL, ch % 3 != 1);
    end
    settle(2);
    for (int round = 0; round < 40; round++) begin
      longint start = bunch_first_start(2);
      if (round % 4 == 0) mask = {$urandom, $urandom};
      if (round == 20) begin
        for (int ch = 0; ch < channel_count; ch++) begin
          set_channel(ch, 0, ch / TP_CHANNELS_PER_CELL, ch % 3 != 2);
        end
      end
      for (int ch = 0; ch < channel_count; ch++) begin
        if ($urandom_range(99) < 60 && channel_free(ch, start)) begin
          pulse(ch, start + longint'($urandom_range(8)), $urandom_range(20, 1));
        end
      end
      // Toggle mask bits of idle channels between pulses
      wait_edges(5);
      for (int ch = 0; ch < channel_count; ch++) begin
        if ($urandom_range(99) < 10 && last_stop[ch] + 12 < edge_count) mask[ch] ^= 1'b1;
      end
      wait_step(1);
    end
    mask = '0;
    settle(TP_FINAL_AGE + 2);
  endtask

  // Every channel in one cell, bursts of closures from all of them
  task automatic test_one_cell();
    $display("every channel mapped to one cell, bursts of 64 closures");
    for (int cell_number = 0; cell_number < cell_count; cell_number++) begin
      longint start;
      map_all(cell_number);
      start = bunch_first_start(2);
      for (int ch = 0; ch < channel_count; ch++) pulse(ch, start, 1 + (ch * 7) % 40);
      settle(1);
      start = bunch_last_start(2);
      for (int ch = 0; ch < channel_count; ch++) pulse(ch, start, TP_TOT_MAX + (ch % 3));
      settle(TP_FINAL_AGE + 2);
    end
    map_default();
  endtask

  // Back-to-back pulses until closures are lost
  task automatic test_lost();
    longint start;
    $display("back-to-back pulses of one channel until closures are lost");

    // One busy channel in an idle cell never loses
    start = bunch_first_start(2);
    for (int k = 0; k < 40; k++) pulse(5, k == 0 ? start : last_stop[5] + 1, 1);
    settle(TP_FINAL_AGE + 2);

    // Its cell busy with every other channel
    for (int round = 0; round < 6; round++) begin
      start = bunch_first_start(2) + longint'(round);
      for (int ch = 0; ch < TP_CHANNELS_PER_CELL; ch++) begin
        if (ch != 5) pulse(ch, start, 2 + round);
      end
      for (int k = 0; k < 12 + round; k++) pulse(5, k == 0 ? start : last_stop[5] + 1, 1);
      settle(3);
    end
    settle(TP_FINAL_AGE + 2);

    // Closures of energy 0 take no queue entry
    set_channel(5, 1, 0, 1'b1);
    settle(2);
    for (int round = 0; round < 3; round++) begin
      start = bunch_first_start(2) + longint'(round);
      for (int ch = 0; ch < TP_CHANNELS_PER_CELL; ch++) begin
        if (ch != 5) pulse(ch, start, 3);
      end
      for (int k = 0; k < 16; k++) pulse(5, k == 0 ? start : last_stop[5] + 1, 1);
      settle(3);
    end
    settle(TP_FINAL_AGE + 2);

    // Every channel in one cell, several channels closing fast
    map_all(2);
    for (int round = 0; round < 4; round++) begin
      start = bunch_first_start(2);
      for (int ch = 0; ch < channel_count; ch++) begin
        pulse(ch, start + longint'(ch % 3), 1 + ch % 5);
        if (ch % 8 == round) begin
          for (int k = 0; k < 20; k++) pulse(ch, last_stop[ch] + 1, 1 + (k % 2));
        end
      end
      settle(3);
    end
    settle(TP_FINAL_AGE + 2);
    map_default();
  endtask

  // Every channel closing at every other edge into one cell, until the pending
  // lost count saturates
  task automatic test_lost_flood();
    longint start;
    $display("lost closures past the limit of the pending count");
    map_all(3);
    start = bunch_first_start(2);
    for (int ch = 0; ch < channel_count; ch++) begin
      pulse(ch, start + longint'(ch % 2), 1);
      while (last_stop[ch] < start + 2600) pulse(ch, last_stop[ch] + 1, 1);
    end
    settle(TP_FINAL_AGE + 2);
    map_default();
  endtask

  task automatic test_sum_saturate();
    $display("sums at and above 16,383");
    map_all(1);

    // The code of 16,383 is also that of 16,382, so the threshold tells them apart
    set_threshold(1, TP_SUM_MAX);
    settle(2);

    // One below the largest sum, exactly it, one above it, far above it. A
    // short pulse ahead of the long one keeps both in one bunch.
    for (int round = 0; round < 4; round++) begin
      for (int ch = 0; ch < channel_count; ch++) begin
        longint start = bunch_first_start(2);
        int short_tot = (ch < 21) ? 3 : 0;
        if (round == 0 && ch == 20) short_tot = 2;
        if (round == 2 && ch == 21) short_tot = 1;
        if (round == 3) short_tot = 6;
        if (short_tot > 0) begin
          pulse(ch, start, short_tot);
          pulse(ch, last_stop[ch] + 1, TP_TOT_MAX);
        end else begin
          pulse(ch, start + 2, TP_TOT_MAX);
        end
      end
      settle(TP_FINAL_AGE + 2);
    end
    set_threshold(1, 0);
    map_default();
  endtask

  task automatic test_thresholds();
    int channels[$];
    int values[4][$];
    int limits[4] = '{100, 1, 4000, 0};
    $display("cell thresholds");
    for (int cell_number = 0; cell_number < cell_count; cell_number++)
      set_threshold(cell_number, limits[cell_number]);
    settle(2);
    for (int cell_number = 0; cell_number < cell_count; cell_number++) begin
      values[cell_number] = '{
          limits[cell_number] - 1,
          limits[cell_number],
          limits[cell_number] + 1,
          0,
          7,
          255
      };
    end
    values[2] = '{3999, 4000, 4001, 4080, 1, 0};
    for (int round = 0; round < 6; round++) begin
      for (int cell_number = 0; cell_number < cell_count; cell_number++) begin
        cell_channels(cell_number, channels);
        if (values[cell_number][round] > 0) place_sum(channels, values[cell_number][round], 2);
      end
      settle(1);
    end
    settle(TP_FINAL_AGE + 2);

    // New thresholds in force from the next bunch
    for (int cell_number = 0; cell_number < cell_count; cell_number++)
      set_threshold(cell_number, 16383 - cell_number);
    settle(2);
    for (int cell_number = 0; cell_number < cell_count; cell_number++) begin
      cell_channels(cell_number, channels);
      place_sum(channels, 4000 + cell_number, 2);
    end
    settle(TP_FINAL_AGE + 2);
    for (int cell_number = 0; cell_number < cell_count; cell_number++)
      set_threshold(cell_number, 0);
    settle(2);
  endtask

  task automatic test_compress();
    int channels [$];
    int low_sums [$];
    int high_sums[$];
    $display("compression: every exponent and the table's boundary values");
    low_sums = '{
        0,
        7,
        8,
        15,
        16,
        17,
        31,
        32,
        1023,
        1024,
        1,
        2,
        63,
        64,
        127,
        128,
        255,
        256,
        511,
        512,
        2047,
        2048,
        3,
        4080
    };
    for (int p = 3; p <= 11; p++) begin
      low_sums.push_back((1 << p) + $urandom_range((1 << p) - 1));
    end
    while (low_sums.size() % 4 != 0) low_sums.push_back($urandom_range(4080));
    for (int round = 0; round < low_sums.size() / 4; round++) begin
      for (int cell_number = 0; cell_number < cell_count; cell_number++) begin
        cell_channels(cell_number, channels);
        place_sum(channels, low_sums[4*round+cell_number], 2);
      end
      settle(1);
    end
    settle(TP_FINAL_AGE + 2);

    // The large sums need every channel in one cell
    map_all(0);
    channels.delete();
    for (int ch = 0; ch < channel_count; ch++) channels.push_back(ch);
    high_sums = '{
        4095,
        4096,
        8191,
        8192,
        12345,
        16320,
        4097 + $urandom_range(4000),
        8193 + $urandom_range(8000)
    };
    foreach (high_sums[k]) begin
      place_sum(channels, high_sums[k], 2);
      settle(1);
    end
    settle(TP_FINAL_AGE + 2);
    map_default();
  endtask

  task automatic test_settings();
    ind_rsp_t answer;
    logic [63:0] written[TP_IND_COUNT];
    int bad[6] = '{68, 69, 100, 127, 2048, 4095};
    $display("settings: defaults, read back, bits above the fields, ERROR answers");
    for (int index = 0; index < TP_IND_COUNT; index++) access (1'b0, index, '0, answer);
    for (int index = 0; index < TP_IND_COUNT; index++) begin
      written[index] = {$urandom, $urandom};
      access (1'b1, index, written[index], answer);
    end
    for (int index = TP_IND_COUNT - 1; index >= 0; index--) access (1'b0, index, '0, answer);
    foreach (bad[k]) begin
      access (1'b1, bad[k], {$urandom, $urandom}, answer);
      access (1'b0, bad[k], '0, answer);
    end
    for (int index = 0; index < TP_IND_COUNT; index++) access (1'b0, index, '0, answer);

    // Traffic under the random settings, then the defaults after i_rst_n
    settle(2);
    random_traffic(60, 30, 2, 0);
    settle(TP_FINAL_AGE + 2);
    hard_reset(6);
    for (int index = 0; index < TP_IND_COUNT; index++) access (1'b0, index, '0, answer);
    random_traffic(60, 30, 2, 0);
    settle(TP_FINAL_AGE + 2);
    settings_in_traffic();
  endtask

  // Writes that land while closures and finalizations go on at every edge, so
  // that the first edge using a new setting shows in the sums
  task automatic settings_in_traffic();
    longint start = edge_count + 20;
    longint wait_until;
    $display("  writes in traffic");
    pulse(0, start, 1);
    while (last_stop[0] < start + 1500) pulse(0, last_stop[0] + 1, 1);
    for (int ch = 16; ch < 48; ch += 3) begin
      pulse(ch, start + longint'(ch % 5), 2);
      while (last_stop[ch] < start + 1500) pulse(ch, last_stop[ch] + 1, $urandom_range(9, 1));
    end
    wait_until = start + 1400;
    while (edge_count < wait_until) begin
      case ($urandom_range(
          3
      ))
        0: set_channel(0, $urandom_range(1) * TP_TOT_MAX, 0, 1'b1);
        1: set_threshold(1, $urandom_range(1) * TP_SUM_MAX);
        2: set_channel(17, 0, 1, 1'($urandom_range(1)));
        default: set_channel(33, 0, 2 + $urandom_range(1), 1'b1);
      endcase
      wait_edges($urandom_range(12));
    end
    settle(TP_FINAL_AGE + 2);
  endtask

  // Core soft resets in traffic, an access and a pulse in the first cycle after each
  task automatic test_sreset();
    ind_rsp_t answer;
    $display("core soft resets in traffic");
    random_settings(4, 5, 0);
    settle(2);
    for (int round = 0; round < 8; round++) begin
      int length = (round % 3 == 0) ? 1 : $urandom_range(40, 2);
      random_traffic(30 + $urandom_range(60), 35, 4, 10);
      for (int ch = 0; ch < 4; ch++) begin
        if (channel_free(ch, edge_count + 1)) begin
          pulse(ch, edge_count + 1, 40 + length);
          across_reset++;
        end
      end

      // Lose closures just ahead of every other reset, so that the pending
      // lost count still drains when the reset starts
      if (round % 2 == 1) begin
        for (int ch = 16; ch < 32; ch++) begin
          longint start = edge_count + 1;
          if (last_stop[ch] + 1 > start) start = last_stop[ch] + 1;
          for (int k = 0; k < 12; k++) pulse(ch, k == 0 ? start : last_stop[ch] + 1, 1);
        end
      end
      wait_edges(round % 2 == 1 ? 16 : 4);

      // Make one of them i_rst_n, which also restores the settings
      $display("  %s %0d: %0d edges at bunch %0d", round == 5 ? "i_rst_n" : "soft reset", round,
               length, ts);
      rst_n = 1'b0;
      hard_rst_n = (round != 5);
      wait_edges(length);
      release_resets();
      if (round == 5) hard_resets++;
      else soft_resets++;

      // First cycle after the reset: a pulse rises and an access is sampled
      for (int ch = 4; ch < 8; ch++) begin
        if (channel_free(ch, edge_count + 1)) begin
          pulse(ch, edge_count + 1, 3 + ch);
          first_cycle_pulses++;
        end
      end
      if (round % 2 == 0) begin
        access (1'b0, $urandom_range(TP_IND_COUNT - 1), '0, answer, 1'b1);
      end else begin
        access (1'b1, TP_IND_THR_BASE + round % 4, 64'($urandom_range(30)), answer, 1'b1);
      end
    end

    // A write still waiting for its step is dropped by the reset, with no answer
    for (int round = 0; round < 3; round++) begin
      int index = TP_IND_THR_BASE + round;
      wait_step(0);
      wait_edges(1);
      request = '{
          write: 1'b1,
          target: IND_TP_SETTINGS,
          index: 12'(index),
          data: 64'(100 + round)
      };
      request_pending = 1'b1;
      wait_edges(2 + round);
      rst_n = 1'b0;
      wait_edges(3);
      rst_n = 1'b1;
      soft_resets++;
      dropped_writes++;
      wait_edges(20);
      access (1'b0, index, '0, answer);
    end
    random_traffic(60, 35, 4, 10);
    settle(TP_FINAL_AGE + 2);
  endtask

  // ---------------------------------------------------------------------------
  // Main

  task automatic require(string what, int count);
    $display("  cover %s: %0d", what, count);
    if (count == 0) begin
      $error("cover point '%s' never reached", what);
      errors++;
    end
  endtask

  initial begin
    int bunches;
    errors = 0;
    pulses_sent = 0;
    accesses = 0;
    access_errors = 0;
    first_cycle_accesses = 0;
    first_cycle_pulses = 0;
    dropped_writes = 0;
    lost_in_reset = 0;
    writes_checked = 0;
    error_entries = 0;
    lost_pulses = 0;
    soft_resets = 0;
    hard_resets = 0;
    across_reset = 0;
    request_pending = 1'b0;
    request_answered = 1'b0;
    release_edge = -1;
    foreach (last_stop[ch]) last_stop[ch] = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("ratio=%f", ratio)) ratio = 9.6;
    if (!$value$plusargs("bunches=%d", bunches)) bunches = 1200;
    model = new(LATENCY);
    bunch_time = 20.0 + real'($urandom_range(9));
    rst_n = 1'b0;
    hard_rst_n = 1'b0;
    disc = '0;
    ts = ts_t'($urandom);
    mask = '0;
    mreq_valid = 1'b0;
    mreq_data = '0;
    scan_index = '0;
    scan_index_q = '0;
    scan_follow_index = 0;
    scan_follow_until = 0;
    scan_checks = 0;
    scan_checks_at_write = 0;
    table_writes = 0;
    $display("tb_tp: test %s, %0d channels, %0d cells, ratio %0.2f", test_name, TP_CH, TP_CELLS,
             ratio);

    // Start with some channels high across i_rst_n
    if (test_name == "saturate") begin
      for (int ch = 24; ch < 28; ch++) pulse(ch, 2, 200 + ch);
    end
    wait_edges(10);
    release_resets();
    wait_edges(2);
    if (test_name == "saturate") begin
      across_reset++;
      for (int ch = 24; ch < 28; ch++) pulse(ch, last_stop[ch] + 1, 20 + ch);
    end

    case (test_name)
      "random": test_random(bunches);
      "saturate": test_saturate();
      "offsets": test_offsets();
      "enable_mask": test_enable_mask();
      "one_cell": test_one_cell();
      "lost": test_lost();
      "lost_flood": test_lost_flood();
      "sum_saturate": test_sum_saturate();
      "thresholds": test_thresholds();
      "compress": test_compress();
      "settings": test_settings();
      "sreset": test_sreset();
      default: begin
        $display("FAIL: unknown test %s", test_name);
        $fatal(1, "tb_tp: unknown test");
      end
    endcase

    // Let the pending lost count drain
    repeat (100_000) begin
      if (model.lost_pending == 0 && model.loss_list.size() == 0) break;
      wait_edges(1);
    end
    wait_edges(4);

    $display("%0d pulses, %0d closures, %0d kept, %0d lost, %0d entries checked, %0d accesses",
             pulses_sent, model.closures, model.kept, model.losses, writes_checked, accesses);
    $display("%0d settings scans checked, %0d of them at a write, %0d settings writes", scan_checks,
             scan_checks_at_write, table_writes);
    $display("least gap from the last add of a bunch to the step that finalizes it: %0d edges",
             model.least_margin);
    if (model.writes.size() != 0 && model.writes[0].cycle < edge_count) begin
      $error("expected writes still pending at the end");
      errors++;
    end
    if (lost_pulses != model.losses - model.lost_dropped) begin
      $error("%0d o_cnt_lost pulses for %0d lost closures, %0d of them beyond the pending limit",
             lost_pulses, model.losses, model.lost_dropped);
      errors++;
    end
    require("closures kept", model.kept);
    require("entries written", writes_checked);
    case (test_name)
      "random": begin
        require("lost closures", model.losses);
        require("closures dropped at energy 0", model.dropped_zero);
        require("closures dropped by TP_EN", model.dropped_disabled);
        require("closures dropped by the mask", model.dropped_masked);
      end
      "saturate": begin
        require("saturated TOT", model.saturated_tot);
        require("pulses high across a reset", across_reset);
      end
      "offsets": require("closures dropped at energy 0", model.dropped_zero);
      "enable_mask": begin
        require("closures dropped by TP_EN", model.dropped_disabled);
        require("closures dropped by the mask", model.dropped_masked);
      end
      "one_cell": require("round-robin waits of 63 edges", model.long_waits);
      "lost": begin
        require("lost closures", model.losses);
        require("entries with the error bit", error_entries);
      end
      "lost_flood": require("pending lost count saturated", model.lost_saturated);
      "sum_saturate": require("saturated sums", model.saturated_sums);
      "thresholds": require("sums zeroed by a threshold", model.threshold_zeroed);
      "compress": begin
        for (int e = 0; e <= 11; e++) require($sformatf("exponent %0d", e), model.exponent_seen[e]);
      end
      "settings": begin
        require("ERROR answers", access_errors);
        require("settings writes with o_table_write", table_writes);
        require("settings scans at a write", scan_checks_at_write);
      end
      "sreset": begin
        require("core soft resets", soft_resets);
        require("suppressed entries", model.suppressed);
        require("accesses in the first cycle after a reset", first_cycle_accesses);
        require("pulses in the first cycle after a reset", first_cycle_pulses);
        require("writes dropped by a soft reset", dropped_writes);
        require("i_rst_n in traffic", hard_resets);
        require("o_cnt_lost in a core soft reset", lost_in_reset);
        require("settings writes with o_table_write", table_writes);
      end
      default: ;
    endcase
    if (errors == 0) begin
      $display("PASS: tb_tp %s", test_name);
    end else begin
      $display("FAIL: tb_tp %s, %0d errors", test_name, errors);
      $error("tb_tp failed");
    end
    $finish;
  end

endmodule
