// Event builder testbench

`timescale 1ps / 1ps

module tb_evb #(
    parameter gr_pkg::build_e BUILD = gr_pkg::BUILD_CONT,
    parameter int CHANNELS = 64,
    parameter int COLUMNS = 32
);
  import gr_pkg::*;

  localparam int PERIOD = 2604;
  localparam int DEPTH = DERAND_DEPTH;
  localparam int FIFO_DEPTH = UPLINK_FIFO_DEPTH;

  // Core cycles before a FIFO word is seen in the bunch domain, and the
  // bunch period in tenths of a core cycle
  localparam int VISIBLE_DELAY = 29;
  localparam int BX_TENTHS = 96;

  // Words the derandomizer may hold that the testbench has not yet counted:
  // two queued entries, the reader's buffer and its reads in flight
  localparam int FILL_SLACK = 12;

  // Words an event reserves at once: two headers and the end of event
  localparam int EVENT_RESERVE = 3;

  // Stream entry with what the model needs to know about it
  typedef struct {
    core_ent_t entry;
    int event_index;
    bit last;
    int reserve;
    bit has_ret;
    ret_t ret;
    bit is_config;
    wcnt_t high_water;
  } stim_t;

  typedef struct {
    upw_t word;
    int   event_index;
  } expect_t;

  // DUT ports
  logic clk;
  logic rst_n;
  logic c_valid;
  logic c_ready;
  core_ent_t c_data;
  logic abort;
  logic room;
  logic r_valid;
  logic r_ready;
  ret_t r_data;
  logic u_valid;
  logic u_ready;
  upw_t u_data;
  logic derand_hw;
  logic evt_built;
  logic evt_truncated;

  gr_evb #(
      .BUILD   (BUILD),
      .CHANNELS(CHANNELS),
      .COLUMNS (COLUMNS)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_c_valid      (c_valid),
      .o_c_ready      (c_ready),
      .i_c_data       (c_data),
      .i_abort        (abort),
      .i_drop         (1'b0),
      .o_room         (room),
      .o_r_valid      (r_valid),
      .i_r_ready      (r_ready),
      .o_r_data       (r_data),
      .o_u_valid      (u_valid),
      .i_u_ready      (u_ready),
      .o_u_data       (u_data),
      .o_derand_hw    (derand_hw),
      .o_evt_built    (evt_built),
      .o_evt_truncated(evt_truncated)
  );

  // Core clock
  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // Settings

  int events_target;
  int valid_percent;
  int uready_percent;
  int rready_percent;
  bit trunc_mode;
  bit empty_mode;
  bit abort_mode;
  bit fill_mode;
  bit rate_mode;
  bit fine_mode;
  int max_cycles;

  // ---------------------------------------------------------------------------
  // Model state

  stim_t stim_q[$];
  expect_t expect_q[$];
  ret_t ret_q[$];
  int complete_at[int];

  wcnt_t model_limit;
  wcnt_t model_high_water;
  res_t model_res;
  time_src_e model_time_src;
  gain_mode_e model_gain_mode;
  evnum_t model_evnum;
  int events_made;

  int cycle;
  int errors;
  int tb_level;
  int level_history[4];
  wcnt_t applied_high_water;

  // Statistics
  int frames_received;
  int frames_truncated;
  int frames_empty;
  int columns_dropped;
  int max_wcount;
  int built_count;
  int truncated_count;
  int events_completed;
  int events_truncated_model;
  int aborts_done;
  int ready_stalls;
  int dry_checks;
  int high_water_seen;
  int room_low_seen;
  int events_fine;
  int events_no_stamp;
  int columns_by_mode[4];
  int gains_from_entry;

  function automatic void fail(string message);
    errors++;
    $error("tb_evb: cycle %0d: %s", cycle, message);
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus and expected frames, from the specification

  function automatic void add_entry(core_tag_e tag, logic [PAYLOAD_W-1:0] payload, int event_index,
                                    bit last, int reserve, bit has_ret, ret_t ret);
    stim_t stim;
    stim.entry.tag = tag;
    stim.entry.payload = payload;
    stim.event_index = event_index;
    stim.last = last;
    stim.reserve = reserve;
    stim.has_ret = has_ret;
    stim.ret = ret;
    stim.is_config = tag == CORE_CONFIG;
    stim.high_water = model_high_water;
    stim_q.push_back(stim);
  endfunction

  function automatic void add_config();
    core_cfg_t   cfg;
    ent_config_t entry;
    cfg = core_cfg_t'(CORE_CFG_W'({$urandom, $urandom, $urandom, $urandom}));
    if (trunc_mode && chance(70)) cfg.trunc_limit = wcnt_t'($urandom_range(100, 4));
    else if (chance(20)) cfg.trunc_limit = wcnt_t'($urandom_range(511, 4));
    else cfg.trunc_limit = wcnt_t'(511);
    cfg.derand_high_water = fill_mode ? wcnt_t'($urandom_range(500, 100)) : wcnt_t'($urandom);
    cfg.res_code = res_t'(chance(90) ? $urandom_range(4) : $urandom_range(7, 5));
    if (!fine_mode) cfg.time_src = TIME_SRC_WILK;
    model_limit = cfg.trunc_limit;
    model_high_water = cfg.derand_high_water;
    model_res = cfg.res_code;
    model_time_src = cfg.time_src;
    model_gain_mode = cfg.gain_mode;
    if (model_res > res_t'(RES_MAX - RES_MIN)) model_res = res_t'(RES_MAX - RES_MIN);
    entry = '{pad: '0, cfg: cfg};
    add_entry(CORE_CONFIG, PAYLOAD_W'(entry), -1, 1'b0, 0, 1'b0, '0);
  endfunction

  function automatic void add_expect(word_t word, bit sof, bit eof, int event_index);
    expect_t item;
    item.word = '{sof: sof, eof: eof, data: word};
    item.event_index = event_index;
    expect_q.push_back(item);
  endfunction

  function automatic void add_event();
    ent_event_t event_entry;
    int ncol;
    int payload_limit;
    int payload;
    int hits;
    bit truncated;
    flags_t flags;
    word_t body[$];
    int event_index;
    header0_t header0;
    header1_t header1;
    eoe_word_t eoe;
    logic [FLAGS_W-1:0] flags_bits;

    event_index = events_made++;

    // Choose the column count
    if (empty_mode && chance(70)) ncol = 0;
    else if (chance(15)) ncol = 0;
    else ncol = $urandom_range(MAX_MATCH, 1);

    if (chance(10)) model_evnum += evnum_t'($urandom_range(5, 1));
    flags_bits = '0;
    for (int bit_index = 0; bit_index < FLAGS_W; bit_index++) flags_bits[bit_index] = chance(6);
    event_entry = '0;
    event_entry.ncol = ncol_t'(ncol);
    event_entry.evnum = model_evnum;
    event_entry.bcid = bcid_t'($urandom);
    event_entry.flags = flags_t'(flags_bits);
    model_evnum++;
    add_entry(CORE_EVENT, PAYLOAD_W'(event_entry), event_index, ncol == 0, EVENT_RESERVE, 1'b0, '0);

    // Build the payload, dropping words past TRUNC_LIMIT - 4
    payload_limit = (int'(model_limit) > 4) ? int'(model_limit) - 4 : 0;
    payload = 0;
    hits = 0;
    truncated = 1'b0;
    flags = event_entry.flags;
    flags.no_stamp = 1'b0;
    for (int column = 0; column < ncol; column++) begin
      ent_column_t column_entry;
      column_word_t column_word;
      int column_slot;
      bit keep_column;
      int kept;
      int channels;
      chmask_t chosen;
      logic [PAYLOAD_W-1:0] end_payload;
      ret_t ret;

      column_entry.col = col_t'($urandom_range(COLUMNS - 1));
      column_entry.bcid = bcid_t'($urandom);
      column_entry.wrap = wrap_t'($urandom);
      column_entry.offset = offset_t'($urandom);
      column_entry.last = column == ncol - 1;
      column_entry.hit = chmask_t'({$urandom, $urandom});
      column_entry.gain = chmask_t'({$urandom, $urandom});
      keep_column = payload < payload_limit;
      add_entry(CORE_COLUMN, PAYLOAD_W'(column_entry), event_index, 1'b0, keep_column ? 1 : 0, 1'b0,
                '0);
      column_slot = body.size();
      if (keep_column) begin
        payload++;
        body.push_back('0);
      end else begin
        truncated = 1'b1;
        columns_dropped++;
      end

      // Channels kept by gr_ped, in channel order
      case ($urandom_range(
          5
      ))
        0: channels = 0;
        1: channels = CHANNELS;
        2: channels = $urandom_range(CHANNELS);
        default: channels = $urandom_range(6);
      endcase
      chosen = '0;
      for (int count = 0; count < channels; count++) begin
        int pick;
        do pick = $urandom_range(CHANNELS - 1); while (chosen[pick] && count < CHANNELS);
        chosen[pick] = 1'b1;
      end
      kept = 0;
      for (int channel = 0; channel < CHANNELS; channel++) begin
        core_channel_t entry;
        bit keep;
        if (!chosen[channel]) continue;
        // Draw the drained gain apart from the COLUMN entry's bit, which the frame never carries
        entry.ch = ch_t'(channel);
        entry.hit = column_entry.hit[channel];
        entry.gain = 1'($urandom);
        entry.other_code = code_t'($urandom);
        gains_from_entry += int'(entry.gain != column_entry.gain[channel]);
        entry.charge = code_t'($urandom);
        entry.time_code = code_t'($urandom);
        entry.timeout = $urandom_range(99) == 0;
        entry.stuck = $urandom_range(99) == 0;
        entry.ped_stale = $urandom_range(99) == 0;
        flags.conv_timeout |= entry.timeout;
        flags.conv_stuck |= entry.stuck;
        flags.ped_stale |= entry.ped_stale;
        keep = keep_column && payload < payload_limit;
        if (keep) begin
          channel_word_t word;
          word = '{
              ch: entry.ch,
              hit: entry.hit,
              gain: entry.gain,
              charge: entry.charge,
              time_code: entry.time_code
          };
          body.push_back(word_t'(word));
          payload++;
          kept++;
          hits += entry.hit;
        end else begin
          truncated = 1'b1;
        end
        add_entry(CORE_CHANNEL, PAYLOAD_W'(entry), event_index, 1'b0, keep ? 1 : 0, 1'b0, '0);
      end

      // Column end, with the column flags gr_wilk and gr_ped add
      end_payload = '0;
      end_payload[COL_W-1:0] = column_entry.col;
      end_payload[COL_W] = $urandom_range(49) == 0;
      end_payload[COL_W+1] = $urandom_range(49) == 0;
      end_payload[COL_W+2] = $urandom_range(49) == 0;
      flags.conv_timeout |= end_payload[COL_W];
      flags.conv_stuck |= end_payload[COL_W+1];
      flags.ped_stale |= end_payload[COL_W+2];
      if (model_time_src == TIME_SRC_FINE) begin
        end_payload[COL_END_NO_STAMP] = $urandom_range(9) == 0;
        flags.no_stamp |= end_payload[COL_END_NO_STAMP];
      end
      ret = '{kind: RET_COLUMN, col: column_entry.col};
      add_entry(CORE_COL_END, end_payload, event_index, column == ncol - 1, 0, 1'b1, ret);
      if (keep_column) begin
        columns_by_mode[int'(model_gain_mode)]++;
        column_word = '{
            marker: COLUMN_MARKER,
            gain_mode: model_gain_mode,
            reserved_hi: '0,
            col: column_entry.col,
            reserved_mid: '0,
            offset: column_entry.offset,
            reserved_lo: 1'b0,
            kept: 7'(kept)
        };
        body[column_slot] = word_t'(column_word);
      end
    end

    // Headers and end of event around the payload
    flags.truncated |= truncated;
    header0 = '{
        marker: HEADER_MARKER,
        time_src: model_time_src,
        res_code: res_t'(model_res),
        evnum: event_entry.evnum
    };
    header1 = '{bcid: event_entry.bcid, flags: flags, wcount: wcnt_t'(payload + 4)};
    eoe = '{
        marker: EOE_MARKER,
        hit_count: HITCNT_W'(hits),
        truncated: flags.truncated,
        conv_error: flags.conv_timeout || flags.conv_stuck,
        data_lost: flags.data_lost,
        evnum: event_entry.evnum[EOE_EVNUM_W-1:0]
    };
    add_expect(word_t'(header0), 1'b1, 1'b0, event_index);
    add_expect(word_t'(header1), 1'b0, 1'b0, event_index);
    foreach (body[index]) add_expect(body[index], 1'b0, 1'b0, event_index);
    add_expect(word_t'(eoe), 1'b0, 1'b1, event_index);
    if (payload + 4 > max_wcount) max_wcount = payload + 4;
    if (flags.truncated) events_truncated_model++;
    if (model_time_src == TIME_SRC_FINE) events_fine++;
    if (flags.no_stamp) events_no_stamp++;
  endfunction

  // ---------------------------------------------------------------------------
  // Uplink FIFO model, drained at the bunch rate in the rate run

  upw_t fifo_data[$];
  int fifo_time[$];
  int bx_phase;
  bit consumer_in_frame;
  int consumer_skip;

  function automatic int fifo_visible();
    int count;
    count = 0;
    foreach (fifo_time[index]) begin
      if (cycle - fifo_time[index] >= VISIBLE_DELAY) count++;
    end
    return count;
  endfunction

  // Take one bunch-clock word as gr_uplink would
  function automatic void consume_bx();
    if (consumer_skip > 0) begin
      consumer_skip--;
      return;
    end
    if (!consumer_in_frame) begin
      if (fifo_visible() >= 3) begin
        if (!fifo_data[0].sof) fail("uplink FIFO head is not a start of frame");
        consumer_in_frame = 1'b1;
        void'(fifo_data.pop_front());
        void'(fifo_time.pop_front());
      end
    end else if (fifo_visible() == 0) begin
      fail("uplink FIFO ran dry inside a frame");
    end else begin
      upw_t word;
      word = fifo_data.pop_front();
      void'(fifo_time.pop_front());
      dry_checks++;
      if (word.eof) begin
        consumer_in_frame = 1'b0;
        consumer_skip = 2;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Checks of the DUT outputs

  function automatic void take_uplink(upw_t word);
    expect_t item;
    if (expect_q.size() == 0) begin
      fail($sformatf("unexpected uplink word %09h", word));
      return;
    end
    item = expect_q.pop_front();
    if (word !== item.word) begin
      fail($sformatf("event %0d: uplink word %09h, expected %09h", item.event_index, word, item.word
           ));
    end
    if (word.sof) begin
      if (!complete_at.exists(item.event_index)) begin
        fail($sformatf("event %0d left before its last entry was taken", item.event_index));
      end else if (complete_at[item.event_index] >= cycle) begin
        fail($sformatf("event %0d left in the cycle its last entry was taken", item.event_index));
      end
    end
    if (item.word.sof && expect_q.size() > 0) begin
      header1_t header1;
      header1 = header1_t'(expect_q[0].word.data);
      if (header1.flags.truncated) frames_truncated++;
      if (header1.wcount == wcnt_t'(4)) frames_empty++;
    end
    if (word.eof) begin
      frames_received++;
      complete_at.delete(item.event_index);
      if (frames_received % 200 == 0) begin
        $display("tb_evb: %0d frames checked, %0d truncated, longest %0d words", frames_received,
                 frames_truncated, max_wcount);
      end
    end
    if (rate_mode) begin
      fifo_data.push_back(word);
      fifo_time.push_back(cycle);
    end
  endfunction

  function automatic void take_return(ret_t ret);
    ret_t expected;
    if (ret_q.size() == 0) begin
      fail($sformatf("unexpected return entry kind %0d column %0d", ret.kind, ret.col));
      return;
    end
    expected = ret_q.pop_front();
    if (ret !== expected) begin
      fail($sformatf(
           "return entry kind %0d column %0d, expected kind %0d column %0d",
           ret.kind,
           ret.col,
           expected.kind,
           expected.col
           ));
    end
  endfunction

  // Compare the fill flags with the words the testbench has counted
  function automatic void check_levels();
    int low;
    int high;
    low  = level_history[0];
    high = level_history[0];
    foreach (level_history[index]) begin
      if (level_history[index] < low) low = level_history[index];
      if (level_history[index] > high) high = level_history[index];
    end
    if (derand_hw && high < int'(applied_high_water)) begin
      fail($sformatf("o_derand_hw with at most %0d words, mark %0d", high, applied_high_water));
    end
    if (!derand_hw && low - FILL_SLACK >= int'(applied_high_water)) begin
      fail($sformatf(
           "no o_derand_hw with at least %0d words, mark %0d", low - FILL_SLACK, applied_high_water
           ));
    end
    if (room && DEPTH - (low - FILL_SLACK) < CHANNELS + 2) begin
      fail($sformatf("o_room with at most %0d free words", DEPTH - (low - FILL_SLACK)));
    end
    if (!room && high == 0) fail("no o_room with an empty derandomizer");
    if (derand_hw) high_water_seen++;
    if (!room) room_low_seen++;
  endfunction

  // ---------------------------------------------------------------------------
  // Main loop: check and drive on the falling edge

  bit   accept_pending;
  bit   uplink_pending;
  upw_t uplink_word;
  bit   return_pending;
  ret_t return_word;
  int   abort_left;
  int   next_abort;
  bit   flush_pending;
  bit   fill_blocked;
  int   fill_switch_at;
  int   stall_run;
  bit   config_needed;
  int   settle;

  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;

      // Transfers at the rising edge
      if (accept_pending) begin
        stim_t stim;
        stim = stim_q.pop_front();
        tb_level += stim.reserve;
        if (stim.is_config) begin
          applied_high_water = stim.high_water;
          settle = 16;
        end
        if (stim.last) begin
          complete_at[stim.event_index] = cycle;
          events_completed++;
        end
        if (stim.has_ret) ret_q.push_back(stim.ret);
      end
      if (uplink_pending) begin
        take_uplink(uplink_word);
        tb_level--;
      end
      if (return_pending) take_return(return_word);
      if (evt_built) built_count++;
      if (evt_truncated) truncated_count++;

      // Drop everything once the DUT has seen the abort
      if (flush_pending) begin
        flush_pending = 1'b0;
        stim_q.delete();
        expect_q.delete();
        ret_q.delete();
        complete_at.delete();
        fifo_data.delete();
        fifo_time.delete();
        consumer_in_frame = 1'b0;
        consumer_skip = 0;
        tb_level = 0;
        settle = 16;
      end else if (abort && (uplink_pending || return_pending)) begin
        fail("output transfer during an abort");
      end

      level_history = '{tb_level, level_history[0], level_history[1], level_history[2]};
      if (settle > 0) settle--;
      else if (!abort) check_levels();

      // Abort now and then
      if (abort_left > 0) begin
        abort_left--;
        if (abort_left == 0) begin
          abort = 1'b0;
          config_needed = 1'b1;
        end
      end else if (abort_mode && cycle >= next_abort && events_made < events_target) begin
        abort = 1'b1;
        abort_left = $urandom_range(10, 2);
        flush_pending = 1'b1;
        aborts_done++;
        next_abort = cycle + $urandom_range(4000, 300);
      end

      // Keep some stimulus queued
      if (!abort) begin
        if (config_needed) begin
          add_config();
          config_needed = 1'b0;
        end
        while (stim_q.size() < 300 && events_made < events_target) begin
          if (chance(4)) add_config();
          add_event();
        end
      end

      // Stream input
      c_valid = !abort && stim_q.size() > 0 && chance(valid_percent);
      c_data  = (stim_q.size() > 0) ? stim_q[0].entry : core_ent_t'('0);

      // Block the uplink until the writer stalls, then drain for a while
      if (fill_mode) begin
        if (fill_blocked && stall_run >= 200) begin
          ready_stalls++;
          if (tb_level < DEPTH - 2) begin
            fail($sformatf("writer stalled with %0d of %0d words counted", tb_level, DEPTH));
          end
          fill_blocked   = 1'b0;
          fill_switch_at = cycle + $urandom_range(5000, 1500);
        end else if (!fill_blocked && cycle >= fill_switch_at && stim_q.size() > 0) begin
          fill_blocked = 1'b1;
        end
        if (stim_q.size() == 0) fill_blocked = 1'b0;
      end

      // Return and uplink readiness
      r_ready = chance(rready_percent);
      if (fill_blocked) u_ready = 1'b0;
      else if (rate_mode) u_ready = fifo_data.size() < FIFO_DEPTH;
      else u_ready = chance(uready_percent);

      // Drain the FIFO model at the bunch rate
      if (rate_mode) begin
        bx_phase += 10;
        if (bx_phase >= BX_TENTHS) begin
          bx_phase -= BX_TENTHS;
          consume_bx();
        end
      end

      // Sample the handshakes once the inputs settle
      #1;
      accept_pending = c_valid && c_ready;
      uplink_pending = u_valid && u_ready;
      uplink_word = u_data;
      return_pending = r_valid && r_ready;
      return_word = r_data;

      // Count cycles of a stalled writer
      if (c_valid && !c_ready) stall_run++;
      else stall_run = 0;
    end
  end

  // ---------------------------------------------------------------------------
  // Test sequence

  initial begin
    if (!$value$plusargs("events=%d", events_target)) events_target = 2000;
    if (!$value$plusargs("valid=%d", valid_percent)) valid_percent = 100;
    if (!$value$plusargs("uready=%d", uready_percent)) uready_percent = 90;
    if (!$value$plusargs("rready=%d", rready_percent)) rready_percent = 90;
    trunc_mode = $test$plusargs("trunc");
    empty_mode = $test$plusargs("empty");
    abort_mode = $test$plusargs("abort");
    fill_mode  = $test$plusargs("fill");
    rate_mode  = $test$plusargs("rate");
    fine_mode  = $test$plusargs("fine");
    max_cycles = events_target * 2000 + 50000;
    $display(
        "tb_evb: build %s, %0d channels, %0d events, valid %0d%%, ready %0d%% uplink, %0d%% return",
        BUILD.name(), CHANNELS, events_target, valid_percent, uready_percent, rready_percent);
    $display(
        "tb_evb: truncation %0d, empty %0d, abort %0d, fill %0d, bunch-rate drain %0d, fine %0d",
        trunc_mode, empty_mode, abort_mode, fill_mode, rate_mode, fine_mode);

    errors = 0;
    cycle = 0;
    tb_level = 0;
    level_history = '{0, 0, 0, 0};
    events_made = 0;
    model_evnum = evnum_t'($urandom);
    model_limit = CORE_CFG_RESET.trunc_limit;
    model_high_water = CORE_CFG_RESET.derand_high_water;
    model_res = CORE_CFG_RESET.res_code;
    model_time_src = CORE_CFG_RESET.time_src;
    model_gain_mode = CORE_CFG_RESET.gain_mode;
    columns_by_mode = '{default: 0};
    gains_from_entry = 0;
    events_fine = 0;
    events_no_stamp = 0;
    accept_pending = 1'b0;
    uplink_pending = 1'b0;
    return_pending = 1'b0;
    flush_pending = 1'b0;
    abort_left = 0;
    next_abort = $urandom_range(3000, 500);
    fill_blocked = fill_mode;
    fill_switch_at = 0;
    stall_run = 0;
    settle = 16;
    applied_high_water = CORE_CFG_RESET.derand_high_water;
    config_needed = 1'b0;
    bx_phase = 0;
    consumer_in_frame = 1'b0;
    consumer_skip = 0;

    // Reset with quiet inputs, then the first CONFIG entry
    rst_n = 1'b0;
    c_valid = 1'b0;
    c_data = '0;
    abort = 1'b0;
    r_ready = 1'b0;
    u_ready = 1'b0;
    repeat (5) @(posedge clk);
    #(PERIOD / 4);
    add_config();
    rst_n = 1'b1;

    // Run until every event has left
    while (!(events_made >= events_target && stim_q.size() == 0 && expect_q.size() == 0 &&
             ret_q.size() == 0 && !abort) && cycle < max_cycles) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);

    // Final accounting
    if (cycle >= max_cycles) begin
      fail($sformatf(
           "watchdog: %0d stream entries, %0d words and %0d returns left",
           stim_q.size(),
           expect_q.size(),
           ret_q.size()
           ));
    end
    if (expect_q.size() != 0 || ret_q.size() != 0) fail("output missing at the end");
    if (!abort_mode) begin
      if (built_count != events_completed) begin
        fail($sformatf("%0d event pulses for %0d events", built_count, events_completed));
      end
      if (truncated_count != events_truncated_model) begin
        fail($sformatf(
             "%0d truncation pulses for %0d truncated events",
             truncated_count,
             events_truncated_model
             ));
      end
      if (frames_received != events_completed) begin
        fail($sformatf("%0d frames for %0d events", frames_received, events_completed));
      end
    end else if (built_count < frames_received || built_count > events_completed) begin
      fail($sformatf(
           "%0d event pulses outside %0d to %0d", built_count, frames_received, events_completed));
    end
    if (frames_received == 0) fail("no frame checked");
    if (trunc_mode && frames_truncated == 0) fail("no truncated frame in the truncation run");
    if (rate_mode && dry_checks == 0) fail("no word drained at the bunch rate");
    if (fill_mode && (high_water_seen == 0 || room_low_seen == 0 || ready_stalls == 0)) begin
      fail("fill run never reached the high-water mark, low room and a stall");
    end
    if (abort_mode && aborts_done == 0) fail("no abort in the abort run");
    if (fine_mode && (events_fine == 0 || events_fine == events_made || events_no_stamp == 0)) begin
      fail("fine run missed an event of either time source or a no-stamp flag");
    end
    if (gains_from_entry == 0) fail("no channel whose drained gain differs from its COLUMN bit");
    foreach (columns_by_mode[mode]) begin
      if (events_target >= 1000 && !abort_mode && !empty_mode && columns_by_mode[mode] == 0) begin
        fail($sformatf("no column word in gain mode %0d", mode));
      end
    end

    $display(
        "tb_evb: %0d frames (%0d truncated, %0d empty, %0d columns dropped, longest %0d words)",
        frames_received, frames_truncated, frames_empty, columns_dropped, max_wcount);
    $display("  cover events with the interpolator time source: %0d", events_fine);
    $display("  cover events with no_stamp: %0d", events_no_stamp);
    $display("  cover column words by gain mode: %0d EXTERNAL, %0d AUTO, %0d HIGH, %0d LOW",
             columns_by_mode[0], columns_by_mode[1], columns_by_mode[2], columns_by_mode[3]);
    $display("  cover channel words whose gain differs from the COLUMN entry: %0d",
             gains_from_entry);
    $display(
        "tb_evb: %0d built, %0d truncated pulses, %0d aborts, %0d stalls, %0d words at bunch rate",
        built_count, truncated_count, aborts_done, ready_stalls, dry_checks);
    if (errors == 0) $display("PASS: tb_evb");
    else $display("FAIL: tb_evb, %0d errors", errors);
    $finish;
  end

endmodule
