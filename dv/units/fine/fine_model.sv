// Fine time stamp reference model

package fine_model_pkg;

  import gr_pkg::*;

  localparam longint PERIOD = 2604;
  localparam longint HALF = PERIOD / 2;
  localparam real UNIT = PERIOD / 32.0;
  localparam int HIT_REGS = 64;
  localparam int GUARD = FINE_GUARD;

  localparam int BUNCH_UNITS = 307;

  // Allow this many cycles of queueing between a read and its placement
  localparam int PLACE_SPAN = 100;

  // Edges latched up to this rising edge after the lock pin rises may be discarded
  localparam int RELOCK_EDGES = 6;

  // The same after a reset release, where the synchronized lock rises one edge earlier
  localparam int RESET_RELOCK_EDGES = 5;

  // Bunches judged around a hit, from three before its own
  localparam int JUDGE_SPAN = 6;

  // A DLL tap lies within this many units of its place among equal taps, and this far after the tap before it
  localparam real TAP_LIMIT = 0.995;
  localparam real TAP_STEP = 0.05;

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
      foreach (stamps[i]) if (seen_stamp == stamps[i]) return 1'b1;
      return 1'b0;
    endfunction
  endclass

  // Bunches a hit takes, its count, and what its one settled choice shows
  class fine_outcome;
    longint first;
    verdict_e takes[JUDGE_SPAN];
    verdict_e counted;
    longint main;
    bit blind_only;
    bit past_missing_taken;
    bit past_missing_counted;
    bit late;

    function new(longint first);
      this.first = first;
      foreach (takes[i]) takes[i] = SURE_NO;
      counted = SURE_NO;
      main = -1;
      blind_only = 1'b0;
      past_missing_taken = 1'b0;
      past_missing_counted = 1'b0;
      late = 1'b0;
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
    real tap_offset[FINE_TAPS];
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

    function new(real phi, longint ref_skew, longint bunch_period, longint first_edge_ps);
      this.phi = phi;
      this.ref_skew = ref_skew;
      this.bunch_period = bunch_period;
      this.first_edge_ps = first_edge_ps;
      foreach (tap_offset[k]) tap_offset[k] = 0.0;
    endfunction

    // Draw the taps of the run: each within one unit of its place and later than the tap before it
    function void draw_taps();
      for (int k = 1; k < FINE_TAPS; k++) begin
        real lowest;
        lowest = tap_offset[k-1] - 1.0 + TAP_STEP;
        if (lowest < -TAP_LIMIT) lowest = -TAP_LIMIT;
        tap_offset[k] = lowest + (TAP_LIMIT - lowest) * real'($urandom_range(1_000_000)) / 1_000_000.0;
      end
    endfunction

    // DLL time of an instant, in units after tap 0 rose, before any bubble
    function real position_units(longint when);
      return real'(when - HALF) / UNIT - phi;
    endfunction

    // Taps at a position: each tap is high for half a period from its own delay
    function fine_taps_t dll_pattern(real position);
      fine_taps_t taps;
      for (int k = 0; k < FINE_TAPS; k++) begin
        real since;
        since = position - real'(k) - tap_offset[k];
        since = since - 32.0 * $floor(since / 32.0);
        taps[k] = since < 16.0;
      end
      return taps;
    endfunction

    // Units between the decoded time of a latch and the phase of equal taps
    function int decode_spread(fine_edge e);
      return e.t_model > e.ideal ? int'(e.t_model - e.ideal) : int'(e.ideal - e.t_model);
    endfunction

    // Latch an edge: taps with their flips, placed against the phase of equal taps, and the time the decode gives
    function void latch(fine_edge e, fine_taps_t garbage_taps);
      int phase;
      int decoded;
      real position;
      position = position_units(e.time_ps);
      e.ideal = longint'($floor(position));
      phase = int'(e.ideal & 31);
      if (e.garbage) begin
        e.taps = garbage_taps;
      end else begin
        e.taps = dll_pattern(position) ^ place_flips(e.flips, phase);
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

    // Cycle whose rising edge is the first after an instant between two edges
    function longint cycle_after(longint when);
      return cycle_at(when) + 1;
    endfunction

    // Instant at which the reset pin released the core before a first cycle out of reset
    function longint release_ps(longint release_cycle);
      return edge_time(release_cycle - 1) + 1;
    endfunction

    // Latest bunch whose count the core copy showed in a cycle
    function longint copy_at(longint at_cycle);
      int low;
      int high;
      low = 0;
      high = bunches.size();
      while (low < high) begin
        int middle;
        middle = (low + high) / 2;
        if (bunches[middle].ts_cycle >= 0 && bunches[middle].ts_cycle <= at_cycle) low = middle + 1;
        else high = middle;
      end
      return low - 1;
    endfunction

    // Read of an edge against the lock windows and the resets
    function read_e classify(fine_edge e);
      read_e result;
      longint k;
      k = e.read_cycle;
      if (k < 0) return READ_NONE;
      result = READ_NORMAL;

      // Apply each lock loss: reads up to F are used, from F + 1 on discarded
      for (int i = 0; i < lock_falls.size(); i++) begin
        longint rise;
        longint first_low;
        rise = i < lock_rises.size() ? lock_rises[i] : 64'h3fff_ffff_ffff_ffff;
        first_low = cycle_after(lock_falls[i]) + 1;
        if (e.time_ps < rise) begin
          if (e.time_ps >= lock_falls[i] || k > first_low + 1) return READ_DISCARDED;
          if (k == first_low + 1) result = READ_UNSURE;
        end else if (e.time_ps <= edge_time(cycle_after(rise) + RELOCK_EDGES - 1)) begin
          result = READ_UNSURE;
        end
      end

      // Apply each reset: the lock rises again at the second edge after the release
      foreach (reset_releases[i]) begin
        longint released;
        released = release_ps(reset_releases[i]);
        if (e.time_ps < released) begin
          if (k >= reset_releases[i]) return READ_DISCARDED;
        end else if (e.time_ps <= edge_time(reset_releases[i] + RESET_RELOCK_EDGES - 1)) begin
          result = READ_UNSURE;
        end
      end
      return result;
    endfunction

    // Latest cycle at which a read hit can be placed
    function longint place_latest(fine_edge h);
      longint wait_end;
      wait_end = h.latch_cycle + FINE_PLACE_WAIT;
      return (h.read_cycle > wait_end ? h.read_cycle : wait_end) + PLACE_SPAN;
    endfunction

    // Earliest cycle at which a read hit can be placed
    function longint place_earliest(fine_edge h);
      longint trigger;
      trigger = h.latch_cycle + FINE_PLACE_WAIT;
      for (longint b = bunch_of_time(h.time_ps); b < bunches.size() && b <= bunch_of_time(h.time_ps) + 3; b++) begin
        fine_edge r;
        if (b < 0) continue;
        r = bunches[b].reference;
        if (r.state == EDGE_LATCHED && r.read_cycle >= 0 && r.t_model > h.t_model + GUARD) begin
          if (r.read_cycle + 1 < trigger) trigger = r.read_cycle + 1;
          break;
        end
      end
      return trigger > h.read_cycle + 1 ? trigger : h.read_cycle + 1;
    endfunction

    // A used read whose placement a reset may cut off
    function bit placement_cut(fine_edge h);
      foreach (reset_asserts[i]) begin
        if (reset_asserts[i] > h.read_cycle && reset_asserts[i] <= place_latest(h)) return 1'b1;
      end
      return 1'b0;
    endfunction

    function fine_bunch bunch_at(longint index);
      if (index < 0 || index >= bunches.size()) return null;
      return bunches[index];
    endfunction

    function longint t_ref(longint index);
      return bunches[index].reference.t_model;
    endfunction

    // Whether a hit read is used and placed
    function verdict_e hit_used(fine_edge h);
      read_e status;
      if (h.state != EDGE_LATCHED || !h.taps_valid) return SURE_NO;
      status = classify(h);
      if (status == READ_NONE || status == READ_DISCARDED) return SURE_NO;
      if (status == READ_UNSURE || placement_cut(h)) return UNSURE;
      return SURE_YES;
    endfunction

    // Whether a bunch has a paired reference in the lookup when a hit is placed
    function verdict_e ref_present(longint index, int epoch, longint place_from, longint place_to);
      fine_bunch b;
      fine_edge r;
      read_e status;
      verdict_e result;
      b = bunch_at(index);
      if (b == null) return SURE_NO;
      r = b.reference;
      if (r.state != EDGE_LATCHED || !r.taps_valid) return SURE_NO;
      status = classify(r);
      if (status == READ_NONE || status == READ_DISCARDED) return SURE_NO;
      if (epoch_of(r.read_cycle) != epoch || r.read_cycle > place_to) return SURE_NO;
      if (index < copy_at(place_from) - (FINE_HIST - 1) || index > copy_at(place_to)) return SURE_NO;
      result = status == READ_UNSURE ? UNSURE : SURE_YES;
      if (b.ts_cycle < epoch_start(epoch) + 2 || r.read_cycle + 1 >= place_from) result = UNSURE;
      if (index < copy_at(place_to) - (FINE_HIST - 1) || index > copy_at(place_from)) result = UNSURE;
      return result;
    endfunction

    // Whether the column message of a bunch has arrived when a hit is placed
    function verdict_e message_present(longint index, int epoch, longint place_from, longint place_to);
      fine_bunch b;
      b = bunch_at(index);
      if (b == null || b.msg == MSG_NONE || b.msg_epoch != epoch || b.msg_cycle > place_to) return SURE_NO;
      if (b.msg_cycle + 2 <= place_from) return SURE_YES;
      return UNSURE;
    endfunction

    function verdict_e merge(verdict_e so_far, bit value, bit first);
      verdict_e now;
      now = value ? SURE_YES : SURE_NO;
      if (first || so_far == now) return now;
      return UNSURE;
    endfunction

    // Bunches a hit takes and whether it is counted, over every open choice
    function fine_outcome judge(fine_edge h);
      fine_outcome result;
      verdict_e used;
      verdict_e refs[JUDGE_SPAN];
      verdict_e arrived[JUDGE_SPAN];
      bit columns[JUDGE_SPAN];
      longint stamps[JUDGE_SPAN];
      int slots[$];
      longint place_from;
      longint place_to;
      longint copy;
      int epoch;
      result = new(bunch_of_time(h.time_ps) - 3);
      used = hit_used(h);
      if (used == SURE_NO) return result;
      epoch = epoch_of(h.read_cycle);
      place_from = place_earliest(h);
      place_to = place_latest(h);
      for (int i = 0; i < JUDGE_SPAN; i++) begin
        longint index;
        index = result.first + i;
        refs[i] = ref_present(index, epoch, place_from, place_to);
        stamps[i] = refs[i] == SURE_NO ? 0 : h.t_model - t_ref(index);

        // A reference more than a guard after the hit cannot matter
        if (stamps[i] < -GUARD) refs[i] = SURE_NO;
        arrived[i] = refs[i] == SURE_NO ? SURE_NO : message_present(index, epoch, place_from, place_to);
        columns[i] = refs[i] != SURE_NO && bunches[index].msg == MSG_COLUMN;
      end

      // Collect the open choices
      if (used == UNSURE) slots.push_back(0);
      for (int i = 0; i < JUDGE_SPAN; i++) begin
        if (refs[i] == UNSURE) slots.push_back(1 + i);
        if (arrived[i] == UNSURE) slots.push_back(1 + JUDGE_SPAN + i);
      end
      if (slots.size() > 10) begin
        result.counted = UNSURE;
        for (int i = 0; i < JUDGE_SPAN; i++) if (refs[i] != SURE_NO) result.takes[i] = UNSURE;
        return result;
      end

      // Apply the candidate steps in every choice
      for (int choice = 0; choice < (1 << slots.size()); choice++) begin
        bit placed;
        bit has_ref[JUDGE_SPAN];
        bit has_message[JUDGE_SPAN];
        bit take[JUDGE_SPAN];
        bit counted;
        bit in_range;
        int main;
        placed = used == SURE_YES;
        for (int i = 0; i < JUDGE_SPAN; i++) begin
          has_ref[i] = refs[i] == SURE_YES;
          has_message[i] = arrived[i] == SURE_YES;
          take[i] = 1'b0;
        end
        foreach (slots[s]) begin
          bit value;
          value = choice[s];
          if (slots[s] == 0) placed = value;
          else if (slots[s] <= JUDGE_SPAN) has_ref[slots[s]-1] = value;
          else has_message[slots[s]-1-JUDGE_SPAN] = value;
        end
        counted = 1'b0;
        main = -1;
        if (placed) begin
          for (int i = JUDGE_SPAN - 1; i >= 0 && main < 0; i--) if (has_ref[i] && stamps[i] >= 0) main = i;
          in_range = 1'b0;
          for (int i = 0; i < JUDGE_SPAN; i++) begin
            bit candidate;
            candidate = main >= 0 && has_ref[i] &&
                (i == main || (i == main - 1 && stamps[main] < GUARD) || (i == main + 1 && stamps[i] >= -GUARD));
            if (candidate && has_message[i] && stamps[i] >= FINE_STAMP_MIN && stamps[i] <= FINE_STAMP_MAX) begin
              in_range = 1'b1;
              take[i] = columns[i];
            end
          end
          counted = !in_range;
        end
        for (int i = 0; i < JUDGE_SPAN; i++) result.takes[i] = merge(result.takes[i], take[i], choice == 0);
        result.counted = merge(result.counted, counted, choice == 0);
        if (slots.size() == 0) begin
          result.main = main < 0 ? -1 : result.first + main;
          result.blind_only = placed && !counted;
          for (int i = 0; i < JUDGE_SPAN; i++) if (take[i]) result.blind_only = 1'b0;
          if (main >= 0 && main + 1 < JUDGE_SPAN && !has_ref[main+1] && stamps[main] >= BUNCH_UNITS) begin
            if (counted) result.past_missing_counted = 1'b1;
            else if (take[main]) result.past_missing_taken = 1'b1;
          end
        end
      end
      copy = copy_at(h.read_cycle);
      result.late = result.counted == SURE_YES && bunch_of_time(h.time_ps) < copy - (FINE_HIST - 1);
      return result;
    endfunction

    function verdict_e takes(fine_edge h, longint m);
      fine_outcome outcome;
      outcome = judge(h);
      if (m < outcome.first || m >= outcome.first + JUDGE_SPAN) return SURE_NO;
      return outcome.takes[m-outcome.first];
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

    function longint bunch_of_time(longint when);
      longint offset;
      offset = when - first_edge_ps - ref_skew;
      return offset < 0 ? -1 - (-offset - 1) / bunch_period : offset / bunch_period;
    endfunction

    // Stored entry of a channel in the column of a bunch
    function fine_expect expect_entry(longint m, int channel, longint now_ps);
      fine_expect result;
      longint from_ps;
      longint to_ps;
      result = new();
      from_ps = ref_edge_ps(m) - 2 * PERIOD;
      to_ps = ref_edge_ps(m + 1) + 2 * PERIOD;
      for (int i = first_hit(channel, from_ps); i < hits[channel].size(); i++) begin
        fine_edge h;
        verdict_e verdict;
        h = hits[channel][i];
        if (h.time_ps > to_ps || h.time_ps > now_ps) break;
        verdict = takes(h, m);
        if (verdict == SURE_NO) continue;
        result.stamps.push_back(int'(h.t_model - t_ref(m)));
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
      fine_outcome outcome;
      outcome = judge(h);
      return outcome.counted;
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
