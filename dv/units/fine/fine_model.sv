// Fine time stamp reference model

package fine_model_pkg;

  import gr_pkg::*;

  localparam longint PERIOD = 2604;
  localparam longint HALF = PERIOD / 2;
  localparam real UNIT = PERIOD / 32.0;
  localparam int HIT_REGS = 64;
  localparam int GUARD = FINE_GUARD;

  // Hits this close to a guard or range limit may go either way
  localparam int LIMIT_MARGIN = 1;

  // A read this many cycles before a reset or a lock fall may lose its placement
  localparam int PLACE_SPAN = 100;

  typedef enum int {
    SURE_NO,
    SURE_YES,
    UNSURE
  } verdict_e;

  typedef enum int {
    READ_NONE,
    READ_NORMAL,
    READ_DISCARDED,
    READ_UNSURE
  } read_e;

  typedef enum int {
    EDGE_PENDING,
    EDGE_LATCHED,
    EDGE_LOST_FULL,
    EDGE_LOST_CLEAR
  } edge_state_e;

  typedef enum int {
    MSG_NONE,
    MSG_BLIND,
    MSG_COLUMN
  } msg_e;

  typedef struct {
    longint sure;
    longint unsure;
  } count_range_t;

  // Clean tap pattern of a phase
  function automatic fine_taps_t tap_pattern(int phase);
    fine_taps_t taps;
    for (int k = 0; k < FINE_TAPS; k++) taps[k] = ((phase - k) & 31) < 16;
    return taps;
  endfunction

  // Rotate a mask given relative to the first 0 tap after the phase
  function automatic fine_taps_t place_flips(fine_taps_t relative, int phase);
    fine_taps_t flips;
    for (int r = 0; r < FINE_TAPS; r++) flips[(phase + 1 + r) & 31] = relative[r];
    return flips;
  endfunction

  // Decode the phase by the majority filter
  function automatic bit decode_taps(fine_taps_t taps, output int phase);
    fine_taps_t filtered;
    int ones;
    int transitions;
    phase = 0;
    ones = 0;
    transitions = 0;
    for (int k = 0; k < FINE_TAPS; k++) begin
      int votes;
      votes = int'(taps[(k+31)&31]) + int'(taps[k]) + int'(taps[(k+1)&31]);
      filtered[k] = votes >= 2;
    end
    for (int k = 0; k < FINE_TAPS; k++) begin
      ones += int'(filtered[k]);
      if (filtered[k] && !filtered[(k+1)&31]) begin
        transitions++;
        phase = k;
      end
    end
    return transitions == 1 && ones >= FINE_RUN_MIN && ones <= FINE_RUN_MAX;
  endfunction

  function automatic fine_count_t gray(longint value);
    fine_count_t binary;
    binary = fine_count_t'(value);
    return binary ^ (binary >> 1);
  endfunction

  function automatic int gray_to_binary(fine_count_t code);
    fine_count_t binary;
    binary[FINE_COUNT_W-1] = code[FINE_COUNT_W-1];
    for (int i = FINE_COUNT_W - 2; i >= 0; i--) binary[i] = binary[i+1] ^ code[i];
    return int'(binary);
  endfunction

  function automatic longint edge_time(longint cycle);
    return HALF + cycle * PERIOD;
  endfunction

  function automatic longint cycle_at(longint when);
    longint offset;
    offset = when - HALF;
    if (offset < 0) return -1;
    return offset / PERIOD;
  endfunction

  function automatic int signed_stamp(fine_stamp_t stamp);
    return int'($signed(stamp));
  endfunction

  // One edge on a register, hit or reference
  class fine_edge;
    int register;
    longint bunch;
    longint time_ps;
    fine_taps_t flips;
    int bubble;
    bit garbage;
    edge_state_e state;
    fine_taps_t taps;
    bit taps_valid;
    longint ideal;
    longint t_model;
    longint latch_cycle;
    longint ready_time;
    longint read_cycle;
    fine_count_t count_rise;
    fine_count_t count_fall;

    function new(int register, longint time_ps, longint bunch);
      this.register = register;
      this.time_ps = time_ps;
      this.bunch = bunch;
      flips = '0;
      bubble = -1;
      garbage = 1'b0;
      state = EDGE_PENDING;
      taps = '0;
      taps_valid = 1'b0;
      ideal = 0;
      t_model = 0;
      latch_cycle = -1;
      ready_time = -1;
      read_cycle = -1;
      count_rise = '0;
      count_fall = '0;
    endfunction
  endclass

  // Expected entry of the store, with the hits it may come from. The entry is
  // valid for sure when some source is certain to be stored.
  class fine_expect;
    bit sure;
    bit valid;
    int stamps[$];
    fine_edge sources[$];

    function new();
      sure = 1'b1;
      valid = 1'b0;
    endfunction

    function bit accepts(bit seen_valid, int seen_stamp);
      if (!seen_valid) return !valid;
      if (sure && !valid) return 1'b0;
      foreach (stamps[i]) begin
        if (seen_stamp >= stamps[i] - 1 && seen_stamp <= stamps[i] + 1) return 1'b1;
      end
      return 1'b0;
    endfunction
  endclass

  // One bunch with its reference edge and column message
  class fine_bunch;
    longint index;
    ts_t ts;
    longint edge_ps;
    fine_edge reference;
    msg_e msg;
    int column;
    bit accepted;
    longint msg_cycle;
    int msg_epoch;
    longint ts_cycle;
    bit started;

    function new(longint index, ts_t ts, longint edge_ps);
      this.index = index;
      this.ts = ts;
      this.edge_ps = edge_ps;
      reference = null;
      msg = MSG_NONE;
      column = -1;
      accepted = 1'b0;
      msg_cycle = -1;
      msg_epoch = -1;
      ts_cycle = -1;
      started = 1'b0;
    endfunction
  endclass

  class fine_model;
    real phi;
    longint ref_skew;
    longint bunch_period;
    longint first_edge_ps;

    fine_bunch bunches[$];
    fine_edge hits[HIT_REGS][$];
    fine_edge reads[$];

    // Observed traces, one entry per cycle
    bit locked_trace[$];
    int epoch_trace[$];

    // Interpolator lock pin and core reset, as driven
    longint lock_falls[$];
    longint lock_rises[$];
    longint reset_asserts[$];
    longint reset_releases[$];
    longint locked_falls[$];

    function new(real phi, longint ref_skew, longint bunch_period, longint first_edge_ps);
      this.phi = phi;
      this.ref_skew = ref_skew;
      this.bunch_period = bunch_period;
      this.first_edge_ps = first_edge_ps;
    endfunction

    // DLL time of an instant, in units, before any bubble
    function longint ideal_units(longint when);
      return longint'($floor(real'(when - HALF) / UNIT - phi));
    endfunction

    // Latch an edge: taps with their flips and the time the decode gives
    function void latch(fine_edge e, fine_taps_t garbage_taps);
      int phase;
      int decoded;
      e.ideal = ideal_units(e.time_ps);
      phase = int'(e.ideal & 31);
      if (e.garbage) begin
        e.taps = garbage_taps;
      end else begin
        e.taps = tap_pattern(phase) ^ place_flips(e.flips, phase);
      end
      e.taps_valid = decode_taps(e.taps, decoded);
      e.t_model = e.ideal - phase + decoded;
      if (decoded - phase > 16) e.t_model -= 32;
      if (decoded - phase < -16) e.t_model += 32;
      e.state = EDGE_LATCHED;
    endfunction

    function void add_hit(fine_edge e);
      int index;
      index = hits[e.register].size();
      while (index > 0 && hits[e.register][index-1].time_ps > e.time_ps) index--;
      hits[e.register].insert(index, e);
    endfunction

    function int epoch_of(longint cycle);
      if (cycle < 0) return 0;
      if (cycle >= epoch_trace.size()) return epoch_trace.size() > 0 ? epoch_trace[$] : 0;
      return epoch_trace[cycle];
    endfunction

    // First cycle of an epoch, counted from its release
    function longint epoch_start(int epoch);
      if (epoch <= 0 || epoch > reset_releases.size()) return 0;
      return reset_releases[epoch-1];
    endfunction

    // 0: all low, 1: all high, 2: mixed or not yet seen
    function int locked_around(longint cycle);
      int highs;
      int lows;
      highs = 0;
      lows = 0;
      for (longint c = cycle - 2; c <= cycle + 2; c++) begin
        if (c < 0 || c >= locked_trace.size()) return 2;
        if (locked_trace[c]) highs++;
        else lows++;
      end
      if (lows == 0) return 1;
      if (highs == 0) return 0;
      return 2;
    endfunction

    function bit lock_low_over(longint from_ps, longint to_ps);
      for (int i = 0; i < lock_falls.size(); i++) begin
        longint rise;
        rise = i < lock_rises.size() ? lock_rises[i] : 64'h7fff_ffff_ffff_ffff;
        if (lock_falls[i] <= from_ps && rise > to_ps) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Edges latched near a lock change or across a reset, whose read may go either way
    function bit suspect_latch(fine_edge e, longint read_cycle);
      for (int i = 0; i < lock_falls.size(); i++) begin
        longint rise;
        rise = i < lock_rises.size() ? lock_rises[i] : 64'h7fff_ffff_ffff_ffff;
        if (e.time_ps >= lock_falls[i] - 3 * PERIOD && e.time_ps <= rise + 3 * PERIOD) return 1'b1;
      end
      for (int i = 0; i < reset_releases.size(); i++) begin
        if (e.time_ps < edge_time(reset_releases[i]) + 3 * PERIOD && read_cycle >= reset_releases[i])
          return 1'b1;
      end
      return e.garbage;
    endfunction

    // Latest lock rise or reset release before an instant
    function longint last_unlock(longint when);
      longint latest;
      latest = -1;
      foreach (lock_rises[i]) if (lock_rises[i] <= when && lock_rises[i] > latest) latest = lock_rises[i];
      foreach (reset_releases[i]) begin
        if (edge_time(reset_releases[i]) <= when && edge_time(reset_releases[i]) > latest)
          latest = edge_time(reset_releases[i]);
      end
      return latest;
    endfunction

    // Registers ready well inside a lock loss or a reset, which the discard pass must take
    function bit must_discard(fine_edge e);
      for (int i = 0; i < lock_falls.size(); i++) begin
        longint rise;
        rise = i < lock_rises.size() ? lock_rises[i] : 64'h7fff_ffff_ffff_ffff;
        if (e.time_ps >= lock_falls[i] + 3 * PERIOD && e.ready_time < rise - PERIOD) return 1'b1;
      end
      foreach (reset_releases[i]) begin
        if (e.read_cycle >= reset_releases[i] && e.ready_time < edge_time(reset_releases[i]) - 2 * PERIOD)
          return 1'b1;
      end
      return 1'b0;
    endfunction

    // Whether a read was used, discarded, or may have been either
    function read_e classify(fine_edge e);
      longint k;
      int around;
      k = e.read_cycle;
      if (k < 0) return READ_NONE;
      if (must_discard(e)) return READ_DISCARDED;
      around = locked_around(k);
      if (around == 1) return suspect_latch(e, k) ? READ_UNSURE : READ_NORMAL;
      if (around == 0) begin
        if (lock_low_over(edge_time(k - 4), edge_time(k + 1))) return READ_DISCARDED;
        if (e.ready_time < last_unlock(edge_time(k))) return READ_DISCARDED;
      end
      return READ_UNSURE;
    endfunction

    // A normal read whose placement a reset or a lock fall may cut off
    function bit placement_cut(fine_edge e);
      foreach (reset_asserts[i]) begin
        if (reset_asserts[i] > e.read_cycle && reset_asserts[i] <= e.read_cycle + PLACE_SPAN)
          return 1'b1;
      end
      foreach (locked_falls[i]) begin
        if (locked_falls[i] > e.read_cycle && locked_falls[i] <= e.read_cycle + PLACE_SPAN)
          return 1'b1;
      end
      return 1'b0;
    endfunction

    function fine_bunch bunch_at(longint index);
      if (index < 0 || index >= bunches.size()) return null;
      return bunches[index];
    endfunction

    // Whether the reference of a bunch is in the history of an epoch
    function verdict_e ref_usable(longint index, int epoch);
      fine_bunch b;
      fine_edge r;
      read_e status;
      b = bunch_at(index);
      if (b == null) return SURE_NO;
      r = b.reference;
      if (r == null || r.state != EDGE_LATCHED) return SURE_NO;
      status = classify(r);
      if (status == READ_NONE) status = READ_NORMAL;
      if (status == READ_DISCARDED) return SURE_NO;
      if (status == READ_UNSURE) return UNSURE;
      if (r.read_cycle >= 0 && epoch_of(r.read_cycle) != epoch) return SURE_NO;
      if (!r.taps_valid) return SURE_NO;
      if (b.ts_cycle < epoch_start(epoch) + 2) return UNSURE;
      return SURE_YES;
    endfunction

    function longint t_ref(longint index);
      return bunches[index].reference.t_model;
    endfunction

    // Guard rule for one hit and one bunch, from the reference edges only
    function verdict_e in_window(fine_edge h, longint m, int epoch);
      verdict_e own;
      verdict_e next;
      verdict_e previous;
      longint t;
      longint offset;
      own = ref_usable(m, epoch);
      if (own == SURE_NO) return SURE_NO;
      if (own == UNSURE) return UNSURE;
      t = h.t_model;
      if (t >= t_ref(m)) begin
        next = ref_usable(m + 1, epoch);
        if (next == SURE_YES) begin
          offset = t - t_ref(m + 1);
          if (offset <= GUARD - 1 - LIMIT_MARGIN) return SURE_YES;
          if (offset >= GUARD + LIMIT_MARGIN) return SURE_NO;
          return UNSURE;
        end
        offset = t - t_ref(m);
        if (offset <= 260) return SURE_YES;
        if (offset > FINE_STAMP_MAX + LIMIT_MARGIN) return SURE_NO;
        return UNSURE;
      end
      offset = t_ref(m) - t;
      if (offset > GUARD + LIMIT_MARGIN) return SURE_NO;
      previous = ref_usable(m - 1, epoch);
      if (previous != SURE_YES) return UNSURE;
      if (offset >= GUARD) return UNSURE;
      return SURE_YES;
    endfunction

    // Whether a hit is stored for a bunch
    function verdict_e takes(fine_edge h, longint m);
      read_e status;
      int epoch;
      verdict_e window;
      fine_bunch b;
      if (h.state != EDGE_LATCHED) return SURE_NO;
      status = classify(h);
      if (status == READ_NONE) status = READ_NORMAL;
      if (status == READ_DISCARDED) return SURE_NO;
      b = bunches[m];
      epoch = h.read_cycle >= 0 ? epoch_of(h.read_cycle) : b.msg_epoch;
      if (epoch != b.msg_epoch) return status == READ_UNSURE ? UNSURE : SURE_NO;
      window = in_window(h, m, epoch);
      if (window == SURE_NO) return SURE_NO;
      if (status == READ_UNSURE || window == UNSURE) return UNSURE;
      if (!h.taps_valid) return SURE_NO;
      if (h.read_cycle >= 0 && placement_cut(h)) return UNSURE;
      return SURE_YES;
    endfunction

    // First index of a channel's hits at or after an instant
    function int first_hit(int channel, longint when);
      int low;
      int high;
      low = 0;
      high = hits[channel].size();
      while (low < high) begin
        int middle;
        middle = (low + high) / 2;
        if (hits[channel][middle].time_ps < when) low = middle + 1;
        else high = middle;
      end
      return low;
    endfunction

    function longint ref_edge_ps(longint index);
      return first_edge_ps + index * bunch_period + ref_skew;
    endfunction

    // Stored entry of a channel in the column of a bunch
    function fine_expect expect_entry(longint m, int channel, longint now_ps);
      fine_expect result;
      verdict_e own;
      longint from_ps;
      longint to_ps;
      result = new();
      own = ref_usable(m, bunches[m].msg_epoch);
      if (own == SURE_NO) return result;
      from_ps = ref_edge_ps(m) - 2 * PERIOD;
      to_ps = ref_edge_ps(m + 1) + 2 * PERIOD;
      for (int i = first_hit(channel, from_ps); i < hits[channel].size(); i++) begin
        fine_edge h;
        verdict_e verdict;
        h = hits[channel][i];
        if (h.time_ps > to_ps || h.time_ps > now_ps) break;
        verdict = own == UNSURE ? (h.state == EDGE_LATCHED ? UNSURE : SURE_NO) : takes(h, m);
        if (verdict == SURE_NO) continue;
        result.stamps.push_back(int'(h.t_model - bunches[m].reference.t_model));
        result.sources.push_back(h);
        if (verdict == SURE_YES) begin
          result.valid = 1'b1;
          break;
        end
        result.sure = 1'b0;
      end
      return result;
    endfunction

    // Whether a hit read adds to the no-bunch count
    function verdict_e no_bunch(fine_edge h);
      read_e status;
      int epoch;
      longint nearest;
      bit read_unsure;
      bit window_unsure;
      status = classify(h);
      if (status == READ_DISCARDED || status == READ_NONE) return SURE_NO;
      if (status == READ_NORMAL && !h.taps_valid) return SURE_NO;
      read_unsure = status == READ_UNSURE || placement_cut(h);
      window_unsure = 1'b0;
      epoch = epoch_of(h.read_cycle);
      nearest = (h.time_ps - first_edge_ps - ref_skew) / bunch_period;
      for (longint b = nearest - 2; b <= nearest + 2; b++) begin
        verdict_e window;
        fine_bunch candidate;
        candidate = bunch_at(b);
        if (candidate == null) continue;

        // Whether a hit next to a bunch without a reference belongs to a known neighbour is open
        if (b >= nearest - 1 && b <= nearest + 1 && ref_usable(b, epoch) != SURE_YES) window_unsure = 1'b1;
        if (candidate.msg == MSG_NONE || candidate.msg_epoch != epoch) continue;
        window = in_window(h, b, epoch);
        if (window == SURE_YES && !read_unsure) return SURE_NO;
        if (window == UNSURE) window_unsure = 1'b1;
      end
      return read_unsure || window_unsure ? UNSURE : SURE_YES;
    endfunction

    function verdict_e bad_taps(fine_edge e);
      read_e status;
      status = classify(e);
      if (status == READ_NORMAL) return e.taps_valid ? SURE_NO : SURE_YES;
      if (status == READ_UNSURE) return e.taps_valid ? SURE_NO : UNSURE;
      return SURE_NO;
    endfunction

    function count_range_t count_bad_taps();
      count_range_t range;
      range.sure = 0;
      range.unsure = 0;
      foreach (reads[i]) begin
        verdict_e verdict;
        verdict = bad_taps(reads[i]);
        if (verdict == SURE_YES) range.sure++;
        if (verdict == UNSURE) range.unsure++;
      end
      return range;
    endfunction

    function count_range_t count_no_bunch();
      count_range_t range;
      range.sure = 0;
      range.unsure = 0;
      foreach (reads[i]) begin
        verdict_e verdict;
        if (reads[i].register == FINE_REF) continue;
        verdict = no_bunch(reads[i]);
        if (verdict == SURE_YES) range.sure++;
        if (verdict == UNSURE) range.unsure++;
      end
      return range;
    endfunction

  endclass

endpackage
