// Fine placement testbench

`timescale 1ps / 1ps

module tb_fine_place;
  import gr_pkg::*;
  import fine_model_pkg::PERIOD;
  import fine_model_pkg::HALF;
  import fine_model_pkg::BUNCH_UNITS;

  localparam int MAX_ERRORS = 30;
  localparam longint WATCHDOG_CYCLES = 50_000;
  localparam int DEPTH = FINE_WQ_DEPTH;
  localparam int RESERVE = 2;
  localparam int FILL_CYCLES = 40;
  localparam int BLOCKED_CYCLES = 20;
  localparam int RANDOM_CYCLES = 4000;

  // Hits by the writes that the candidate rules give them
  typedef enum {
    KIND_MAIN,
    KIND_NEXT_ONLY,
    KIND_MAIN_NEXT,
    KIND_PREV_MAIN,
    KIND_THREE,
    KIND_BLIND,
    KIND_NO_BUNCH,
    KIND_MARKER
  } kind_e;

  typedef struct {
    kind_e kind;
    fine_hit_t hit;
    fine_cand_t cand;
    fine_wr_t writes[$];
    bit no_bunch;
    int number;
  } item_t;

  typedef struct {
    bit marker;
    fine_wr_t wr;
    ts_t marker_ts;
    int number;
    longint enter;
  } entry_t;

  typedef struct {
    ts_t ts;
    longint left;
  } leaving_t;

  // DUT signals
  logic clk;
  logic rst_n;
  logic h_valid;
  fine_hit_t h;
  fine_cand_t cand;
  logic h_ready;
  logic wr_valid;
  fine_wr_t wr;
  logic wr_ready;
  logic marker_valid;
  ts_t marker_ts;
  logic cnt_no_bunch;

  // Outputs sampled in the middle of the cycle
  logic seen_h_ready;
  logic seen_wr_valid;
  fine_wr_t seen_wr;
  logic seen_marker_valid;
  ts_t seen_marker_ts;
  logic seen_cnt_no_bunch;

  // Test state
  string test_name;
  int errors;
  longint cycle;
  bit checking;
  bit offering;
  item_t offers[$];
  int next_number;

  // Write queue model
  entry_t write_queue[$];
  leaving_t leaving[$];
  bit popped_last;
  int held_last;
  int marker_lag;
  int taken;
  int writes_out;
  int markers_out;
  int no_bunch_expected;
  int no_bunch_seen;
  int open_cycles;
  int full_cycles;
  int worst_occupancy;
  longint rise_cycle;

  initial begin
    clk = 1'b0;
    forever #(HALF) clk = ~clk;
  end

  gr_fine_place dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_h_valid     (h_valid),
      .i_h           (h),
      .i_cand        (cand),
      .o_h_ready     (h_ready),
      .o_wr_valid    (wr_valid),
      .o_wr          (wr),
      .i_wr_ready    (wr_ready),
      .o_marker_valid(marker_valid),
      .o_marker_ts   (marker_ts),
      .o_cnt_no_bunch(cnt_no_bunch)
  );

  // ---------------------------------------------------------------------------
  // Helpers

  function automatic void fail(string text);
    $error("cycle %0d: %s", cycle, text);
    errors++;
  endfunction

  function automatic string write_name(fine_wr_t w);
    return $sformatf("bunch %0d column %0d channel %0d stamp %0d", w.ts, w.col, w.ch, $signed(w.stamp));
  endfunction

  function automatic fine_bunch_t bunch(ts_t ts, fine_time_t t_ref, bit column);
    fine_bunch_t b;
    b.ts = ts;
    b.ref_valid = 1'b1;
    b.t_ref = t_ref;
    b.msg_valid = 1'b1;
    b.col_valid = column;
    b.col = col_t'($urandom);
    return b;
  endfunction

  function automatic int age(fine_time_t later, fine_time_t earlier);
    return int'($signed(fine_time_t'(later - earlier)));
  endfunction

  // Apply the candidate steps of the interface specification (section Bunches)
  function automatic void place(ref item_t item);
    fine_time_t t;
    fine_bunch_t chosen[$];
    bit prev_takes;
    bit next_takes;
    item.writes.delete();
    item.no_bunch = 1'b0;
    if (item.hit.marker) return;
    t = item.hit.time_ext;
    if (!item.cand.main.ref_valid) begin
      item.no_bunch = 1'b1;
      return;
    end
    begin
      bit in_range[3];
      bit candidate[3];
      fine_bunch_t b[3];
      b[0] = item.cand.prev;
      b[1] = item.cand.main;
      b[2] = item.cand.next;
      candidate[0] = b[0].ref_valid && age(t, b[1].t_ref) < FINE_GUARD;
      candidate[1] = 1'b1;
      candidate[2] = b[2].ref_valid && age(t, b[2].t_ref) >= -FINE_GUARD;
      for (int i = 0; i < 3; i++) begin
        in_range[i] = candidate[i] && b[i].msg_valid && age(t, b[i].t_ref) >= FINE_STAMP_MIN &&
            age(t, b[i].t_ref) <= FINE_STAMP_MAX;
      end
      if (!in_range[0] && !in_range[1] && !in_range[2]) item.no_bunch = 1'b1;
      prev_takes = in_range[0] && b[0].col_valid;
      next_takes = in_range[2] && b[2].col_valid && !prev_takes;
      if (prev_takes) chosen.push_back(b[0]);
      if (in_range[1] && b[1].col_valid) chosen.push_back(b[1]);
      if (next_takes) chosen.push_back(b[2]);
    end
    foreach (chosen[i]) begin
      fine_wr_t w;
      w.ts = chosen[i].ts;
      w.col = chosen[i].col;
      w.ch = item.hit.ch;
      w.stamp = fine_stamp_t'(age(t, chosen[i].t_ref));
      item.writes.push_back(w);
    end
  endfunction

  // Build a hit of one kind around a random bunch
  // Every hit lies between the reference edges of its main bunch and the next, as the main bunch rule requires.
  function automatic item_t make_item(kind_e kind);
    item_t item;
    ts_t m;
    fine_time_t t_ref;
    int offset;
    int next_gap;
    int wanted;
    item.kind = kind;
    item.number = next_number++;
    m = ts_t'($urandom);
    t_ref = fine_time_t'($urandom_range(60_000, 2_000));
    next_gap = BUNCH_UNITS;
    item.hit = '0;
    item.cand = '0;
    item.hit.ch = ch_t'($urandom);
    item.hit.ts = m;
    case (kind)
      KIND_MAIN: begin
        offset = $urandom_range(BUNCH_UNITS - FINE_GUARD - 1, FINE_GUARD);
        wanted = 1;
      end
      KIND_NEXT_ONLY, KIND_MAIN_NEXT: begin
        offset = $urandom_range(BUNCH_UNITS - 1, BUNCH_UNITS - FINE_GUARD);
        wanted = kind == KIND_MAIN_NEXT ? 2 : 1;
      end
      KIND_PREV_MAIN: begin
        offset = $urandom_range(FINE_GUARD - 1, 0);
        wanted = 2;
      end
      KIND_THREE: begin
        next_gap = $urandom_range(2 * FINE_GUARD - 1, FINE_GUARD + 1);
        offset = $urandom_range(FINE_GUARD - 1, next_gap - FINE_GUARD);
        wanted = 2;
      end
      KIND_BLIND: begin
        offset = $urandom_range(BUNCH_UNITS - FINE_GUARD - 1, FINE_GUARD);
        wanted = 0;
      end
      default: begin
        offset = $urandom_range(BUNCH_UNITS - 1, 0);
        wanted = 0;
      end
    endcase
    item.hit.time_ext = t_ref + fine_time_t'(offset);
    if (kind == KIND_MARKER) begin
      item.hit.marker = 1'b1;
      item.hit.ch = '0;
      item.hit.time_ext = '0;
    end else if (kind != KIND_NO_BUNCH) begin
      item.cand.main = bunch(m, t_ref, kind != KIND_NEXT_ONLY && kind != KIND_BLIND);
      item.cand.prev = bunch(m - 1'b1, t_ref - fine_time_t'(BUNCH_UNITS), 1'b1);
      item.cand.next = bunch(m + 1'b1, t_ref + fine_time_t'(next_gap), 1'b1);
    end
    place(item);
    if (item.writes.size() != wanted) begin
      fail($sformatf("hit of kind %s gives %0d writes by the rules, meant %0d", kind.name(), item.writes.size(),
                     wanted));
    end
    return item;
  endfunction

  function automatic kind_e random_kind();
    int pick;
    pick = $urandom_range(99);
    if (pick < 30) return KIND_MAIN;
    if (pick < 40) return KIND_NEXT_ONLY;
    if (pick < 55) return KIND_MAIN_NEXT;
    if (pick < 70) return KIND_PREV_MAIN;
    if (pick < 78) return KIND_THREE;
    if (pick < 84) return KIND_BLIND;
    if (pick < 90) return KIND_NO_BUNCH;
    return KIND_MARKER;
  endfunction

  function automatic int occupancy();
    int count;
    count = 0;
    foreach (write_queue[i]) if (write_queue[i].enter <= cycle) count++;
    return count;
  endfunction

  // Forecast the items taken from an empty queue with the port blocked, holding two entries or the item's own
  function automatic int fill_forecast(int entries[$], bit held_as_entries, output int filled);
    longint popped_in[$];
    int next;
    next = 0;
    for (int c = 0; c < FILL_CYCLES; c++) begin
      int queued;
      int held;
      queued = 0;
      held = 0;
      for (int i = 0; i < next; i++) begin
        if (popped_in[i] <= c - 2) queued += entries[i];
        if (popped_in[i] == c - 1) held = held_as_entries ? entries[i] : RESERVE;
      end
      if (DEPTH - queued - held >= RESERVE && next < entries.size()) begin
        popped_in.push_back(c);
        next++;
      end
    end
    filled = 0;
    for (int i = 0; i < next; i++) filled += entries[i];
    return next;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle by cycle model of the write queue

  function automatic void check_cycle();
    int queued;
    int free_strict;
    int free_loose;
    bit ready_strict;
    bit ready_loose;
    bit head_write;
    bit head_marker;

    // Compare the registered ready with the reserve rule
    // The specification holds two entries for a hit popped in the previous cycle. Holding only the entries that
    // the item pushes is accepted as well, and the cycles in which the two readings differ are counted.
    queued = occupancy();
    if (queued > DEPTH) fail($sformatf("write queue holds %0d entries", queued));
    if (queued > worst_occupancy) worst_occupancy = queued;
    if (queued == DEPTH) full_cycles++;
    free_strict = DEPTH - queued - (popped_last ? RESERVE : 0);
    free_loose = DEPTH - queued - held_last;
    ready_strict = free_strict >= RESERVE;
    ready_loose = free_loose >= RESERVE;
    if (ready_strict != ready_loose) open_cycles++;
    if (seen_h_ready !== ready_strict && seen_h_ready !== ready_loose) begin
      fail($sformatf("o_h_ready %b with %0d entries queued and %0d held, expected %b", seen_h_ready, queued,
                     popped_last ? RESERVE : 0, ready_strict));
    end

    // Compare the head
    head_write = write_queue.size() > 0 && write_queue[0].enter <= cycle && !write_queue[0].marker;
    head_marker = write_queue.size() > 0 && write_queue[0].enter <= cycle && write_queue[0].marker;
    if (seen_wr_valid !== head_write) begin
      fail($sformatf("o_wr_valid %b, the head of the queue %s", seen_wr_valid,
                     head_write ? "is a write" : head_marker ? "is a marker" : "is empty"));
    end

    // Match a marker that leaves
    // Its pulse may come in its last cycle at the head or in the next one, and the first marker fixes which.
    if (seen_marker_valid === 1'b1) begin
      if (leaving.size() > 0 && leaving[0].left == cycle - 1 && marker_lag != 0) begin
        if (seen_marker_ts !== leaving[0].ts) fail($sformatf("o_marker_ts %0d, expected %0d", seen_marker_ts, leaving[0].ts));
        marker_lag = 1;
        void'(leaving.pop_front());
        markers_out++;
      end else if (head_marker && marker_lag != 1) begin
        if (seen_marker_ts !== write_queue[0].marker_ts) fail($sformatf("o_marker_ts %0d, expected %0d", seen_marker_ts, write_queue[0].marker_ts));
        marker_lag = 0;
        void'(write_queue.pop_front());
        head_marker = 1'b0;
        markers_out++;
      end else begin
        fail("o_marker_valid with no marker leaving the head");
      end
    end else if (seen_marker_valid !== 1'b0) begin
      fail("o_marker_valid unknown");
    end
    if (leaving.size() > 0 && leaving[0].left < cycle - 1) begin
      fail($sformatf("marker %0d left the head in cycle %0d with no pulse", leaving[0].ts, leaving[0].left));
      void'(leaving.pop_front());
    end
    if (leaving.size() > 0 && leaving[0].left == cycle - 1 && marker_lag == 0) begin
      fail($sformatf("marker %0d left the head in cycle %0d with no pulse", leaving[0].ts, leaving[0].left));
      void'(leaving.pop_front());
    end

    // Retire a marker at the head, which leaves in one cycle
    if (head_marker) begin
      leaving.push_back('{ts: write_queue[0].marker_ts, left: cycle});
      void'(write_queue.pop_front());
    end

    // Match a write taken by the store
    if (seen_wr_valid === 1'b1 && wr_ready && head_write) begin
      if (seen_wr === write_queue[0].wr) begin
        void'(write_queue.pop_front());
      end else if (write_queue.size() > 1 && write_queue[1].number == write_queue[0].number && !write_queue[1].marker && seen_wr === write_queue[1].wr) begin
        write_queue.delete(1);
      end else begin
        fail($sformatf("write %s, expected %s", write_name(seen_wr), write_name(write_queue[0].wr)));
        void'(write_queue.pop_front());
      end
      writes_out++;
    end

    // Take the offered item
    popped_last = 1'b0;
    held_last = 0;
    if (h_valid && seen_h_ready === 1'b1) begin
      item_t item;
      item = offers.pop_front();
      foreach (item.writes[i]) write_queue.push_back('{marker: 1'b0, wr: item.writes[i], marker_ts: '0, number: item.number,
                                                   enter: cycle + 2});
      if (item.hit.marker) write_queue.push_back('{marker: 1'b1, wr: '0, marker_ts: item.hit.ts, number: item.number,
                                               enter: cycle + 2});
      popped_last = 1'b1;
      held_last = item.hit.marker ? 1 : item.writes.size();
      if (item.no_bunch) no_bunch_expected++;
      taken++;
    end

    // Count the hits without a bunch
    if (seen_cnt_no_bunch === 1'b1) begin
      no_bunch_seen++;
      if (no_bunch_seen > no_bunch_expected) fail("o_cnt_no_bunch with no such hit taken");
    end else if (seen_cnt_no_bunch !== 1'b0) begin
      fail("o_cnt_no_bunch unknown");
    end
    if (rise_cycle < 0 && seen_h_ready === 1'b1) rise_cycle = cycle;
  endfunction

  function automatic void drive();
    h_valid = offering && offers.size() > 0;
    h = h_valid ? offers[0].hit : '0;
    cand = h_valid ? offers[0].cand : '0;
  endfunction

  task automatic step();
    @(negedge clk);
    seen_h_ready = h_ready;
    seen_wr_valid = wr_valid;
    seen_wr = wr;
    seen_marker_valid = marker_valid;
    seen_marker_ts = marker_ts;
    seen_cnt_no_bunch = cnt_no_bunch;
    @(posedge clk);
    if (checking) check_cycle();
    if (errors > MAX_ERRORS) begin
      $display("FAIL: tb_fine_place %s, stopped after %0d errors", test_name, errors);
      $fatal(1, "tb_fine_place: too many errors");
    end
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: tb_fine_place watchdog after %0d cycles", cycle);
      $fatal(1, "tb_fine_place: watchdog");
    end
    #1;
    drive();
  endtask

  task automatic wait_cycles(int count);
    repeat (count) step();
  endtask

  // ---------------------------------------------------------------------------
  // Test steps

  task automatic drain();
    offers.delete();
    drive();
    wr_ready = 1'b1;
    for (int c = 0; c < 4 * DEPTH && (write_queue.size() > 0 || leaving.size() > 0); c++) step();
    step();
    step();
    if (write_queue.size() > 0 || leaving.size() > 0) fail($sformatf("%0d entries never left the queue", write_queue.size()));
  endtask

  // Fill the queue with the port blocked, hold it, then open the port
  task automatic fill(string what, kind_e kinds[$]);
    int entries[$];
    int strict_count;
    int loose_count;
    int strict_filled;
    int loose_filled;
    int taken_before;
    int writes_before;
    longint opened;
    longint expected_rise;
    foreach (kinds[i]) begin
      item_t item;
      item = make_item(kinds[i]);
      offers.push_back(item);
      entries.push_back(item.hit.marker ? 1 : item.writes.size());
    end
    strict_count = fill_forecast(entries, 1'b0, strict_filled);
    loose_count = fill_forecast(entries, 1'b1, loose_filled);
    if (strict_count != loose_count || strict_filled != loose_filled) begin
      fail($sformatf("%s: the two readings of the reserve give %0d and %0d items", what, strict_count, loose_count));
    end
    $display("tb_fine_place: %s, port blocked, %0d items offered, %0d should be taken filling %0d of %0d entries", what,
             kinds.size(), strict_count, strict_filled, DEPTH);
    wr_ready = 1'b0;
    taken_before = taken;
    offering = 1'b1;
    drive();
    wait_cycles(FILL_CYCLES);
    offering = 1'b0;
    drive();
    if (taken - taken_before != strict_count) begin
      fail($sformatf("%s: %0d items taken with the port blocked, expected %0d", what, taken - taken_before, strict_count));
    end
    if (kinds[0] != KIND_MARKER && occupancy() != strict_filled) fail($sformatf("%s: %0d entries queued, expected %0d", what, occupancy(), strict_filled));

    // Hold the port closed
    for (int c = 0; c < BLOCKED_CYCLES; c++) begin
      step();
      if (seen_h_ready === 1'b1 && strict_filled > DEPTH - RESERVE) fail($sformatf("%s: o_h_ready high in a full queue", what));
    end

    // Open the port and wait for o_h_ready
    expected_rise = -1;
    if (strict_filled > DEPTH - RESERVE) begin
      opened = cycle;
      expected_rise = opened + strict_filled - (DEPTH - RESERVE);
    end
    rise_cycle = -1;
    writes_before = writes_out;
    drain();
    if (expected_rise >= 0) begin
      $display("tb_fine_place: %s, port opened in cycle %0d, o_h_ready rose in cycle %0d, expected %0d", what, opened,
               rise_cycle, expected_rise);
      if (rise_cycle != expected_rise) fail($sformatf("%s: o_h_ready rose in cycle %0d, expected %0d", what, rise_cycle,
                                                      expected_rise));
    end
    $display("tb_fine_place: %s, %0d writes left the queue in order", what, writes_out - writes_before);
  endtask

  task automatic test_fill();
    kind_e kinds[$];

    // One write per hit
    kinds.delete();
    repeat (12) kinds.push_back($urandom_range(1) ? KIND_MAIN : KIND_NEXT_ONLY);
    fill("one write a hit", kinds);

    // Two writes per hit
    kinds.delete();
    repeat (8) begin
      case ($urandom_range(2))
        0: kinds.push_back(KIND_MAIN_NEXT);
        1: kinds.push_back(KIND_PREV_MAIN);
        default: kinds.push_back(KIND_THREE);
      endcase
    end
    fill("two writes a hit", kinds);

    // Markers behind a blocked write
    kinds.delete();
    kinds.push_back(KIND_MAIN);
    repeat (10) kinds.push_back(KIND_MARKER);
    fill("markers behind a write", kinds);

    // Markers among the writes
    kinds.delete();
    kinds.push_back(KIND_MARKER);
    fill("a marker alone", kinds);
    kinds = '{KIND_MAIN, KIND_MAIN_NEXT, KIND_MARKER, KIND_NEXT_ONLY, KIND_MARKER};
    fill("markers among the writes", kinds);
  endtask

  task automatic test_random();
    int ready_permille;
    int offer_permille;
    int phase_left;
    phase_left = 0;
    ready_permille = 0;
    offer_permille = 0;
    offering = 1'b1;
    for (int c = 0; c < RANDOM_CYCLES; c++) begin
      if (phase_left == 0) begin
        case ($urandom_range(3))
          0: ready_permille = 0;
          1: ready_permille = 300;
          2: ready_permille = 700;
          default: ready_permille = 1000;
        endcase
        offer_permille = $urandom_range(1) ? 1000 : 400;
        phase_left = $urandom_range(200, 30);
      end
      phase_left--;
      if (offers.size() == 0 && $urandom_range(999) < offer_permille) offers.push_back(make_item(random_kind()));
      wr_ready = $urandom_range(999) < ready_permille;
      drive();
      step();
      if (c % 1000 == 999) begin
        $display("tb_fine_place: cycle %0d, %0d items taken, %0d writes and %0d markers out", cycle, taken, writes_out,
                 markers_out);
      end
    end
    offering = 1'b0;
    drain();
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "fill";
    $display("tb_fine_place: test %s", test_name);
    errors = 0;
    cycle = 0;
    checking = 1'b0;
    offering = 1'b0;
    next_number = 0;
    popped_last = 1'b0;
    held_last = 0;
    marker_lag = -1;
    taken = 0;
    writes_out = 0;
    markers_out = 0;
    no_bunch_expected = 0;
    no_bunch_seen = 0;
    open_cycles = 0;
    full_cycles = 0;
    worst_occupancy = 0;
    rise_cycle = -1;
    rst_n = 1'b0;
    wr_ready = 1'b0;
    drive();

    // Reset and settle
    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(4);
    checking = 1'b1;

    case (test_name)
      "fill": test_fill();
      "random": test_random();
      default: begin
        $display("FAIL: unknown test %s", test_name);
        $fatal(1, "tb_fine_place: unknown test");
      end
    endcase

    if (no_bunch_seen != no_bunch_expected) begin
      fail($sformatf("o_cnt_no_bunch pulsed %0d times, expected %0d", no_bunch_seen, no_bunch_expected));
    end
    $display("tb_fine_place: %0d items taken, %0d writes and %0d markers out, %0d hits without a bunch", taken,
             writes_out, markers_out, no_bunch_seen);
    $display("tb_fine_place: %0d cycles with a full queue, most entries queued %0d", full_cycles, worst_occupancy);
    $display("tb_fine_place: %0d cycles in which the reserve's two readings differ", open_cycles);
    if (errors == 0) begin
      $display("PASS: tb_fine_place %s", test_name);
    end else begin
      $display("FAIL: tb_fine_place %s, %0d errors", test_name, errors);
      $error("tb_fine_place failed");
    end
    $finish;
  end

endmodule
