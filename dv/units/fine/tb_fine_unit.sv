// Fine time stamp unit testbench

`timescale 1ps / 1ps

module tb_fine_unit;
  import gr_pkg::*;
  import fine_model_pkg::*;

  localparam int MAX_ERRORS = 30;
  localparam longint WATCHDOG_CYCLES = 400_000;
  localparam int COLUMNS = CONT_COLUMNS;
  localparam int CHANNELS = CONT_CHANNELS;
  localparam longint BUNCH_PERIOD = 25_000;
  localparam longint NEVER = 64'h3fff_ffff_ffff_ffff;

  // Interpolator timing in ps
  localparam int DATA_HOLD = 150;
  localparam int DATA_DELAY_MAX = 1800;
  localparam int READY_DELAY_MIN = 200;
  localparam int READY_DELAY_MAX = 1000;
  localparam int CLEAR_TO_LOW_MAX = 1000;
  localparam int CLEAR_TO_LATCH = 300;

  // Check windows in cycles
  localparam int DONE_TIMEOUT = 1500;
  localparam int LOCKED_TIMEOUT = 400;
  localparam int UNREAD_LIMIT = 600;
  localparam int PROTOCOL_DELAY = 4;

  // Allow the write queue to empty at one write every second cycle, and the registered outputs
  localparam int LAG_SLACK = 2 * FINE_WQ_DEPTH + 8;

  typedef struct {
    longint due;
    longint bunch;
    fine_msg_t data;
  } message_t;

  typedef struct {
    longint due;
    int column;
  } free_t;

  typedef struct {
    longint due;
    ts_t value;
    longint bunch;
  } ts_step_t;

  typedef struct {
    int column;
    longint bunch;
  } drain_item_t;

  typedef struct {
    int register;
    longint cycle;
    bit empty;
    bit early;
    longint ready_time;
  } read_check_t;

  class pending_answer;
    longint due;
    int column;
    int channel;
    longint owner;
    longint previous_owner;
    bit probe;
    fine_expect expected;
  endclass

  // DUT signals
  logic clk;
  logic rst_n;
  fine_regmask_t fine_ready;
  fine_taps_t fine_taps;
  fine_count_t coarse_rise;
  fine_count_t coarse_fall;
  logic fine_lock;
  fine_sel_t fine_sel;
  logic fine_clear;
  fine_sel_t fine_clear_sel;
  fine_count_t count_rise;
  fine_count_t count_fall;
  ts_t core_ts;
  logic msg_valid;
  logic msg_ready;
  fine_msg_t msg;
  logic rd_req_valid;
  logic rd_req_ready;
  fine_rd_req_t rd_req;
  logic rd_rsp_valid;
  fine_rd_rsp_t rd_rsp;
  colmask_t col_done;
  logic locked;
  logic cnt_bad_taps;
  logic cnt_no_bunch;
  logic cnt_lock_loss;

  // Test settings
  string test_name;
  int hit_bunches;
  int tail_bunches;
  int hit_permille;
  int edge_permille;
  int double_permille;
  int double_gap_max;
  int burst_permille;
  int bubble_permille;
  int double_bubble_permille;
  int bad_permille;
  int ref_bubble_permille;
  int ref_bad_permille;
  int blind_permille;
  int silent_permille;
  int silent_run_max;
  int accept_permille;
  int erase_min;
  int erase_max;
  int free_max;
  int gap_permille;
  int gap_max;
  int share_permille;
  int msg_delay_min;
  int msg_delay_max;
  int clear_edge_permille;
  bit reuse_lifo;
  bit sweep_bubbles;
  bit burst_spread;
  int reserve_columns;
  int lead_hits;
  real skew_min;
  real skew_max;
  longint burst_bunches[$];
  longint accept_near[$];

  // Interpolator state
  fine_model model;
  fine_edge pending[FINE_REGS][$];
  bit reg_full[FINE_REGS];
  fine_edge reg_edge[FINE_REGS];
  longint reg_block_from[FINE_REGS];
  longint reg_block_until[FINE_REGS];
  int reg_generation[FINE_REGS];
  longint reg_last_select[FINE_REGS];
  longint reg_ready_fall[FINE_REGS];
  longint bunch_period;
  longint first_edge_ps;
  ts_t ts_base;
  int bubble_turn;
  bit hits_enabled;

  // Pins as seen in this cycle
  longint cycle;
  bit in_reset;
  bit was_in_reset;
  bit drive_reset;
  int reset_hold;
  int reset_request;
  int epoch;
  longint release_cycle;
  fine_sel_t sel_now;
  fine_sel_t sel_previous;
  bit clear_now;
  fine_sel_t clear_sel_now;
  fine_count_t rise_now;
  fine_count_t rise_previous;
  fine_count_t fall_now;
  fine_count_t fall_previous;
  bit lock_at_edge[$];
  read_check_t read_checks[$];
  int ref_missed;

  // Bunches and messages
  longint next_start;
  message_t messages[$];
  message_t held[$];
  bit message_driven;
  message_t message_in_flight;
  ts_step_t ts_steps[$];
  int silent_left;

  // Columns and the drain
  longint col_owner[COLUMNS];
  longint col_previous_owner[COLUMNS];
  longint col_msg_cycle[COLUMNS];
  bit col_done_seen[COLUMNS];
  bit col_timeout_reported[COLUMNS];
  int free_columns[$];
  free_t frees[$];
  drain_item_t accepted[$];
  int drain_column;
  int drain_next;
  int drain_outstanding;
  int drain_gap;
  bit request_active;
  bit request_probe;
  fine_rd_req_t request;
  fine_rd_req_t probes[$];
  int request_wait;
  pending_answer answers[$];
  longint done_cycle[longint];

  // Results
  int errors;
  longint bad_taps_seen;
  longint no_bunch_seen;
  longint lock_loss_seen;
  int lock_loss_expected;
  longint locked_high_since;
  bit locked_timeout_reported;
  longint worst_read_age;
  longint worst_edge_to_write;
  int worst_spread;
  int writes_matched;
  int writes_unmatched;
  bit drain_trace[$];

  // Cover counts
  int cover_stamps;
  int cover_empty;
  int cover_unsure;
  int cover_guard_before;
  int cover_guard_after;
  int cover_both_bunches;
  int cover_lost_full;
  int cover_lost_clear;
  int cover_lost_after_clear;
  int cover_latched_after_clear;
  int cover_short_ready_low;
  int cover_bubble_position[FINE_TAPS];
  int cover_double_bubble;
  int cover_bad_reads;
  int cover_no_reference;
  int cover_blind;
  int cover_no_message;
  int cover_reopen_early;
  int cover_first_request;
  int cover_first_message;
  int cover_soft_resets;
  int cover_lock_losses;
  int cover_lost_turns;
  int cover_back_to_back;
  int cover_second_in_bunch;
  int cover_owner_cleared;
  int cover_reference_late;
  int cover_read_after_fall;
  int cover_discarded_after_fall;
  int cover_stamp_after_fall;
  int cover_relock_window;
  int cover_stamp_after_relock;
  int cover_reset_window;
  int cover_stamp_after_reset;
  int cover_blind_in_range;
  int cover_past_missing_taken;
  int cover_past_missing_counted;
  int cover_late_hits;
  int cover_lag_completions;
  int worst_done_lag;

  // ---------------------------------------------------------------------------
  // Clock and device

  initial begin
    clk = 1'b0;
    forever #(HALF) clk = ~clk;
  end

  gr_fine dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_fine_ready      (fine_ready),
      .i_fine_taps       (fine_taps),
      .i_fine_coarse_rise(coarse_rise),
      .i_fine_coarse_fall(coarse_fall),
      .i_fine_lock       (fine_lock),
      .o_fine_sel        (fine_sel),
      .o_fine_clear      (fine_clear),
      .o_fine_clear_sel  (fine_clear_sel),
      .o_fine_count_rise (count_rise),
      .o_fine_count_fall (count_fall),
      .i_core_ts         (core_ts),
      .i_msg_valid       (msg_valid),
      .o_msg_ready       (msg_ready),
      .i_msg             (msg),
      .i_rd_req_valid    (rd_req_valid),
      .o_rd_req_ready    (rd_req_ready),
      .i_rd_req          (rd_req),
      .o_rd_rsp_valid    (rd_rsp_valid),
      .o_rd_rsp          (rd_rsp),
      .o_col_done        (col_done),
      .o_locked          (locked),
      .o_cnt_bad_taps    (cnt_bad_taps),
      .o_cnt_no_bunch    (cnt_no_bunch),
      .o_cnt_lock_loss   (cnt_lock_loss)
  );

  // ---------------------------------------------------------------------------
  // Helpers

  function automatic void fail(string text);
    $error("cycle %0d: %s", cycle, text);
    errors++;
  endfunction

  function automatic bit chance(int permille);
    return $urandom_range(999) < permille;
  endfunction

  function automatic longint ps_of_units(real units);
    return longint'(units * UNIT);
  endfunction

  function automatic void show_taps();
    string listed;
    listed = "";
    foreach (model.tap_offset[k]) listed = {listed, $sformatf(" %0.2f", model.tap_offset[k])};
    $display("tb_fine_unit: DLL tap offsets%s units", listed);
  endfunction

  function automatic string bunch_name(longint index);
    if (index < 0) return "no owner";
    return $sformatf("bunch %0d (ts %0d)", index, model.bunches[index].ts);
  endfunction

  function automatic longint bunch_of(fine_edge e);
    return model.bunch_of_time(e.time_ps);
  endfunction

  // Lock pin at an instant, from the recorded changes
  function automatic bit lock_low_at(longint when);
    for (int i = 0; i < model.lock_falls.size(); i++) begin
      longint rise;
      rise = i < model.lock_rises.size() ? model.lock_rises[i] : NEVER;
      if (model.lock_falls[i] <= when && when < rise) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Taps of an unlocked DLL are noise, also for two periods after the lock returns
  function automatic bit dll_unsettled(longint when);
    if (lock_low_at(when)) return 1'b1;
    foreach (model.lock_rises[i]) begin
      if (model.lock_rises[i] <= when && when < model.lock_rises[i] + 2 * PERIOD) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Edge latched before a lock fall and read in the two cycles after it, before F
  function automatic bit read_after_fall(fine_edge e);
    foreach (model.lock_falls[i]) begin
      longint fall_cycle;
      fall_cycle = cycle_at(model.lock_falls[i]);
      if (e.time_ps < model.lock_falls[i] && e.read_cycle > fall_cycle && e.read_cycle <= fall_cycle + 2)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Edge latched before a lock fall and read from F + 1 on
  function automatic bit discarded_after_fall(fine_edge e);
    foreach (model.lock_falls[i]) begin
      if (e.time_ps < model.lock_falls[i] && e.read_cycle > cycle_at(model.lock_falls[i]) + 3) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Latch inside a window that may go either way, or in the two bunches after it
  function automatic bit near_window(fine_edge e, longint first, longint last, bit after);
    if (after) return e.time_ps > last && e.time_ps <= last + 2 * bunch_period;
    return e.time_ps >= first && e.time_ps <= last;
  endfunction

  function automatic bit near_relock(fine_edge e, bit after);
    foreach (model.lock_rises[i]) begin
      if (near_window(e, model.lock_rises[i], edge_time(cycle_at(model.lock_rises[i]) + RELOCK_EDGES), after))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit near_release(fine_edge e, bit after);
    foreach (model.reset_releases[i]) begin
      if (near_window(e, model.release_ps(model.reset_releases[i]),
                      edge_time(model.reset_releases[i] + RESET_RELOCK_EDGES - 1), after))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus edges

  function automatic void add_pending(fine_edge e);
    int index;
    index = pending[e.register].size();
    while (index > 0 && pending[e.register][index-1].time_ps > e.time_ps) index--;
    pending[e.register].insert(index, e);
  endfunction

  function automatic fine_taps_t bad_flips();
    fine_taps_t flips;
    flips = '0;
    case ($urandom_range(2))
      0: flips[21:20] = 2'b11;
      1: flips[15:0] = '1;
      default: flips[7:6] = 2'b11;
    endcase
    return flips;
  endfunction

  function automatic void add_hit(int channel, longint when);
    fine_edge e;
    e = new(channel, when, -1);
    if (chance(bad_permille)) begin
      e.flips = bad_flips();
    end else if (chance(bubble_permille)) begin
      int position;
      position = sweep_bubbles ? bubble_turn % FINE_TAPS : int'($urandom_range(FINE_TAPS - 1));
      bubble_turn++;
      e.flips[position] = 1'b1;
      e.bubble = position;
      // Let every second round of the sweep keep its single bubbles
      if (chance(double_bubble_permille) && (position >= 30 || position <= 1) &&
          (!sweep_bubbles || (bubble_turn / FINE_TAPS) % 2 == 1)) begin
        e.flips[$urandom_range(17, 14)] = 1'b1;
        e.bubble = -2;
      end
    end
    model.add_hit(e);
    add_pending(e);
  endfunction

  function automatic longint hit_offset();
    if (chance(edge_permille)) begin
      return ps_of_units(real'($urandom_range(80_000)) / 1000.0 - 40.0);
    end
    return longint'($urandom_range(int'(bunch_period) - 1));
  endfunction

  // Accept the bunches around a lock fall, after a relock and after a core reset, so that their stamps are drained
  function automatic bit near_accept(longint index);
    foreach (accept_near[i]) begin
      if (model.ref_edge_ps(index) > accept_near[i] - 2 * bunch_period && model.ref_edge_ps(index) < accept_near[i] + bunch_period)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit is_burst(longint index);
    foreach (burst_bunches[i]) if (burst_bunches[i] == index) return 1'b1;
    return 1'b0;
  endfunction

  // Bunches that take the stamps of a burst or of its lead hits
  function automatic bit near_burst(longint index);
    if (is_burst(index) || is_burst(index - 1)) return 1'b1;
    return lead_hits > 0 && (is_burst(index + 1) || is_burst(index + 2));
  endfunction

  function automatic void make_hits(longint index);
    longint base;
    int channels[$];
    base = model.ref_edge_ps(index);

    // Lead a burst by guard hits two bunches before it, so that their writes still wait when it comes
    if (is_burst(index + 2) && lead_hits > 0) begin
      for (int ch = 0; ch < CHANNELS; ch++) channels.push_back(ch);
      channels.shuffle();
      for (int i = 0; i < lead_hits; i++)
        add_hit(channels[i], base + bunch_period + ps_of_units(real'($urandom_range(58_000)) / 1000.0 - 29.0));
      return;
    end
    if (is_burst(index) || chance(burst_permille)) begin
      // Put every edge within 30 units of the next reference, or anywhere in the bunch
      for (int ch = 0; ch < CHANNELS; ch++) begin
        if (burst_spread) add_hit(ch, base + longint'($urandom_range(int'(bunch_period) - 1)));
        else add_hit(ch, base + bunch_period + ps_of_units(real'($urandom_range(58_000)) / 1000.0 - 29.0));
      end
      return;
    end
    for (int ch = 0; ch < CHANNELS; ch++) begin
      if (chance(hit_permille)) begin
        longint when;
        when = base + hit_offset();
        add_hit(ch, when);
        if (chance(double_permille)) add_hit(ch, when + $urandom_range(100, double_gap_max));
      end
    end
  endfunction

  function automatic void create_bunch();
    fine_bunch b;
    fine_edge r;
    longint index;
    ts_t ts_value;
    index = model.bunches.size();
    ts_value = ts_base + ts_t'(index);
    b = new(index, ts_value, first_edge_ps + index * bunch_period);
    r = new(FINE_REF, b.edge_ps + model.ref_skew, index);
    if (index >= 2 && chance(ref_bad_permille)) begin
      r.flips = bad_flips();
    end else if (chance(ref_bubble_permille)) begin
      r.bubble = $urandom_range(FINE_TAPS - 1);
      r.flips[r.bubble] = 1'b1;
    end
    b.reference = r;
    model.bunches.push_back(b);
    add_pending(r);
    if (index < hit_bunches) make_hits(index);
  endfunction

  // ---------------------------------------------------------------------------
  // Interpolator registers

  task automatic raise_ready(int register, int generation, longint when);
    #(when - $time);
    if (reg_generation[register] == generation) fine_ready[register] = 1'b1;
  endtask

  task automatic drop_ready(int register, int generation, longint when);
    #(when - $time);
    if (reg_generation[register] == generation) begin
      fine_ready[register] = 1'b0;
      reg_ready_fall[register] = when;
    end
  endtask

  // Drive the data of the selected register after the hold of the previous one
  task automatic drive_data(int register, longint start, int delay);
    #(start + DATA_HOLD - $time);
    fine_taps = $urandom;
    coarse_rise = fine_count_t'($urandom);
    coarse_fall = fine_count_t'($urandom);
    if (delay > DATA_HOLD) #(delay - DATA_HOLD);
    if (register < FINE_REGS && reg_full[register] && reg_edge[register].ready_time <= $time) begin
      fine_taps = reg_edge[register].taps;
      coarse_rise = reg_edge[register].count_rise;
      coarse_fall = reg_edge[register].count_fall;
    end
  endtask

  task automatic latch_or_lose(fine_edge e, bit first_half);
    int r;
    longint start;
    r = e.register;
    start = edge_time(cycle);
    if (e.time_ps >= reg_block_from[r] && e.time_ps < reg_block_until[r]) begin
      e.state = EDGE_LOST_CLEAR;
      if (e.time_ps < reg_block_until[r] - CLEAR_TO_LATCH) cover_lost_clear++;
      else cover_lost_after_clear++;
      return;
    end
    if (reg_full[r]) begin
      e.state = EDGE_LOST_FULL;
      cover_lost_full++;
      return;
    end
    e.garbage = dll_unsettled(e.time_ps);
    model.latch(e, $urandom);
    e.latch_cycle = cycle_at(e.time_ps);

    // Check the decode against the phase of equal taps: the tap spread and a bubble move it one unit each
    if (!e.garbage && e.taps_valid && (e.flips == '0 || e.bubble != -1)) begin
      int spread;
      spread = model.decode_spread(e);
      if (spread > worst_spread) worst_spread = spread;
      if (spread > 1 + int'(e.flips != '0))
        fail($sformatf("register %0d latched at %0d ps decodes %0d units from the phase of equal taps, taps %h",
                       r, e.time_ps, spread, e.taps));
    end

    // A latch that meets a count change takes the old or the new code
    if (first_half) begin
      e.count_rise = (e.time_ps == start && $urandom_range(1)) ? rise_previous : rise_now;
      e.count_fall = fall_now;
    end else begin
      e.count_rise = rise_now;
      e.count_fall = (e.time_ps == start + HALF && $urandom_range(1)) ? fall_previous : fall_now;
    end
    if (reg_block_until[r] > 0 && e.time_ps < reg_block_until[r] + PERIOD) begin
      cover_latched_after_clear++;
    end
    e.ready_time = e.time_ps + $urandom_range(READY_DELAY_MIN, READY_DELAY_MAX);
    if (reg_ready_fall[r] >= 0 && e.ready_time - reg_ready_fall[r] < PERIOD) cover_short_ready_low++;
    reg_full[r] = 1'b1;
    reg_edge[r] = e;
    reg_generation[r]++;
    begin
      automatic int register = r;
      automatic int generation = reg_generation[r];
      automatic longint when = e.ready_time;
      fork
        raise_ready(register, generation, when);
      join_none
    end
  endtask

  task automatic process_edges(longint to_ps, bit first_half);
    for (int r = 0; r < FINE_REGS; r++) begin
      while (pending[r].size() > 0 && pending[r][0].time_ps < to_ps) begin
        latch_or_lose(pending[r].pop_front(), first_half);
      end
    end
  endtask

  // Record the read of the previous cycle, which this clear ends
  function automatic void finish_read(int r, longint select_cycle);
    fine_edge e;
    read_check_t check;
    if (r >= FINE_REGS) begin
      fail($sformatf("o_fine_clear_sel %0d is not a register", r));
      return;
    end
    if (sel_previous != fine_sel_t'(r)) begin
      fail($sformatf("o_fine_clear_sel %0d does not trail o_fine_sel %0d of the previous cycle", r,
                     sel_previous));
    end
    if (reg_last_select[r] > select_cycle - FINE_HOLDOFF) begin
      fail($sformatf("register %0d selected in cycles %0d and %0d, inside its hold-off", r,
                     reg_last_select[r], select_cycle));
    end
    reg_last_select[r] = select_cycle;
    e = reg_full[r] ? reg_edge[r] : null;
    check.register = r;
    check.cycle = select_cycle;
    check.empty = e == null;
    check.early = e != null && e.ready_time >= edge_time(select_cycle - 1);
    check.ready_time = e != null ? e.ready_time : -1;
    read_checks.push_back(check);
    if (e != null) begin
      e.read_cycle = select_cycle;
      model.reads.push_back(e);
    end
  endfunction

  task automatic start_clear(int r);
    if (r >= FINE_REGS) return;
    reg_full[r] = 1'b0;
    reg_generation[r]++;
    reg_block_from[r] = edge_time(cycle);
    reg_block_until[r] = edge_time(cycle + 1) + CLEAR_TO_LATCH;
    begin
      automatic int register = r;
      automatic int generation = reg_generation[r];
      automatic longint when = edge_time(cycle) + $urandom_range(1, CLEAR_TO_LOW_MAX);
      fork
        drop_ready(register, generation, when);
      join_none
    end

    // Aim a new edge at the end of the clear, inside it, under 0.3 ns after it or just past
    if (hits_enabled && r < CHANNELS && chance(clear_edge_permille) &&
        (pending[r].size() == 0 || pending[r][0].time_ps > edge_time(cycle + 3))) begin
      longint offset;
      case ($urandom_range(3))
        0: offset = -longint'($urandom_range(1, 1000));
        1: offset = $urandom_range(0, CLEAR_TO_LATCH - 1);
        2: offset = CLEAR_TO_LATCH;
        default: offset = $urandom_range(CLEAR_TO_LATCH + 1, 2000);
      endcase
      add_hit(r, edge_time(cycle + 1) + offset);
    end
  endtask

  // The reference is read first whenever it is ready and out of hold-off
  function automatic void check_reference_first();
    longint j;
    bit due;
    j = cycle - 1;
    if (in_reset || j < release_cycle + PROTOCOL_DELAY) begin
      ref_missed = 0;
      return;
    end
    due = reg_full[FINE_REF] && reg_edge[FINE_REF].ready_time < edge_time(j - 3) &&
        reg_last_select[FINE_REF] <= j - FINE_HOLDOFF;
    if (due && !(clear_now && clear_sel_now == fine_sel_t'(FINE_REF))) begin
      ref_missed++;
      if (ref_missed == 2) begin
        fail($sformatf("reference register ready since %0d ps and out of hold-off, not selected in cycles %0d and %0d",
                       reg_edge[FINE_REF].ready_time, j - 1, j));
      end
    end else begin
      if (ref_missed == 1) cover_reference_late++;
      ref_missed = 0;
    end
  endfunction

  // Judge the reads a few cycles late, after the ready lines have settled
  function automatic void judge_reads();
    while (read_checks.size() > 0 && read_checks[0].cycle + PROTOCOL_DELAY <= cycle) begin
      read_check_t check;
      check = read_checks.pop_front();
      if (check.empty) begin
        fail($sformatf("register %0d selected in cycle %0d while it held no edge", check.register,
                       check.cycle));
      end else if (check.early) begin
        fail($sformatf("register %0d selected in cycle %0d, its ready line rose at %0d ps, less than two edges before",
                       check.register, check.cycle, check.ready_time));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Bunches and column messages

  function automatic int take_free_column(bit reserved);
    int index;
    int column;
    if (free_columns.size() <= (reserved ? 0 : reserve_columns)) return -1;
    index = reuse_lifo ? free_columns.size() - 1 : int'($urandom_range(free_columns.size() - 1));
    column = free_columns[index];
    free_columns.delete(index);
    return column;
  endfunction

  function automatic void start_bunch(longint index);
    fine_bunch b;
    message_t message;
    ts_step_t step;
    bit send;
    b = model.bunches[index];
    b.started = 1'b1;

    // Step the core copy at the one edge two to three periods after the bunch edge
    step.due = cycle_at(b.edge_ps + 2 * PERIOD) + 1;
    step.value = b.ts;
    step.bunch = index;
    ts_steps.push_back(step);

    send = 1'b1;
    if (silent_left > 0) begin
      silent_left--;
      send = 1'b0;
    end else if (index < hit_bunches && chance(silent_permille)) begin
      silent_left = $urandom_range(silent_run_max, 1) - 1;
      send = 1'b0;
    end
    if (!send) begin
      cover_no_message++;
      return;
    end
    message.due = cycle + $urandom_range(msg_delay_min, msg_delay_max);
    message.bunch = index;
    message.data.ts = b.ts;
    message.data.col = col_t'($urandom);
    message.data.valid = 1'b0;
    if (index < hit_bunches + 2 && (near_burst(index) || !chance(blind_permille))) begin
      int column;
      column = take_free_column(near_burst(index));
      if (column >= 0) begin
        b.column = column;
        b.accepted = near_burst(index) || near_accept(index) || chance(accept_permille);
        message.data.col = col_t'(column);
        message.data.valid = 1'b1;
      end
    end
    messages.push_back(message);
  endfunction

  function automatic void schedule_free(int column, longint due);
    free_t item;
    item.column = column;
    item.due = due;
    frees.push_back(item);
  endfunction

  function automatic void lose_message(message_t message);
    fine_bunch b;
    b = model.bunches[message.bunch];
    if (b.column >= 0) schedule_free(b.column, cycle + 10);
    b.column = -1;
    b.accepted = 1'b0;
  endfunction

  function automatic void take_message(message_t message);
    fine_bunch b;
    b = model.bunches[message.bunch];
    b.msg_cycle = cycle;
    b.msg_epoch = epoch;
    if (!message.data.valid) begin
      b.msg = MSG_BLIND;
      cover_blind++;
      return;
    end
    b.msg = MSG_COLUMN;
    begin
      int c;
      longint previous;
      c = b.column;
      previous = col_owner[c];
      if (previous >= 0 && !col_done_seen[c] &&
          model.bunches[previous].msg_epoch == epoch) begin
        cover_reopen_early++;
      end
      col_previous_owner[c] = previous;
      col_owner[c] = message.bunch;
      col_msg_cycle[c] = cycle;
      col_done_seen[c] = 1'b0;
      col_timeout_reported[c] = 1'b0;
      if (b.accepted) begin
        drain_item_t item;
        item.column = c;
        item.bunch = message.bunch;
        accepted.push_back(item);
      end else begin
        schedule_free(c, cycle + $urandom_range(erase_min, erase_max));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Completion

  // Earliest cycle at which a bunch can reach its point
  function automatic longint point_bound(longint index);
    longint bound;
    fine_bunch later;
    bound = NEVER;
    later = model.bunch_at(index + 4);
    if (later != null && later.ts_cycle >= 0) bound = later.ts_cycle;
    for (longint b = index + 2; b <= index + 3; b++) begin
      later = model.bunch_at(b);
      if (later != null && later.reference.read_cycle >= 0 && later.reference.read_cycle + 1 < bound)
        bound = later.reference.read_cycle + 1;
    end
    return bound;
  endfunction

  function automatic void check_done(int c);
    longint owner;
    longint bound;
    owner = col_owner[c];
    if (owner < 0) begin
      if (!col_done[c] && cycle > release_cycle) fail($sformatf("column %0d has no owner and o_col_done is low", c));
      return;
    end
    if (cycle < col_msg_cycle[c] + 2) return;
    bound = point_bound(owner);
    if (col_done_seen[c]) begin
      if (!col_done[c]) fail($sformatf("o_col_done[%0d] fell with no column message", c));
      return;
    end
    if (!col_done[c]) begin
      if (model.copy_at(cycle - LAG_SLACK) >= owner + FINE_DONE_LAG && !col_timeout_reported[c]) begin
        fail($sformatf("column %0d of %s not complete %0d bunches behind the bunch count", c,
                       bunch_name(owner), FINE_DONE_LAG));
        col_timeout_reported[c] = 1'b1;
      end
      if (bound != NEVER && cycle > bound + DONE_TIMEOUT && !col_timeout_reported[c]) begin
        fail($sformatf("column %0d of %s not complete %0d cycles after its point", c,
                       bunch_name(owner), DONE_TIMEOUT));
        col_timeout_reported[c] = 1'b1;
      end
      return;
    end
    col_done_seen[c] = 1'b1;
    done_cycle[owner] = cycle;
    if (cycle <= bound) begin
      fail($sformatf("o_col_done[%0d] high for %s before its point (bound %0d)", c,
                     bunch_name(owner), bound));
      return;
    end

    // Every register ready at the point must have been read, unless the bunch lag forced completion
    if (model.copy_at(cycle) - owner > worst_done_lag) worst_done_lag = int'(model.copy_at(cycle) - owner);
    if (model.copy_at(cycle) >= owner + FINE_DONE_LAG) begin
      cover_lag_completions++;
      return;
    end
    for (int r = 0; r < CHANNELS; r++) begin
      if (reg_full[r] && reg_edge[r].ready_time < edge_time(bound - 2)) begin
        fail($sformatf("o_col_done[%0d] high for %s while register %0d, ready since %0d ps, is unread",
                       c, bunch_name(owner), r, reg_edge[r].ready_time));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Drain

  function automatic bit column_ready(int c);
    if (col_owner[c] < 0) return col_done[c];
    return col_done_seen[c];
  endfunction

  // Read every channel that may hold a stamp, and a share of the others
  function automatic bit wanted(int channel);
    longint owner;
    longint from_ps;
    int index;
    if (share_permille >= 1000) return 1'b1;
    owner = col_owner[drain_column];
    if (owner >= 0) begin
      from_ps = model.ref_edge_ps(owner) - 2 * PERIOD;
      index = model.first_hit(channel, from_ps);
      if (index < model.hits[channel].size() &&
          model.hits[channel][index].time_ps < model.ref_edge_ps(owner + 1) + 2 * PERIOD) begin
        return 1'b1;
      end
    end
    return chance(share_permille);
  endfunction

  function automatic void drive_request();
    if (!request_active) begin
      if (probes.size() > 0) begin
        request = probes.pop_front();
        request_active = 1'b1;
        request_probe = 1'b1;
      end else begin
        if (drain_column < 0 && accepted.size() > 0 && column_ready(accepted[0].column)) begin
          drain_item_t item;
          item = accepted.pop_front();
          drain_column = item.column;
          drain_next = 0;
          drain_outstanding = 0;
          drain_gap = 0;
        end
        while (drain_column >= 0 && drain_next < CHANNELS && !wanted(drain_next)) drain_next++;
        if (drain_column >= 0 && drain_next >= CHANNELS && drain_outstanding == 0) begin
          schedule_free(drain_column, cycle + $urandom_range(free_max));
          drain_column = -1;
        end
        if (drain_column >= 0 && drain_next < CHANNELS) begin
          if (drain_gap > 0) begin
            drain_gap--;
          end else begin
            request.col = col_t'(drain_column);
            request.ch = ch_t'(drain_next);
            request_active = 1'b1;
            request_probe = 1'b0;
          end
        end
      end
    end
    rd_req_valid = request_active;
    rd_req = request_active ? request : fine_rd_req_t'($bits(fine_rd_req_t)'($urandom));
  endfunction

  function automatic void grant_request();
    pending_answer answer;
    answer = new();
    answer.due = cycle + FINE_RSP_LATENCY;
    answer.column = int'(request.col);
    answer.channel = int'(request.ch);
    answer.owner = col_owner[answer.column];
    answer.previous_owner = col_previous_owner[answer.column];
    answer.probe = request_probe;
    if (answer.owner < 0) answer.expected = new();
    else answer.expected = model.expect_entry(answer.owner, answer.channel, edge_time(cycle));
    answers.push_back(answer);
    if (cycle == release_cycle) cover_first_request++;
    request_active = 1'b0;
    if (!request_probe) begin
      drain_next++;
      drain_outstanding++;
      drain_gap = chance(gap_permille) ? $urandom_range(1, gap_max) : 0;
      if (drain_gap == 0) cover_back_to_back++;
    end
  endfunction

  function automatic void describe_hit(fine_edge h, longint owner);
    $display("  hit on channel %0d at %0d ps (cycle %0d), T %0d, taps %h, latched in cycle %0d, read in cycle %0d as %s, reference T %0d",
             h.register, h.time_ps, cycle_at(h.time_ps), h.t_model, h.taps, h.latch_cycle, h.read_cycle,
             model.classify(h).name(), model.bunches[owner].reference.t_model);
  endfunction

  function automatic void check_answer(pending_answer answer);
    int seen;
    string where;
    seen = signed_stamp(rd_rsp.stamp);
    where = $sformatf("column %0d channel %0d of %s", answer.column, answer.channel,
                      bunch_name(answer.owner));
    if (!answer.expected.accepts(rd_rsp.valid, seen)) begin
      string expected;
      string earlier;
      expected = answer.expected.valid ? $sformatf("stamp %0d", answer.expected.stamps[$]) :
          "no stamp";
      if (!answer.expected.sure) begin
        expected = {expected, ", or no stamp, or one of"};
        foreach (answer.expected.stamps[i]) expected = {expected, $sformatf(" %0d", answer.expected.stamps[i])};
      end
      earlier = "";
      if (rd_rsp.valid && answer.previous_owner >= 0) begin
        fine_expect old;
        old = model.expect_entry(answer.previous_owner, answer.channel, edge_time(cycle));
        if (old.valid && old.accepts(1'b1, seen)) earlier = $sformatf(", the stamp of the earlier owner %s", bunch_name(answer.previous_owner));
      end
      fail($sformatf("%s: answer %s, expected %s%s", where,
                     rd_rsp.valid ? $sformatf("stamp %0d", seen) : "no stamp", expected, earlier));
      foreach (answer.expected.sources[i]) describe_hit(answer.expected.sources[i], answer.owner);
      return;
    end
    if (!answer.expected.sure) begin
      cover_unsure++;
      return;
    end
    if (!answer.expected.valid) begin
      cover_empty++;
      if (answer.owner < 0 && answer.previous_owner >= 0) cover_owner_cleared++;
      return;
    end
    cover_stamps++;
    begin
      fine_edge source;
      int stamp;
      longint span;
      source = answer.expected.sources[$];
      stamp = answer.expected.stamps[$];
      span = 307;
      if (model.bunch_at(answer.owner + 1) != null &&
          model.bunches[answer.owner + 1].reference.state == EDGE_LATCHED) begin
        span = model.t_ref(answer.owner + 1) - model.t_ref(answer.owner);
      end
      if (stamp < 0) cover_guard_before++;
      if (stamp >= span) cover_guard_after++;
      if (stamp < 0 || stamp >= span) cover_both_bunches++;
      if (read_after_fall(source)) cover_stamp_after_fall++;
      if (near_relock(source, 1'b1)) cover_stamp_after_relock++;
      if (near_release(source, 1'b1)) cover_stamp_after_reset++;
      if (source.bubble >= 0) cover_bubble_position[source.bubble]++;
      if (source.bubble == -2) cover_double_bubble++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stamp writes

  // Latest hit read before a write whose stamp for the bunch is the one written
  function automatic fine_edge stamp_source(longint owner, int channel, int stamp, longint write_cycle);
    fine_edge found;
    found = null;
    if (model.bunches[owner].reference.state != EDGE_LATCHED) return null;
    for (int j = model.first_hit(channel, model.ref_edge_ps(owner) - 2 * PERIOD); j < model.hits[channel].size(); j++) begin
      fine_edge h;
      h = model.hits[channel][j];
      if (h.time_ps > model.ref_edge_ps(owner + 1) + 2 * PERIOD) break;
      if (h.state == EDGE_LATCHED && h.read_cycle >= 0 && h.read_cycle < write_cycle &&
          h.t_model - model.t_ref(owner) == stamp) found = h;
    end
    return found;
  endfunction

  // Cycles from the latch of each written hit to the edge that takes its write into the store
  function automatic void measure_writes();
    worst_edge_to_write = 0;
    writes_matched = 0;
    writes_unmatched = 0;
    foreach (fine_probe_pkg::writes[i]) begin
      fine_probe_pkg::probe_write_t write;
      longint write_cycle;
      longint newest;
      longint owner;
      fine_edge source;
      write = fine_probe_pkg::writes[i];
      write_cycle = cycle_at(write.time_ps);
      newest = model.bunch_of_time(write.time_ps);
      if (newest >= model.bunches.size()) newest = model.bunches.size() - 1;
      owner = -1;
      for (longint b = newest; b >= 0 && b > newest - 2 * FINE_HIST; b--) begin
        if (model.bunches[b].ts == write.wr.ts) begin
          owner = b;
          break;
        end
      end
      source = owner >= 0 ? stamp_source(owner, int'(write.wr.ch), signed_stamp(write.wr.stamp), write_cycle) : null;
      if (source == null) begin
        writes_unmatched++;
        if (writes_unmatched <= 5)
          $display("  write of stamp %0d for channel %0d, ts %0d, in cycle %0d matches no hit read before it",
                   signed_stamp(write.wr.stamp), write.wr.ch, write.wr.ts, write_cycle);
        continue;
      end
      writes_matched++;
      if (write_cycle - source.latch_cycle > worst_edge_to_write) worst_edge_to_write = write_cycle - source.latch_cycle;
    end
  endfunction

  function automatic void settle_answers();
    bit answered;
    answered = 1'b0;
    while (answers.size() > 0 && answers[0].due < cycle) begin
      pending_answer lost;
      lost = answers.pop_front();
      fail($sformatf("no answer for column %0d channel %0d in cycle %0d", lost.column, lost.channel, lost.due));
    end
    if (answers.size() > 0 && answers[0].due == cycle) begin
      pending_answer answer;
      answer = answers.pop_front();
      answered = 1'b1;
      if (!rd_rsp_valid) begin
        fail($sformatf("no answer for column %0d channel %0d", answer.column, answer.channel));
      end else begin
        check_answer(answer);
      end
      if (!answer.probe && answer.column == drain_column) drain_outstanding--;
    end
    if (rd_rsp_valid && !answered && !in_reset) fail("o_rd_rsp_valid with no request");
  endfunction

  // ---------------------------------------------------------------------------
  // Resets

  function automatic void enter_reset();
    epoch++;
    model.reset_asserts.push_back(cycle);
    for (int c = 0; c < COLUMNS; c++) begin
      if (col_owner[c] >= 0) col_previous_owner[c] = col_owner[c];
      col_owner[c] = -1;
      col_done_seen[c] = 1'b0;
    end
    answers.delete();
    probes.delete();
    request_active = 1'b0;
    drain_next = 0;
    drain_outstanding = 0;
    if (message_driven) held.push_back(message_in_flight);
    message_driven = 1'b0;
  endfunction

  function automatic void leave_reset();
    fine_rd_req_t probe;
    release_cycle = cycle;
    model.reset_releases.push_back(cycle);
    locked_high_since = -1;
    locked_timeout_reported = 1'b0;

    // Read some column in the first cycle out of reset
    probe.col = col_t'($urandom);
    probe.ch = ch_t'($urandom);
    probes.push_back(probe);

    // Deliver the newest message held in the reset and drop the older ones with the FIFO
    if (held.size() > 0) begin
      message_t newest;
      newest = held.pop_back();
      while (held.size() > 0) lose_message(held.pop_front());
      newest.due = cycle;
      messages.push_front(newest);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle steps

  // Outputs at the end of a cycle, before the edge updates them
  function automatic void end_of_cycle();
    if (sel_now != fine_sel || clear_now != fine_clear || clear_sel_now != fine_clear_sel ||
        rise_now != count_rise) begin
      fail("a registered interpolator output changed inside the cycle");
    end
    model.locked_trace.push_back(locked);

    // Message handshake
    if (message_driven) begin
      if (msg_ready) begin
        take_message(message_in_flight);
        if (cycle == release_cycle) cover_first_message++;
        message_driven = 1'b0;
      end
    end
    if (!in_reset && !msg_ready) fail("o_msg_ready low out of reset");

    // Stamp read port
    drain_trace.push_back(rd_req_valid && !in_reset);
    if (rd_req_valid && !in_reset) begin
      if (rd_req_ready) begin
        grant_request();
        request_wait = 0;
      end else begin
        request_wait++;
        cover_lost_turns++;
        if (request_wait == 2) fail("stamp read request not granted for two cycles");
      end
    end
    settle_answers();

    // Counts and lock
    if (!in_reset) begin
      bad_taps_seen += cnt_bad_taps;
      no_bunch_seen += cnt_no_bunch;
      if (cnt_lock_loss) begin
        bit near;
        lock_loss_seen++;
        near = 1'b0;
        foreach (model.lock_falls[i]) begin
          if (model.lock_falls[i] <= edge_time(cycle) && model.lock_falls[i] > edge_time(cycle - 10)) near = 1'b1;
        end
        if (!near) fail("o_cnt_lock_loss with no fall of the lock in the last ten cycles");
      end
      check_locked();
    end

    for (int c = 0; c < COLUMNS; c++) begin
      if (!in_reset) check_done(c);
    end
  endfunction

  function automatic void check_locked();
    bit low_run;
    if (cycle >= 1 && locked && !model.locked_trace[cycle-1] && !lock_at_edge[cycle-1]) begin
      fail("o_locked rose while the lock was low at the previous edge");
    end
    low_run = cycle >= 3;
    for (longint j = cycle - 3; j <= cycle && low_run; j++) if (lock_at_edge[j]) low_run = 1'b0;
    if (locked && low_run) fail("o_locked still high three cycles after the lock fell");
    foreach (model.lock_rises[i]) begin
      if (locked && cycle > cycle_at(model.lock_rises[i]) && cycle <= cycle_at(model.lock_rises[i]) + RELOCK_EDGES)
        fail("o_locked high before cycle L + 5 after a rise of the lock");
    end
    if (locked && cycle >= release_cycle && cycle <= release_cycle + RESET_RELOCK_EDGES)
      fail("o_locked high before cycle L + 5 after a reset");
    if (lock_at_edge[cycle]) begin
      if (locked_high_since < 0) locked_high_since = cycle;
    end else begin
      locked_high_since = -1;
      locked_timeout_reported = 1'b0;
    end
    if (!locked && locked_high_since >= 0 && cycle > locked_high_since + LOCKED_TIMEOUT &&
        cycle > release_cycle + LOCKED_TIMEOUT && !locked_timeout_reported) begin
      fail($sformatf("o_locked still low %0d cycles after the lock rose", LOCKED_TIMEOUT));
      locked_timeout_reported = 1'b1;
    end
  endfunction

  // Pins of the new cycle, then the interpolator and the inputs
  task automatic start_of_cycle();
    in_reset = !rst_n;
    if (in_reset && !was_in_reset) enter_reset();
    if (!in_reset && was_in_reset) leave_reset();
    was_in_reset = in_reset;
    model.epoch_trace.push_back(epoch);
    lock_at_edge.push_back(fine_lock);

    sel_previous = sel_now;
    sel_now = fine_sel;
    clear_now = fine_clear;
    clear_sel_now = fine_clear_sel;
    rise_previous = rise_now;
    rise_now = count_rise;
    fall_previous = fall_now;
    fall_now = count_fall;
    check_count_pins();

    // Interpolator: clear, edges of the first half and the data lines
    check_reference_first();
    if (clear_now) begin
      if (!in_reset) finish_read(int'(clear_sel_now), cycle - 1);
      start_clear(int'(clear_sel_now));
    end
    process_edges(edge_time(cycle) + HALF, 1'b1);
    begin
      automatic int register = int'(sel_now);
      automatic longint start = edge_time(cycle);
      automatic int delay = $urandom_range(DATA_HOLD, DATA_DELAY_MAX);
      fork
        drive_data(register, start, delay);
      join_none
    end
    judge_reads();

    // Bunches
    while (model.bunches.size() == 0 || model.bunches[$].edge_ps < edge_time(cycle) + 6 * bunch_period) begin
      create_bunch();
    end
    while (next_start < model.bunches.size() && model.bunches[next_start].edge_ps <= edge_time(cycle)) begin
      start_bunch(next_start);
      next_start++;
    end
    while (ts_steps.size() > 0 && ts_steps[0].due <= cycle) begin
      ts_step_t step;
      step = ts_steps.pop_front();
      core_ts = step.value;
      model.bunches[step.bunch].ts_cycle = cycle;
    end
    while (frees.size() > 0) begin
      int index;
      index = -1;
      foreach (frees[i]) if (frees[i].due <= cycle) index = i;
      if (index < 0) break;
      free_columns.push_back(frees[index].column);
      frees.delete(index);
    end

    // Reset pin for the next edge
    if (reset_request > 0) begin
      reset_hold = reset_request;
      reset_request = 0;
      cover_soft_resets++;
    end
    drive_reset = reset_hold == 0;
    if (reset_hold > 0) reset_hold--;
    rst_n = drive_reset;

    // Inputs count only in a cycle that is out of reset and not ending in one
    msg_valid = 1'b0;
    msg = fine_msg_t'(FINE_MSG_W'($urandom));
    rd_req_valid = 1'b0;
    rd_req = fine_rd_req_t'($bits(fine_rd_req_t)'($urandom));
    if (in_reset || !drive_reset) begin
      while (messages.size() > 0 && messages[0].due <= cycle) held.push_back(messages.pop_front());
      return;
    end
    if (!message_driven && messages.size() > 0 && messages[0].due <= cycle) begin
      message_in_flight = messages.pop_front();
      message_driven = 1'b1;
    end
    if (message_driven) begin
      msg_valid = 1'b1;
      msg = message_in_flight.data;
    end
    drive_request();
  endtask

  function automatic void check_count_pins();
    if (in_reset) begin
      if (fine_sel !== '0 || fine_clear !== 1'b0 || fine_clear_sel !== '0 || count_rise !== '0 ||
          locked !== 1'b0) begin
        fail($sformatf("outputs not 0 in reset: sel %0d clear %0b clear_sel %0d count %h o_locked %0b", fine_sel,
                       fine_clear, fine_clear_sel, count_rise, locked));
      end
      return;
    end
    if (cycle == release_cycle) begin
      if (gray_to_binary(rise_now) > 1) fail($sformatf("cycle count %0d in the first cycle out of reset", gray_to_binary(rise_now)));
    end else if (rise_now != gray(gray_to_binary(rise_previous) + 1)) begin
      fail($sformatf("o_fine_count_rise %h after %h is not the next Gray code", rise_now, rise_previous));
    end
  endfunction

  task automatic middle_of_cycle();
    fall_previous = fall_now;
    fall_now = count_fall;
    if (!in_reset && rst_n && fall_now != rise_now) begin
      fail($sformatf("o_fine_count_fall %h at the falling edge, rise count %h", fall_now, rise_now));
    end
    if (in_reset && !rst_n && fall_now !== '0) fail("o_fine_count_fall not 0 in reset");
    process_edges(edge_time(cycle + 1), 1'b0);
  endtask

  initial begin
    cycle = -1;
    forever begin
      @(posedge clk);
      if (cycle >= 0) end_of_cycle();
      if (errors > MAX_ERRORS) begin
        $display("FAIL: tb_fine_unit %s, stopped after %0d errors", test_name, errors);
        $fatal(1, "tb_fine_unit: too many errors");
      end
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        $display("FAIL: tb_fine_unit watchdog after %0d cycles", cycle);
        $fatal(1, "tb_fine_unit: watchdog");
      end
      #1;
      start_of_cycle();
    end
  end

  initial begin
    forever begin
      @(negedge clk);
      #1;
      if (cycle >= 0) middle_of_cycle();
    end
  end

  // ---------------------------------------------------------------------------
  // Test steps

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic core_reset(int length);
    longint released;
    released = edge_time(cycle_at($time) + length) + 1;

    // Latch some registers across the release and the discard window, and in the two bunches after it
    accept_near.push_back(released + 6 * PERIOD + bunch_period);
    if (hits_enabled) begin
      for (int ch = 0; ch < CHANNELS; ch++) begin
        if (chance(400)) add_hit(ch, released - 2 * PERIOD + $urandom_range(int'(7 * PERIOD)));
        if (chance(400)) add_hit(ch, released + 6 * PERIOD + $urandom_range(int'(2 * bunch_period)));
      end
    end
    reset_request = length;
    wait_cycles(length + 3);
  endtask

  // Drop the lock inside the twelfth cycle from now for about a number of cycles
  task automatic lock_drop(int length, bit counted);
    longint fall;
    longint rise;
    fall = edge_time(cycle_at($time) + 11) + $urandom_range(1, int'(PERIOD) - 2);
    accept_near.push_back(fall);
    rise = edge_time(cycle_at(fall) + length) + $urandom_range(1, int'(PERIOD) - 2);
    accept_near.push_back(rise + 7 * PERIOD + bunch_period);

    // Latch every register just before the fall, so that a few are read before F
    for (int ch = 0; ch < CHANNELS; ch++) add_hit(ch, fall - $urandom_range(1, int'(2 * PERIOD)));

    // Latch every register across the relock window, and again in the two bunches after it
    for (int ch = 0; ch < CHANNELS; ch++) begin
      add_hit(ch, rise - 2 * PERIOD + $urandom_range(int'(8 * PERIOD)));
      add_hit(ch, rise + 7 * PERIOD + $urandom_range(int'(2 * bunch_period)));
    end

    $display("tb_fine_unit: lock low from cycle %0d to cycle %0d", cycle_at(fall), cycle_at(rise));
    #(fall - $time);
    fine_lock = 1'b0;
    model.lock_falls.push_back($time);
    if (counted) begin
      lock_loss_expected++;
      cover_lock_losses++;
    end
    #(rise - $time);
    fine_lock = 1'b1;
    model.lock_rises.push_back($time);
  endtask

  task automatic wait_bunches(longint count);
    while (next_start < count) @(posedge clk);
  endtask

  function automatic bit quiet();
    if (accepted.size() > 0 || drain_column >= 0 || answers.size() > 0) return 1'b0;
    for (int r = 0; r < FINE_REGS; r++) if (pending[r].size() > 0 && pending[r][0].time_ps < edge_time(cycle)) return 1'b0;
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Tests

  task automatic test_sreset();
    wait_bunches(20);
    repeat (4) begin
      wait_cycles($urandom_range(300, 700));
      core_reset($urandom_range(2, 20));
    end
  endtask

  task automatic test_lock_loss();
    wait_bunches(20);
    repeat (3) begin
      wait_cycles($urandom_range(300, 600));
      lock_drop($urandom_range(20, 300), 1'b1);
    end
    wait_cycles($urandom_range(300, 600));
    lock_drop($urandom_range(4, 6), 1'b1);
  endtask

  // ---------------------------------------------------------------------------
  // Main

  task automatic require(string what, int count);
    $display("  cover %s: %0d", what, count);
    if (count == 0) fail($sformatf("cover point '%s' never reached", what));
  endtask

  // Print an unplanned count only once it is reached, because every printed cover point must be
  function automatic void show(string what, int count);
    if (count > 0) $display("  cover %s: %0d", what, count);
  endfunction

  function automatic void defaults();
    hit_bunches = 800;
    tail_bunches = 8;
    hit_permille = 35;
    edge_permille = 250;
    double_permille = 20;
    double_gap_max = 40_000;
    burst_permille = 5;
    bubble_permille = 50;
    double_bubble_permille = 300;
    bad_permille = 5;
    ref_bubble_permille = 30;
    ref_bad_permille = 0;
    blind_permille = 100;
    silent_permille = 10;
    silent_run_max = 3;
    accept_permille = 60;
    erase_min = 30;
    erase_max = 400;
    free_max = 20;
    gap_permille = 400;
    gap_max = 4;
    share_permille = 1000;
    msg_delay_min = 1;
    msg_delay_max = 6;
    clear_edge_permille = 0;
    reuse_lifo = 1'b0;
    sweep_bubbles = 1'b0;
    burst_spread = 1'b0;
    reserve_columns = 0;
    lead_hits = 0;
    skew_min = 0.0;
    skew_max = 6.0;
  endfunction

  // Bursts alone, every bunch with a message and a column, and the drain reading with no gap
  function automatic void store_load();
    hit_permille = 0;
    burst_permille = 0;
    erase_min = 20;
    erase_max = 40;
    gap_permille = 0;
    free_max = 0;
    blind_permille = 0;
    silent_permille = 0;
  endfunction

  function automatic void settings();
    case (test_name)
      "random": ;
      "edge_both_sides": begin
        edge_permille = 1000;
        hit_permille = 40;
        burst_permille = 0;
        bubble_permille = 200;
        ref_bubble_permille = 200;
        skew_min = 5.0;
        accept_permille = 200;
        share_permille = 250;
      end
      "burst_guard": begin
        store_load();
        hit_bunches = 170;
        burst_bunches.push_back(30);
        burst_bunches.push_back(80);
        burst_bunches.push_back(130);
        accept_permille = 200;
        reserve_columns = 2;
      end
      "drain_back_to_back": begin
        store_load();
        hit_bunches = 420;
        lead_hits = 12;
        for (int index = 40; index < 400; index += 64) burst_bunches.push_back(index);
        accept_permille = 300;
        reserve_columns = 4;
      end
      "clear_edge": begin
        hit_permille = 40;
        accept_permille = 150;
        share_permille = 250;
        burst_permille = 0;
        clear_edge_permille = 400;
      end
      "full_reg": begin
        hit_permille = 50;
        accept_permille = 150;
        share_permille = 250;
        double_permille = 700;
        double_gap_max = int'(6 * PERIOD);
        burst_permille = 0;
      end
      "lock_loss": begin
        accept_permille = 250;
        share_permille = 250;
      end
      "blind_bunches": begin
        blind_permille = 600;
        silent_permille = 60;
        silent_run_max = 4;
      end
      "column_reuse": begin
        accept_permille = 50;
        erase_min = 8;
        erase_max = 14;
        reuse_lifo = 1'b1;
        burst_permille = 15;
        gap_permille = 0;
        blind_permille = 0;
        silent_permille = 0;
      end
      "bubbles": begin
        bubble_permille = 800;
        double_bubble_permille = 400;
        bad_permille = 60;
        ref_bubble_permille = 300;
        ref_bad_permille = 20;
        sweep_bubbles = 1'b1;
        burst_permille = 0;
        accept_permille = 200;
        share_permille = 250;
      end
      "sreset": begin
        silent_permille = 20;
        accept_permille = 250;
        share_permille = 250;
      end
      "overload": begin
        hit_bunches = 400;
        burst_permille = 150;
        burst_spread = 1'b1;
        accept_permille = 300;
        gap_permille = 0;
      end
      default: begin
        $display("FAIL: unknown test %s", test_name);
        $fatal(1, "tb_fine_unit: unknown test");
      end
    endcase
  endfunction

  initial begin
    longint deadline;
    longint burst_complete;
    longint burst_read;
    longint burst_cycles;
    longint burst_drain_cycles;
    count_range_t bad_range;
    count_range_t no_bunch_range;
    int hits_total;
    int hits_latched;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    defaults();
    settings();

    // Clock phases of this run
    bunch_period = BUNCH_PERIOD - 100 + $urandom_range(200);
    first_edge_ps = 20 * PERIOD + $urandom_range(int'(BUNCH_PERIOD));
    ts_base = ts_t'($urandom);
    model = new(($urandom_range(1) ? 1.0 : -1.0) * (skew_min + real'($urandom_range(1000)) / 1000.0 * (skew_max - skew_min)),
                longint'(ps_of_units(real'($urandom_range(46_000)) / 1000.0 - 23.0)), bunch_period,
                first_edge_ps);
    $display("tb_fine_unit: test %s, DLL skew %0.2f units, reference skew %0d ps, bunch period %0d ps",
             test_name, model.phi, model.ref_skew, bunch_period);
    model.draw_taps();
    show_taps();

    // Pins and state
    errors = 0;
    worst_spread = 0;
    rst_n = 1'b0;
    reset_hold = 8;
    reset_request = 0;
    was_in_reset = 1'b0;
    epoch = 0;
    release_cycle = NEVER;
    fine_ready = '0;
    fine_taps = '0;
    coarse_rise = '0;
    coarse_fall = '0;
    fine_lock = test_name != "lock_loss";
    core_ts = ts_base - 1'b1;
    msg_valid = 1'b0;
    msg = '0;
    rd_req_valid = 1'b0;
    rd_req = '0;
    if (!fine_lock) model.lock_falls.push_back(0);
    for (int r = 0; r < FINE_REGS; r++) begin
      reg_full[r] = 1'b0;
      reg_edge[r] = null;
      reg_block_from[r] = -1;
      reg_block_until[r] = -1;
      reg_generation[r] = 0;
      reg_last_select[r] = -NEVER;
      reg_ready_fall[r] = -1;
    end
    for (int c = 0; c < COLUMNS; c++) begin
      col_owner[c] = -1;
      col_previous_owner[c] = -1;
      col_msg_cycle[c] = -1;
      col_done_seen[c] = 1'b0;
      col_timeout_reported[c] = 1'b0;
      free_columns.push_back(c);
    end
    drain_column = -1;
    request_active = 1'b0;
    message_driven = 1'b0;
    hits_enabled = 1'b1;
    locked_high_since = -1;
    bubble_turn = 0;

    // Run the traffic of the test
    if (test_name == "lock_loss") begin
      wait_cycles(60);
      #($urandom_range(1, int'(PERIOD) - 2));
      fine_lock = 1'b1;
      model.lock_rises.push_back($time);
    end
    case (test_name)
      "sreset": test_sreset();
      "lock_loss": test_lock_loss();
      default: ;
    endcase
    wait_bunches(hit_bunches);
    hits_enabled = 1'b0;
    wait_bunches(hit_bunches + tail_bunches);
    $display("tb_fine_unit: %0d bunches sent, waiting for the drain", next_start);
    deadline = cycle + 20_000;
    while (!quiet() && cycle < deadline) wait_cycles(1);
    wait_bunches(next_start + 6);
    if (!quiet()) fail("traffic did not settle");

    // Every edge that was latched has been read
    for (int r = 0; r < FINE_REGS; r++) begin
      if (reg_full[r] && reg_edge[r].latch_cycle < cycle - UNREAD_LIMIT) begin
        fail($sformatf("register %0d latched in cycle %0d and never read", r, reg_edge[r].latch_cycle));
      end
    end

    // Counters against the model
    bad_range = model.count_bad_taps();
    no_bunch_range = model.count_no_bunch();
    $display("o_cnt_bad_taps %0d, model %0d to %0d", bad_taps_seen, bad_range.sure,
             bad_range.sure + bad_range.unsure);
    $display("o_cnt_no_bunch %0d, model %0d to %0d", no_bunch_seen, no_bunch_range.sure,
             no_bunch_range.sure + no_bunch_range.unsure);
    $display("o_cnt_lock_loss %0d, expected %0d", lock_loss_seen, lock_loss_expected);
    if (bad_taps_seen < bad_range.sure || bad_taps_seen > bad_range.sure + bad_range.unsure)
      fail("o_cnt_bad_taps count outside the model's range");
    if (no_bunch_seen < no_bunch_range.sure || no_bunch_seen > no_bunch_range.sure + no_bunch_range.unsure)
      fail("o_cnt_no_bunch count outside the model's range");
    if (lock_loss_seen != lock_loss_expected) fail("o_cnt_lock_loss count differs");

    // Read ages and the figures of the bursts
    worst_read_age = 0;
    foreach (model.reads[i]) begin
      if (model.classify(model.reads[i]) == READ_NORMAL) begin
        longint age;
        age = model.reads[i].read_cycle + 3 - model.reads[i].latch_cycle;
        if (age > worst_read_age) worst_read_age = age;
      end
    end
    if (worst_read_age > FINE_AGE_MAX) fail($sformatf("read age %0d above %0d", worst_read_age, FINE_AGE_MAX));
    measure_writes();
    $display("%0d stamp writes, %0d matched to their hits, worst edge to write %0d cycles", writes_matched + writes_unmatched,
             writes_matched, worst_edge_to_write);

    // Without a lock loss or a core soft reset every write comes from a hit the model knows
    if (writes_unmatched > 0 && model.lock_falls.size() == 0 && model.reset_releases.size() == 1)
      fail($sformatf("%0d stamp writes match no hit", writes_unmatched));
    burst_complete = 0;
    burst_read = 0;
    burst_cycles = 0;
    burst_drain_cycles = 0;
    foreach (burst_bunches[i]) begin
      longint first_latch;
      longint last_read;
      longint later;
      first_latch = NEVER;
      last_read = 0;
      for (int ch = 0; ch < CHANNELS; ch++) begin
        for (int j = 0; j < model.hits[ch].size(); j++) begin
          fine_edge h;
          h = model.hits[ch][j];
          if (h.state == EDGE_LATCHED && h.time_ps > model.ref_edge_ps(burst_bunches[i] + 1) - 2 * PERIOD &&
              h.time_ps < model.ref_edge_ps(burst_bunches[i] + 1) + 2 * PERIOD) begin
            if (h.latch_cycle < first_latch) first_latch = h.latch_cycle;
            if (h.read_cycle > last_read) last_read = h.read_cycle;
          end
        end
      end
      later = burst_bunches[i] + 1;
      if (!done_cycle.exists(later)) begin
        fail($sformatf("burst after bunch %0d: the later bunch was never complete", burst_bunches[i]));
      end else begin
        if (done_cycle[later] - first_latch > burst_complete) burst_complete = done_cycle[later] - first_latch;

        // Count the cycles in which the drain wanted the port until the burst was complete
        for (longint k = first_latch; k < done_cycle[later] && k < drain_trace.size(); k++) begin
          burst_cycles++;
          burst_drain_cycles += drain_trace[k];
        end
      end
      if (last_read - first_latch > burst_read) burst_read = last_read - first_latch;
    end

    hits_total = 0;
    hits_latched = 0;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      for (int j = 0; j < model.hits[ch].size(); j++) begin
        hits_total++;
        if (model.hits[ch][j].state == EDGE_LATCHED) hits_latched++;
        if (j > 0 && model.hits[ch][j].state == EDGE_LATCHED && model.hits[ch][j-1].state == EDGE_LATCHED &&
            bunch_of(model.hits[ch][j]) == bunch_of(model.hits[ch][j-1])) cover_second_in_bunch++;
        if (model.hits[ch][j].state == EDGE_LATCHED && !model.hits[ch][j].taps_valid &&
            model.classify(model.hits[ch][j]) == READ_NORMAL) cover_bad_reads++;
      end
    end
    foreach (model.bunches[n]) begin
      if (model.bunches[n].reference.state != EDGE_LATCHED || !model.bunches[n].reference.taps_valid)
        cover_no_reference++;
    end
    foreach (model.reads[i]) begin
      fine_edge h;
      fine_outcome outcome;
      h = model.reads[i];
      if (h.register == FINE_REF) continue;
      if (read_after_fall(h) && model.classify(h) == READ_NORMAL) cover_read_after_fall++;
      if (discarded_after_fall(h)) cover_discarded_after_fall++;
      if (near_relock(h, 1'b0)) cover_relock_window++;
      if (near_release(h, 1'b0)) cover_reset_window++;
      outcome = model.judge(h);
      if (outcome.blind_only) cover_blind_in_range++;
      if (outcome.past_missing_taken) cover_past_missing_taken++;
      if (outcome.past_missing_counted) cover_past_missing_counted++;
      if (outcome.late) cover_late_hits++;
    end
    $display("%0d bunches, %0d hits, %0d latched, %0d reads, %0d stamps and %0d empty entries checked, %0d unsure",
             model.bunches.size(), hits_total, hits_latched, model.reads.size(), cover_stamps, cover_empty,
             cover_unsure);
    $display("worst read age %0d cycles, decoded times at most %0d units from the phase of equal taps", worst_read_age,
             worst_spread);

    // Cover points of the run
    require("stamps read back", cover_stamps);
    require("entries read back empty", cover_empty);
    show("unsure entries", cover_unsure);
    show("stamps in the guard before the edge", cover_guard_before);
    show("stamps in the guard after the next edge", cover_guard_after);
    show("edges lost while full", cover_lost_full);
    show("edges lost in a clear", cover_lost_clear);
    show("edges lost under 0.3 ns after a clear", cover_lost_after_clear);
    show("edges latched within a period of a clear", cover_latched_after_clear);
    show("ready low for less than a period", cover_short_ready_low);
    show("bad tap patterns read", cover_bad_reads);
    show("bunches without a reference", cover_no_reference);
    show("blind bunches", cover_blind);
    show("bunches without a message", cover_no_message);
    show("second edge of a channel in a bunch", cover_second_in_bunch);
    show("read requests back to back", cover_back_to_back);
    show("read cycles lost to the writes", cover_lost_turns);
    show("reference selected one slot late", cover_reference_late);
    show("hits with only blind candidates in range", cover_blind_in_range);
    show("hits taken past a missing reference", cover_past_missing_taken);
    show("hits counted past a missing reference", cover_past_missing_counted);
    show("hits read normally after the lock fell", cover_read_after_fall);
    show("hits discarded after the lock fell", cover_discarded_after_fall);
    show("stamps of hits read after the lock fell", cover_stamp_after_fall);
    show("edges latched in the relock window", cover_relock_window);
    show("stamps of edges latched after the relock window", cover_stamp_after_relock);
    show("edges latched in the window after a reset", cover_reset_window);
    show("stamps of edges latched after the reset window", cover_stamp_after_reset);
    show("hits counted 32 bunches late", cover_late_hits);
    show("columns completed by the bunch lag", cover_lag_completions);
    $display("worst completion lag %0d bunches", worst_done_lag);
    case (test_name)
      "random": begin
        require("stamps in the guard before the edge", cover_guard_before);
        require("stamps in the guard after the next edge", cover_guard_after);
        require("bad tap patterns read", cover_bad_reads);
        require("blind bunches", cover_blind);
        require("bunches without a message", cover_no_message);
        require("read cycles lost to the writes", cover_lost_turns);
      end
      "edge_both_sides": begin
        require("stamps in the guard before the edge", cover_guard_before);
        require("stamps in the guard after the next edge", cover_guard_after);
        require("stamps placed by the guard in the neighbouring bunch", cover_both_bunches);
      end
      "burst_guard", "drain_back_to_back": begin
        require("stamps placed by the guard in the neighbouring bunch", cover_both_bunches);
        require("read cycles lost to the writes", cover_lost_turns);
        require("read requests back to back", cover_back_to_back);
        $display("burst read within %0d cycles of its first edge and complete within %0d", burst_read, burst_complete);
        $display("drain requests in %0d of the %0d cycles from the first edge of each burst to its completion",
                 burst_drain_cycles, burst_cycles);
        if (writes_matched == 0) fail("no stamp write measured");
        $display("figure edge_to_write: %0d", worst_edge_to_write);
        $display("figure read_age: %0d", worst_read_age);
      end
      "clear_edge": begin
        require("edges lost in a clear", cover_lost_clear);
        require("edges lost under 0.3 ns after a clear", cover_lost_after_clear);
        require("edges latched within a period of a clear", cover_latched_after_clear);
        require("ready low for less than a period", cover_short_ready_low);
      end
      "full_reg": begin
        require("edges lost while full", cover_lost_full);
        require("second edge of a channel in a bunch", cover_second_in_bunch);
      end
      "lock_loss": begin
        require("lock losses", cover_lock_losses);
        require("hits read normally after the lock fell", cover_read_after_fall);
        require("hits discarded after the lock fell", cover_discarded_after_fall);
        require("stamps of hits read after the lock fell", cover_stamp_after_fall);
        require("edges latched in the relock window", cover_relock_window);
        require("stamps of edges latched after the relock window", cover_stamp_after_relock);
      end
      "blind_bunches": begin
        require("blind bunches", cover_blind);
        require("bunches without a message", cover_no_message);
        require("hits with only blind candidates in range", cover_blind_in_range);
      end
      "column_reuse": require("columns reopened before their bunch was complete", cover_reopen_early);
      "bubbles": begin
        for (int p = 0; p < FINE_TAPS; p++) require($sformatf("bubble at position %0d", p), cover_bubble_position[p]);
        require("double bubbles", cover_double_bubble);
        require("bad tap patterns read", cover_bad_reads);
        require("bunches without a reference", cover_no_reference);
        require("hits taken past a missing reference", cover_past_missing_taken);
        require("hits counted past a missing reference", cover_past_missing_counted);
      end
      "sreset": begin
        require("core soft resets", cover_soft_resets);
        require("requests in the first cycle after a reset", cover_first_request);
        require("messages in the first cycle after a reset", cover_first_message);
        require("columns emptied by a reset", cover_owner_cleared);
        require("edges latched in the window after a reset", cover_reset_window);
        require("stamps of edges latched after the reset window", cover_stamp_after_reset);
      end
      "overload": begin
        require("edges lost while full", cover_lost_full);
        require("read cycles lost to the writes", cover_lost_turns);
        $display("figure completion_lag: %0d", worst_done_lag);
      end
      default: ;
    endcase

    if (errors == 0) begin
      $display("PASS: tb_fine_unit %s", test_name);
    end else begin
      $display("FAIL: tb_fine_unit %s, %0d errors", test_name, errors);
      $error("tb_fine_unit failed");
    end
    $finish;
  end

endmodule
