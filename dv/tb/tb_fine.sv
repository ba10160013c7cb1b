// Interpolator of the analog half

module tb_fine
  import tb_cont_pkg::*;
(
    input  logic                 i_clk_core,
    input  logic                 i_clk_bx,
    input  logic                 i_rst_n,
    input  logic                 i_checks_on,
    input  int                   i_bunch,
    input  logic [ CHANNELS-1:0] i_disc,
    input  logic                 i_col_sel_en,
    input  logic                 i_running,
    input  logic                 i_rd_col_en,
    input  int                   i_read_bunch,
    input  logic [          6:0] i_fine_sel,
    input  logic                 i_fine_clear,
    input  logic [          6:0] i_fine_clear_sel,
    input  logic [          8:0] i_fine_count_rise,
    input  logic [          8:0] i_fine_count_fall,
    output logic [FINE_REGS-1:0] o_fine_ready,
    output logic [         31:0] o_fine_taps,
    output logic [          8:0] o_fine_coarse_rise,
    output logic [          8:0] o_fine_coarse_fall,
    output logic                 o_fine_lock,
    output int                   o_errors
);

  localparam int TAPS = 32;
  localparam int COUNT_MOD = 512;
  localparam int DETAILED_REPORTS = 10;

  // Analog timing in ps
  localparam int SELECT_TO_DATA_MAX = 1800;
  localparam int DATA_HOLD = 150;
  localparam int READY_MIN = 200;
  localparam int READY_MAX = 1000;
  localparam int CLEAR_TO_READY_MAX = 1000;
  localparam int LATCH_AFTER_CLEAR = 300;

  // Core cycles
  localparam int EDGE_TO_WRITE_BOUND = 320;
  localparam int HOLDOFF = 5;
  localparam int KNOWN_AFTER = 64;
  localparam int AGE_LIMIT = 512;
  localparam int DRIFT_CYCLES = 8;
  localparam int PASS_CYCLES = 100;
  localparam int SOFT_RESET_AFTER = 10000;

  // Clocks: the core period, the DLL's tap 0 against the count registers and the reference skew, in ps
  int core_ps = 2604;
  int dll_ps = 0;
  int skew_ps = 0;
  longint last_rise_ps = 0;
  longint first_rise_ps = -1;

  // Offset of each DLL tap from its place among equal taps in ps, tap 0 at the DLL skew
  int tap_offset_ps[TAPS];
  bit taps_given = 1'b0;

  // Registers: 0 to 63 the hit registers, 64 the reference
  bit latched[FINE_REGS];
  longint latch_ps[FINE_REGS];
  int latch_bunch[FINE_REGS];
  logic [31:0] held_taps[FINE_REGS];
  logic [8:0] held_rise[FINE_REGS];
  logic [8:0] held_fall[FINE_REGS];
  longint blocked_until[FINE_REGS];
  longint clear_start[FINE_REGS];
  int ready_id[FINE_REGS];
  longint last_clear_cycle[FINE_REGS];
  int age[FINE_REGS];
  bit age_reported[FINE_REGS];

  // Bubbles for the coming edges of each channel and the next reference edge
  longint flip_time[CHANNELS][$];
  logic [31:0] flip_mask[CHANNELS][$];
  logic [31:0] reference_flips = '0;
  longint next_reference_ps = 0;
  longint last_reference_ps = -1_000_000;

  // Lock and the windows in which the block reads without keeping
  longint lock_fall_ps = -1;
  bit lock_level = 1'b1;
  longint pass_until_cycle = 0;

  // Pins sampled after each rising core edge
  longint cycle = 0;
  logic [6:0] previous_sel = '0;
  int previous_count = -1;
  int zero_counts = 0;
  bit core_reset = 1'b1;
  int rst_cycles = 0;
  int data_sel = -1;
  int data_id = 0;
  int converting_bunch = -1;
  bit fall_cleared = 1'b0;

  // Bunch starts, for the columns of the conversions
  longint bunch_start[int];
  int guard_hits[longint];

  // Latch and clear cycles of every read of a hit register, for the edge to write of its stamps
  longint latch_cycle[FINE_REGS];
  longint read_latch_cycle[CHANNELS][$];
  longint read_clear_cycle[CHANNELS][$];
  longint worst_read_age = 0;
  int aged_reads = 0;
  longint burst_reference_ps[$];

  // Counts and cover points
  int latches = 0;
  int reads = 0;
  int empty_reads = 0;
  int cover_full_reg = 0;
  int cover_edge_in_clear = 0;
  int cover_clear_edge = 0;
  int cover_burst_guard = 0;
  int cover_lock_loss = 0;
  int cover_ready_at_reset_exit = 0;
  int cover_edge_at_reset_exit = 0;
  int cover_drain_wait = 0;
  int cover_hit_without_column = 0;
  int cover_hit_before_bunch_edge = 0;
  int cover_hit_after_bunch_edge = 0;
  int cover_relock = 0;
  int cover_bunch_sreset_first_hit = 0;
  int cover_rst_n_in_traffic = 0;
  longint reset_exit_ps = -1_000_000;

  // Rising bunch edges, a bunch soft reset waiting for its first column, and latches since i_rst_n
  longint last_bunch_edge_ps = -1_000_000;
  bit bunch_sreset_pending = 1'b0;
  bit bunch_sreset_gap = 1'b0;
  int bunch_sreset_first = -1;
  int hits_in_bunch[int];
  int latches_since_reset = 0;
  bit random_start = 1'b0;

  initial begin
    o_fine_ready = '0;
    o_fine_taps = '0;
    o_fine_coarse_rise = '0;
    o_fine_coarse_fall = '0;
    o_fine_lock = 1'b1;
    o_errors = 0;
    foreach (latched[register]) begin
      latched[register] = 1'b0;
      blocked_until[register] = 0;
      last_clear_cycle[register] = -HOLDOFF;
      held_taps[register] = 32'hFFFE_0001;
      held_rise[register] = '0;
      held_fall[register] = '0;
    end
  end

  function automatic longint now_ps();
    return longint'($realtime * 1000.0);
  endfunction

  function automatic void error(string text);
    o_errors++;
    if (o_errors <= DETAILED_REPORTS) $display("ERROR %0t bunch %0d: interpolator: %s", $realtime, i_bunch, text);
    else if (o_errors == DETAILED_REPORTS + 1)
      $display("ERROR %0t: interpolator: further errors counted only", $realtime);
  endfunction

  // Set the clock phases of the case; a run without them takes random skews within the specified bounds
  function automatic void configure(int core_period_ps, int dll_skew_ps, int reference_skew_ps);
    core_ps = core_period_ps;
    dll_ps = dll_skew_ps;
    skew_ps = reference_skew_ps;
    $display("tb_fine: core period %0d ps, DLL skew %0d ps, reference skew %0d ps", core_ps, dll_ps, skew_ps);
  endfunction

  function automatic void set_skew(int value);
    skew_ps = value;
  endfunction

  // Take the tap offsets of a taps line: bunch, keyword and one offset in ps per tap
  function automatic void set_taps(string text);
    int values[$];
    int fields = 0;
    int start = -1;
    string listed = "";
    for (int index = 0; index <= text.len(); index++) begin
      bit blank = index == text.len() || text[index] inside {" ", "\t", "\n", "\r"};
      if (!blank && start < 0) start = index;
      if (blank && start >= 0) begin
        int value;
        if (fields >= 2 && $sscanf(text.substr(start, index - 1), "%d", value) == 1) values.push_back(value);
        fields++;
        start = -1;
      end
    end
    if (values.size() != TAPS || fields != TAPS + 2 || values[0] != 0) begin
      error($sformatf("taps line with %0d offsets, tap 0 at %0d ps: '%s'", values.size(), values.size() > 0 ?
                      values[0] : 0, text));
      return;
    end

    // Check that every tap lies within one unit of its place and rises after the one before
    foreach (values[tap]) begin
      if (values[tap] * TAPS >= core_ps || -values[tap] * TAPS >= core_ps)
        error($sformatf("DLL tap %0d lies %0d ps from its place, one unit or more", tap, values[tap]));
      if (tap > 0 && TAPS * (values[tap] - values[tap-1]) <= -core_ps)
        error($sformatf("DLL tap %0d rises no later than tap %0d", tap, tap - 1));
      tap_offset_ps[tap] = values[tap];
      listed = {listed, $sformatf(" %0d", values[tap])};
    end
    taps_given = 1'b1;
    $display("tb_fine: DLL tap offsets%s ps", listed);
  endfunction

  function automatic void set_reference_flips(logic [31:0] flips);
    reference_flips = flips;
  endfunction

  // Bubbles of the edge that a channel's pulse will start at or shortly after a time
  function automatic void set_flips(int channel, longint time_ps, logic [31:0] flips);
    flip_time[channel].push_back(time_ps);
    flip_mask[channel].push_back(flips);
  endfunction

  function automatic logic [31:0] take_flips(int channel, longint time_ps);
    logic [31:0] flips = '0;
    while (flip_time[channel].size() > 0 && flip_time[channel][0] <= time_ps) begin
      if (time_ps - flip_time[channel][0] < 4 * core_ps) flips = flip_mask[channel][0];
      void'(flip_time[channel].pop_front());
      void'(flip_mask[channel].pop_front());
    end
    return flips;
  endfunction

  // Drive the lock pin after a delay
  task automatic set_lock(realtime delay, logic level);
    fork
      begin
        #(delay);
        if (!level && o_fine_lock && i_rst_n) cover_lock_loss++;
        if (level && !o_fine_lock && i_rst_n) cover_relock++;
        if (!level && o_fine_lock) lock_fall_ps = now_ps();
        o_fine_lock = level;
        lock_level = level;
        $display("%0t bunch %0d: i_fine_lock %0b", $realtime, i_bunch, level);
      end
    join_none
  endtask

  // Taps of the DLL at a time, each tap high for half a period from its own delay, or the clean pattern of a
  // random phase while the DLL drifts. The bubbles are placed against the phase of equal taps.
  function automatic logic [31:0] dll_taps(longint time_ps, logic [31:0] flips);
    longint since_rise = ((time_ps - last_rise_ps - longint'(dll_ps)) % core_ps + core_ps) % core_ps;
    int phase = int'((TAPS * since_rise) / core_ps);
    logic [31:0] taps = '0;
    logic [31:0] moved = '0;
    if (!lock_level && time_ps >= lock_fall_ps + DRIFT_CYCLES * core_ps) begin
      phase = $urandom_range(TAPS - 1);
      for (int tap = 0; tap < TAPS; tap++) if ((phase - tap + TAPS) % TAPS < TAPS / 2) taps[tap] = 1'b1;
    end else begin
      for (int tap = 0; tap < TAPS; tap++) begin
        longint since_tap = TAPS * since_rise - longint'(tap) * core_ps - TAPS * longint'(tap_offset_ps[tap]);
        since_tap = (since_tap % (TAPS * core_ps) + TAPS * core_ps) % (TAPS * core_ps);
        if (since_tap < TAPS * core_ps / 2) taps[tap] = 1'b1;
      end
    end
    for (int offset = 0; offset < TAPS; offset++) moved[(phase+offset)%TAPS] = flips[offset];
    return taps ^ moved;
  endfunction

  // Core cycle of a time, counted from the first rising core edge; a time on an edge starts its cycle
  function automatic longint cycle_of(longint time_ps);
    return (time_ps - first_rise_ps) / core_ps;
  endfunction

  // Latch a register at an edge unless it is full, being cleared or within 0.3 ns after its clear
  function automatic void latch(int register, logic [31:0] flips);
    longint time_ps = now_ps();
    if (latched[register]) begin
      if (register < FINE_REF) cover_full_reg++;
      return;
    end
    if (time_ps < blocked_until[register]) begin
      if (register < FINE_REF) cover_edge_in_clear++;
      return;
    end
    if (register < FINE_REF && time_ps < blocked_until[register] + core_ps) cover_clear_edge++;
    latched[register] = 1'b1;
    latches++;
    latch_ps[register] = time_ps;
    latch_cycle[register] = cycle_of(time_ps);
    latch_bunch[register] = i_bunch;
    age[register] = 0;
    age_reported[register] = 1'b0;
    held_taps[register] = dll_taps(time_ps, flips);
    held_rise[register] = i_fine_count_rise;
    held_fall[register] = i_fine_count_fall;
    ready_id[register]++;
    if (register < FINE_REF) count_hit(time_ps);
    fork
      raise_ready(register, ready_id[register]);
    join_none
  endfunction

  // Raise a ready line 0.2 ns to 1 ns after its latch
  task automatic raise_ready(int register, int id);
    #($urandom_range(READY_MAX, READY_MIN) * 1ps);
    if (id != ready_id[register]) return;
    o_fine_ready[register] = 1'b1;
    if (data_sel == register) drive_data(register);
  endtask

  // Cover points of a hit edge
  function automatic void count_hit(longint time_ps);
    longint reference = -1;
    if (time_ps - last_reference_ps < core_ps) reference = last_reference_ps;
    else if (next_reference_ps - time_ps < core_ps) reference = next_reference_ps;
    if (reference >= 0) begin
      guard_hits[reference] = guard_hits.exists(reference) ? guard_hits[reference] + 1 : 1;
      if (guard_hits[reference] == CHANNELS) begin
        cover_burst_guard++;
        burst_reference_ps.push_back(reference);
      end
    end
    if (i_running && !i_col_sel_en) cover_hit_without_column++;
    if (time_ps - reset_exit_ps <= core_ps) cover_edge_at_reset_exit++;
    if (time_ps - last_bunch_edge_ps < core_ps) cover_hit_after_bunch_edge++;
    if (last_bunch_edge_ps + longint'(BUNCH_PERIOD / 1ps) - time_ps < core_ps) cover_hit_before_bunch_edge++;
    if (i_bunch == bunch_sreset_first) cover_bunch_sreset_first_hit++;
    if (bunch_sreset_pending) hits_in_bunch[i_bunch] = hits_in_bunch.exists(i_bunch) ? hits_in_bunch[i_bunch] + 1 : 1;
    latches_since_reset++;
  endfunction

  // A bunch soft reset takes the column selects away until its handshake ends
  function automatic void soft_reset_written(logic [1:0] bits);
    if (bits[0]) begin
      bunch_sreset_pending = 1'b1;
      bunch_sreset_gap = 1'b0;
    end
  endfunction

  // Clear a register in the cycle that starts at an edge, with its ready line falling within 1 ns
  function automatic void clear(int register, longint edge_ps);
    if (latched[register] && latch_ps[register] < edge_ps && o_fine_ready[register]) note_read(register, edge_ps);
    if (latched[register] && latch_ps[register] >= edge_ps) begin
      latched[register] = 1'b0;
      cover_edge_in_clear++;
    end
    latched[register] = 1'b0;
    blocked_until[register] = edge_ps + core_ps + LATCH_AFTER_CLEAR;
    clear_start[register] = edge_ps;
    ready_id[register]++;
    fork
      drop_ready(register, ready_id[register]);
    join_none
  endfunction

  task automatic drop_ready(int register, int id);
    #($urandom_range(CLEAR_TO_READY_MAX, 1) * 1ps);
    if (id != ready_id[register]) return;
    o_fine_ready[register] = 1'b0;
  endtask

  // Read age of a read that keeps its data, from the latch cycle to three cycles after the select
  function automatic void note_read(int register, longint clear_ps);
    longint clear_cycle = cycle_of(clear_ps);
    longint age;
    if (register < FINE_REF) begin
      read_latch_cycle[register].push_back(latch_cycle[register]);
      read_clear_cycle[register].push_back(clear_cycle);
    end
    if (discarding() || !i_checks_on || core_reset) return;
    aged_reads++;
    age = clear_cycle + 2 - latch_cycle[register];
    if (age > worst_read_age) worst_read_age = age;
  endfunction

  // Drive the held data of a register, the last latched values for an empty one
  function automatic void drive_data(int register);
    o_fine_taps = held_taps[register];
    o_fine_coarse_rise = held_rise[register];
    o_fine_coarse_fall = held_fall[register];
  endfunction

  // Unknown data from the hold time to a random select-to-data delay, then the selected register
  task automatic select_data(int register, int id);
    int delay = $urandom_range(SELECT_TO_DATA_MAX, DATA_HOLD);
    #(DATA_HOLD * 1ps);
    if (id != data_id) return;
    o_fine_taps = 'x;
    o_fine_coarse_rise = 'x;
    o_fine_coarse_fall = 'x;
    #((delay - DATA_HOLD) * 1ps);
    if (id != data_id) return;
    data_sel = register;
    if (register <= FINE_REF) drive_data(register);
  endtask

  // Whether the block may read a register without keeping it: lock low, or a discard pass after a relock or reset
  function automatic bit discarding();
    return !lock_level || cycle < pass_until_cycle;
  endfunction

  // Reference register at the rising bunch edge plus the skew, scheduled half a bunch ahead
  always @(negedge i_clk_bx) begin
    logic [31:0] flips;
    int delay;
    #1ps;
    flips = reference_flips;
    reference_flips = '0;
    delay = int'(BUNCH_PERIOD / 1ps) / 2 - 1 + skew_ps;
    next_reference_ps = now_ps() + delay;
    fork
      begin
        #(delay * 1ps);
        last_reference_ps = now_ps();
        latch(FINE_REF, flips);
      end
    join_none
  end

  // Hit registers at the leading edges of the discriminators
  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_hit
    always @(posedge i_disc[channel]) latch(channel, take_flips(channel, now_ps()));
  end

  always @(i_bunch) bunch_start[i_bunch] = now_ps();

  always @(posedge i_clk_bx) last_bunch_edge_ps = now_ps();

  // Find the first bunch with a column after a bunch soft reset, once its selects have stopped
  always @(negedge i_clk_bx) begin
    if (bunch_sreset_pending && i_running && !i_col_sel_en) bunch_sreset_gap = 1'b1;
    if (bunch_sreset_pending && bunch_sreset_gap && i_col_sel_en) begin
      bunch_sreset_pending = 1'b0;
      bunch_sreset_first = i_bunch;
      if (hits_in_bunch.exists(i_bunch)) cover_bunch_sreset_first_hit += hits_in_bunch[i_bunch];
      hits_in_bunch.delete();
      $display("%0t bunch %0d: first column after a bunch soft reset", $realtime, i_bunch);
    end
  end

  // Count i_rst_n pulled while edges arrive
  always @(negedge i_rst_n) begin
    if (i_checks_on && latches_since_reset > 0) cover_rst_n_in_traffic++;
    latches_since_reset = 0;
  end

  // Note a random register state that shows at the pins before the first release of i_rst_n
  always @(posedge i_clk_core) begin
    if (!i_checks_on && !$isunknown(i_fine_count_rise) && i_fine_count_rise != '0) random_start = 1'b1;
  end

  // Pins as the block drives them from each core edge on, taken in the same time step after the edge's
  // register updates rather than a picosecond later, which would add a time step to every core cycle
  clocking core_rise @(posedge i_clk_core);
    default input #0;
    input i_fine_sel, i_fine_clear, i_fine_clear_sel, i_fine_count_rise, i_rd_col_en, i_read_bunch;
  endclocking

  clocking core_fall @(negedge i_clk_core);
    default input #0;
    input i_fine_count_rise, i_fine_count_fall;
  endclocking

  // Core cycle: the pins that the block drives during the cycle that starts at this edge
  always @(core_rise) begin
    longint edge_ps;
    logic [6:0] sel;
    logic clear_now;
    logic [6:0] clear_sel;
    logic [8:0] count_rise;
    int count;
    edge_ps = now_ps();
    last_rise_ps = edge_ps;
    if (first_rise_ps < 0) first_rise_ps = edge_ps;
    cycle++;
    sel = core_rise.i_fine_sel;
    clear_now = core_rise.i_fine_clear;
    clear_sel = core_rise.i_fine_clear_sel;
    count_rise = core_rise.i_fine_count_rise;
    rst_cycles = i_rst_n ? rst_cycles + 1 : 0;
    if (core_rise.i_rd_col_en === 1'b1) converting_bunch = core_rise.i_read_bunch;

    // Detect the core reset from the count, which stays 0 while the core is in reset
    count = $isunknown(count_rise) ? -1 : int'(gray_to_binary(count_rise));
    zero_counts = count == 0 ? zero_counts + 1 : 0;
    if (zero_counts >= 2 && !core_reset) begin
      core_reset = 1'b1;
      $display("%0t bunch %0d: interpolator count held at 0, core in reset", $realtime, i_bunch);
    end
    if (core_reset && count > 0) begin
      core_reset = 1'b0;
      pass_until_cycle = cycle + PASS_CYCLES;

      // Count the exits of a soft reset, long after i_rst_n
      if (rst_cycles > SOFT_RESET_AFTER) begin
        reset_exit_ps = edge_ps;
        foreach (latched[register]) begin
          if (latched[register]) cover_ready_at_reset_exit++;
          if (latched[register] && register < FINE_REF && latch_ps[register] >= edge_ps - core_ps)
            cover_edge_at_reset_exit++;
        end
      end
      $display("%0t bunch %0d: interpolator count running, core out of reset", $realtime, i_bunch);
    end
    if (!lock_level) pass_until_cycle = cycle + PASS_CYCLES;
    if (fall_cleared && count != 0) error("o_fine_count_fall cleared while the core left no reset");
    fall_cleared = 1'b0;

    // Pin protocol
    if (i_checks_on && rst_cycles > KNOWN_AFTER) begin
      if ($isunknown({sel, clear_now, clear_sel, count_rise}))
        error("unknown interpolator select, clear or count");
      else begin
        if (sel > FINE_REF) error($sformatf("o_fine_sel selects register %0d", sel));
        if (!core_reset && previous_count >= 0 && count != (previous_count + 1) % COUNT_MOD && count != 0)
          error($sformatf("o_fine_count_rise steps from %0d to %0d", previous_count, count));
        if (clear_now) check_clear(clear_sel, edge_ps);
      end
    end
    previous_count = count;

    // Clear, then the data of this cycle's select
    if (clear_now === 1'b1 && clear_sel <= FINE_REF) begin
      reads++;
      clear(int'(clear_sel), edge_ps);
      last_clear_cycle[clear_sel] = cycle;
    end
    previous_sel = sel;
    data_id++;
    fork
      select_data($isunknown(sel) ? FINE_REGS : int'(sel), data_id);
    join_none

    // Read age of every held register while the core runs
    if (!core_reset) begin
      foreach (latched[register]) begin
        if (!latched[register]) continue;
        age[register]++;
        if (age[register] > AGE_LIMIT && !age_reported[register] && i_checks_on) begin
          age_reported[register] = 1'b1;
          error($sformatf("register %0d latched at %0d ps not read within %0d core cycles", register,
                          latch_ps[register], AGE_LIMIT));
        end
      end
    end
  end

  // A clear follows the select of the previous cycle, once per read, outside the hold-off
  function automatic void check_clear(logic [6:0] register, longint edge_ps);
    if (register != previous_sel)
      error($sformatf("o_fine_clear_sel %0d does not trail o_fine_sel %0d of the previous cycle", register,
                      previous_sel));
    if (register > FINE_REF) begin
      error($sformatf("o_fine_clear_sel clears register %0d", register));
      return;
    end
    if (cycle - last_clear_cycle[register] < HOLDOFF)
      error($sformatf("register %0d cleared again %0d cycles after its last clear, within the hold-off", register,
                      cycle - last_clear_cycle[register]));
    if (latched[register] && latch_ps[register] < edge_ps && o_fine_ready[register]) return;
    empty_reads++;
    if (!discarding())
      error($sformatf("register %0d read and cleared %s", register,
                      latched[register] ? "before its latched data was stable" : "without a latched edge"));
  endfunction

  // The fall count is the rise count taken at the falling edge. Entering the core reset, the fall count may
  // clear half a cycle before the rise count, so a fall count of 0 is checked at the next rising edge.
  always @(core_fall) begin
    fall_cleared = 1'b0;
    if (i_checks_on && rst_cycles > KNOWN_AFTER && core_fall.i_fine_count_fall !== core_fall.i_fine_count_rise) begin
      if (core_fall.i_fine_count_fall === '0) fall_cleared = 1'b1;
      else
        error($sformatf("o_fine_count_fall %03x differs from o_fine_count_rise %03x", core_fall.i_fine_count_fall,
                        core_fall.i_fine_count_rise));
    end
  end

  // A conversion whose charge run ends while a register of its bunch still waits must hold its drain. The
  // column's bunch is taken in the cycles before, because the read select may change at the same edge.
  always @(negedge i_rd_col_en) begin
    bit waiting;
    waiting = 1'b0;
    if (converting_bunch >= 0) begin
      for (int register = 0; register < FINE_REF; register++)
        if (latched[register] && latch_bunch[register] == converting_bunch) waiting = 1'b1;
      if (!bunch_start.exists(converting_bunch + 2)) waiting = 1'b1;
      else if (now_ps() < bunch_start[converting_bunch+2] + skew_ps + 2 * core_ps) waiting = 1'b1;
    end
    if (waiting) cover_drain_wait++;
  end

  // Each binary bit is the XOR of the Gray bits at and above it
  function automatic logic [8:0] gray_to_binary(logic [8:0] code);
    logic [8:0] value = code;
    value ^= value >> 1;
    value ^= value >> 2;
    value ^= value >> 4;
    value ^= value >> 8;
    return value;
  endfunction

  // Forget the bunch starts after the stimulus is replayed
  function automatic void restart();
    bunch_start.delete();
    guard_hits.delete();
  endfunction

  function automatic void finish();
    $display("tb_fine: %0d latches, %0d reads and clears, %0d of them discarding reads of empty registers", latches,
             reads, empty_reads);
    $display("tb_fine: stamps %0d exact, %0d within one unit, %0d time fields with alternatives", fine_stamps_exact,
             fine_stamps_near, fine_open_fields);
`ifndef GR_GATES
    if (taps_given) measure_writes();
`endif
  endfunction

`ifndef GR_GATES
  // Match every stamp write at the store's port to the latest read of its channel before it, and print the
  // worst edge to write and read age. The cases keep a channel quiet long after a hit, so the match is its hit.
  function automatic void measure_writes();
    int next_read[CHANNELS];
    longint worst_edge_to_write = 0;
    int matched = 0;
    int unmatched = 0;
    foreach (fine_probe_pkg::writes[index]) begin
      int channel = int'(fine_probe_pkg::writes[index].wr.ch);
      longint write_cycle = cycle_of(fine_probe_pkg::writes[index].time_ps);
      while (next_read[channel] < read_clear_cycle[channel].size() &&
             read_clear_cycle[channel][next_read[channel]] < write_cycle)
        next_read[channel]++;
      if (next_read[channel] == 0) begin
        unmatched++;
        continue;
      end
      matched++;
      if (write_cycle - read_latch_cycle[channel][next_read[channel]-1] > worst_edge_to_write)
        worst_edge_to_write = write_cycle - read_latch_cycle[channel][next_read[channel]-1];
    end
    $display("tb_fine: %0d stamp writes, %0d matched to a hit read before them, worst edge to write %0d cycles",
             matched + unmatched, matched, worst_edge_to_write);
    $display("tb_fine: %0d reads kept, worst read age %0d cycles", aged_reads, worst_read_age);
    foreach (burst_reference_ps[index]) show_contention(burst_reference_ps[index]);
    if (matched == 0) return;
    $display("figure edge_to_write: %0d", worst_edge_to_write);
    $display("figure read_age: %0d", worst_read_age);
  endfunction

  function automatic bit in_window(longint time_ps, longint from_ps, longint until_ps);
    return time_ps >= from_ps && time_ps < until_ps;
  endfunction

  // Drain requests and waiting writes at the store's port from a burst's reference edge to the bound of its writes
  function automatic void show_contention(longint reference_ps);
    longint until_ps = reference_ps + longint'(EDGE_TO_WRITE_BOUND) * core_ps;
    int drains = 0;
    int waits = 0;
    int writes = 0;
    foreach (fine_probe_pkg::drain_ps[index])
      drains += int'(in_window(fine_probe_pkg::drain_ps[index], reference_ps, until_ps));
    foreach (fine_probe_pkg::wait_ps[index])
      waits += int'(in_window(fine_probe_pkg::wait_ps[index], reference_ps, until_ps));
    foreach (fine_probe_pkg::writes[index])
      writes += int'(in_window(fine_probe_pkg::writes[index].time_ps, reference_ps, until_ps));
    $display("tb_fine: burst at %0d ps, %0d writes, %0d drain requests and %0d waiting writes in the next %0d cycles",
             reference_ps, writes, drains, waits, EDGE_TO_WRITE_BOUND);
  endfunction
`endif

  final begin
    $display("  cover fine_full_reg: %0d", cover_full_reg);
    $display("  cover fine_edge_in_clear: %0d", cover_edge_in_clear);
    $display("  cover fine_clear_edge: %0d", cover_clear_edge);
    $display("  cover fine_burst_guard: %0d", cover_burst_guard);
    $display("  cover fine_lock_loss: %0d", cover_lock_loss);
    $display("  cover fine_ready_at_reset_exit: %0d", cover_ready_at_reset_exit);
    $display("  cover fine_edge_at_reset_exit: %0d", cover_edge_at_reset_exit);
    $display("  cover fine_latency1_drain_wait: %0d", cover_drain_wait);
    $display("  cover fine_hit_without_column: %0d", cover_hit_without_column);
    $display("  cover fine_stamp_before_reference: %0d", fine_stamps_before);
    $display("  cover fine_stamp_after_next_reference: %0d", fine_stamps_beyond);
    $display("  cover fine_time_src_both_ways: %0d",
             fine_source_rises < fine_source_falls ? fine_source_rises : fine_source_falls);
    show("fine_hit_before_bunch_edge", cover_hit_before_bunch_edge);
    show("fine_hit_after_bunch_edge", cover_hit_after_bunch_edge);
    show("fine_relock", cover_relock);
    show("fine_bunch_sreset_first_hit", cover_bunch_sreset_first_hit);
    show("fine_rst_n_in_traffic", cover_rst_n_in_traffic);
    show("fine_stamp_checked", fine_stamps_exact + fine_stamps_near);
    show("fine_counters_read", fine_counters_read());
    show("fine_stamp_after_random_start", random_start ? fine_stamps_exact + fine_stamps_near : 0);
  end

  // Print a cover point only once it is reached, because every printed point must be reached over the runs
  function automatic void show(string name, int count);
    if (count > 0) $display("  cover %s: %0d", name, count);
  endfunction

  function automatic int fine_counters_read();
    int count = 0;
    foreach (fine_counter_checked[index]) count += int'(fine_counter_checked[index]);
    return count;
  endfunction

endmodule
