// Fine stamp store harness under random stimulus

module tb_formal_fine
  import gr_pkg::*;
#(
    parameter int COLUMNS      = 2,
    parameter int CHANNELS     = 2,
    parameter int STREAM_DEPTH = 1,
    parameter int WQ_DEPTH     = 4
);

  localparam time PERIOD = 2604;
  localparam int BUNCH_CYCLES = 8;
  localparam int WATCHES = COLUMNS;
  localparam int BUNCH_UNITS = 307;
  localparam int OLD_BUNCHES = 16;

  logic clk = 1'b0;
  int unsigned steps = 40000;
  int unsigned read_permille = 300;
  int unsigned latch_permille = 60;

  // Stimulus
  logic srst = 1'b0;
  ts_t ts_start;
  logic step = 1'b0;
  logic msg_valid = 1'b0;
  fine_msg_t msg = '0;
  logic [CHANNELS-1:0] latch = '0;
  logic [CHANNELS-1:0][TS_W-1:0] latch_ts = '0;
  logic [CHANNELS-1:0] pending = '0;
  logic sel_valid = 1'b0;
  ch_t sel = '0;
  logic discard = 1'b0;
  logic marker_ack = 1'b0;
  logic ref_valid = 1'b0;
  ts_t ref_ts = '0;
  logic h_valid = 1'b0;
  fine_time_t h_time = '0;
  fine_cand_t cand = '0;
  logic rd_req_valid = 1'b0;
  fine_rd_req_t rd_req = '0;
  ch_t watch_ch[WATCHES];

  // World state of the testbench
  int unsigned reset_left = 0;
  int unsigned step_at = BUNCH_CYCLES - 1;
  int unsigned since = 0;
  int unsigned gap = 0;
  int unsigned msg_at = 2;
  int unsigned ref_at = 1;
  ts_t bunch_seen;
  logic msg_sent = 1'b0;
  logic ref_sent = 1'b0;
  logic known[1 << TS_W];
  logic known_col_valid[1 << TS_W];
  col_t known_col[1 << TS_W];
  logic [COLUMNS-1:0] assigned = '0;
  logic draining = 1'b0;
  logic drain_granted = 1'b0;
  col_t drain_col = '0;
  int unsigned drain_ch = 0;
  int unsigned slow_left = 0;

  // Activity seen
  int unsigned messages = 0;
  int unsigned latches = 0;
  int unsigned markers = 0;
  int unsigned completions = 0;
  int unsigned drains = 0;
  int unsigned resets = 0;
  int unsigned watched_writes[WATCHES];
  int unsigned watched_drops[WATCHES];
  int unsigned stale_clears[WATCHES];
  int unsigned writes_before_done[WATCHES];

  always #(PERIOD / 2) clk = ~clk;

  // Watch every column, each on its own channel
  for (genvar index = 0; index < WATCHES; index++) begin : g_watch
    formal_fine #(
        .COLUMNS     (COLUMNS),
        .CHANNELS    (CHANNELS),
        .STREAM_DEPTH(STREAM_DEPTH),
        .WQ_DEPTH    (WQ_DEPTH),
        .BUNCH_CYCLES(BUNCH_CYCLES),
        .INDUCTION   (1'b1)
    ) u_fine (
        .i_clk         (clk),
        .i_srst        (srst),
        .i_ts_start    (ts_start),
        .i_step        (step),
        .i_msg_valid   (msg_valid),
        .i_msg         (msg),
        .i_latch       (latch),
        .i_latch_ts    (latch_ts),
        .i_pending     (pending),
        .i_sel_valid   (sel_valid),
        .i_sel         (sel),
        .i_discard     (discard),
        .i_marker_ack  (marker_ack),
        .i_ref_valid   (ref_valid),
        .i_ref_ts      (ref_ts),
        .i_h_valid     (h_valid),
        .i_h_time      (h_time),
        .i_cand        (cand),
        .i_rd_req_valid(rd_req_valid),
        .i_rd_req      (rd_req),
        .i_watch_col   (col_t'(index)),
        .i_watch_ch    (watch_ch[index])
    );

    // Count the stamps written and dropped in the watched column, and the stale entries cleared
    always @(posedge clk) begin
      if (u_fine.write_watch) watched_writes[index]++;
      if (u_fine.rst_n && u_fine.u_store.access_write_r && !u_fine.u_store.write_now
          && u_fine.u_store.access_r.col == col_t'(index))
        watched_drops[index]++;
      if (u_fine.msg_watch && u_fine.u_store.valid_r[index][watch_ch[index]]) stale_clears[index]++;
      if (u_fine.write_watch && !u_fine.col_done[index]) writes_before_done[index]++;
    end
  end

  // Return true with a chance of permille in a thousand
  function automatic bit chance(int unsigned permille);
    return $urandom_range(999) < permille;
  endfunction

  // Bunch as the history gives it: its message, inside the 32 bunches up to the count copy
  function automatic fine_bunch_t bunch_of(ts_t ts, fine_time_t t_ref, logic ref_present);
    fine_bunch_t bunch;
    ts_t age;
    age = g_watch[0].u_fine.core_ts_r - ts;
    bunch = '0;
    bunch.ts = ts;
    bunch.ref_valid = ref_present;
    bunch.t_ref = t_ref;
    bunch.msg_valid = known[ts] && age < ts_t'(FINE_HIST);
    bunch.col_valid = known_col_valid[ts];
    bunch.col = known_col[ts];
    return bunch;
  endfunction

  // Give the head hit a time and its candidates, from the earliest bunch it can be written for
  task automatic place_head(ts_t label);
    fine_time_t  t_ref;
    int unsigned offset;
    t_ref = fine_time_t'($urandom);
    if (chance(300)) begin
      // Just after the reference edge of the next bunch, so written for both
      offset = $urandom_range(31);
      cand.main = bunch_of(label + 1'b1, t_ref, 1'b1);
      cand.prev = bunch_of(label, t_ref - fine_time_t'(BUNCH_UNITS), !chance(50));
      cand.next = bunch_of(label + 2'd2, t_ref + fine_time_t'(BUNCH_UNITS), 1'b0);
    end else begin
      // Inside the bunch, or inside the guard before the next reference edge
      offset = $urandom_range(32, BUNCH_UNITS - 1);
      cand.main = bunch_of(label, t_ref, !chance(50));
      cand.prev = bunch_of(label - 1'b1, t_ref - fine_time_t'(BUNCH_UNITS), 1'b0);
      cand.next = bunch_of(label + 1'b1, t_ref + fine_time_t'(BUNCH_UNITS), !chance(50));
    end
    h_time = t_ref + fine_time_t'(offset);
  endtask

  // Lowest bunch an edge latched now can belong to
  function automatic ts_t label_low();
    ts_t low;
    ts_t after_ref;
    ts_t gain;
    low = g_watch[0].u_fine.core_ts_r - ts_t'(FINE_DONE_AGE - 1);
    if (g_watch[0].u_fine.ref_recent) begin
      after_ref = g_watch[0].u_fine.ref_last_r - 1'b1;
      gain = after_ref - low;
      if (!gain[TS_W-1]) low = after_ref;
    end
    return low;
  endfunction

  // Drive the inputs of the next edge
  task automatic drive();
    ts_t core_ts;
    ts_t low;
    logic room;
    logic [CHANNELS-1:0] held;
    col_t col;
    logic [COLUMNS-1:0] free;

    core_ts = g_watch[0].u_fine.core_ts_r;
    held = g_watch[0].u_fine.held_r;
    room = g_watch[0].u_fine.stream_room;

    // Core soft reset, which empties the history and the stream
    if (reset_left != 0) begin
      reset_left--;
    end else if (chance(1)) begin
      reset_left = $urandom_range(1, 6);
      resets++;
      foreach (known[ts]) known[ts] = 1'b0;
      assigned = '0;
      draining = 1'b0;
    end
    srst = reset_left != 0;

    // Bunch count copy, one message and one reference pairing per bunch
    if (core_ts != bunch_seen) begin
      bunch_seen = core_ts;
      since = 0;
      known[core_ts] = 1'b0;
      step_at = $urandom_range(BUNCH_CYCLES - 1, BUNCH_CYCLES + 2);
      msg_at = $urandom_range(2, 3);
      ref_at = $urandom_range(0, 2);
      msg_sent = 1'b0;
      ref_sent = 1'b0;
    end
    step = since >= step_at;
    gap  = since;
    since++;

    // Head of the stream
    h_valid = !srst && g_watch[0].u_fine.stream_count_r != '0 &&
        (chance(slow_left != 0 ? 50 : 400) ||
         ts_t'(core_ts + 1'b1 - g_watch[0].u_fine.head.ts) >= ts_t'(OLD_BUNCHES));
    cand = '0;
    h_time = fine_time_t'($urandom);
    if (h_valid && !g_watch[0].u_fine.head.marker) place_head(g_watch[0].u_fine.head.ts);

    // Drain a completed column promptly, one request per channel
    if (draining && drain_granted) begin
      drain_ch++;
      if (drain_ch == CHANNELS) draining = 1'b0;
    end
    if (!draining && !srst) begin
      for (int column = 0; column < COLUMNS; column++) begin
        if (!draining && assigned[column] && g_watch[0].u_fine.col_done[column] && chance(
                500
            )) begin
          draining = 1'b1;
          drain_col = col_t'(column);
          drain_ch = 0;
          assigned[column] = 1'b0;
          drains++;
        end
      end
    end
    rd_req_valid = draining && !srst && chance(700);
    rd_req.col = drain_col;
    rd_req.ch = ch_t'(drain_ch);

    msg_valid = 1'b0;
    if (!srst && g_watch[0].u_fine.msg_ready_r && !msg_sent && gap >= msg_at) begin
      msg_sent = 1'b1;
      if (!chance(50)) begin
        // Prefer a free column; now and then reopen one that still waits for its drain
        free = ~assigned;
        if (draining) free[drain_col] = 1'b0;
        do
        col = col_t'($urandom_range(COLUMNS - 1));
        while ((draining && col == drain_col) || (free != '0 && !free[col] && !chance(
            100
        )));
        msg_valid = 1'b1;
        msg.ts = core_ts;
        msg.col = col;
        msg.valid = free != '0 ? chance(600) : chance(100);
        known[core_ts] = 1'b1;
        known_col_valid[core_ts] = msg.valid;
        known_col[core_ts] = col;
        if (msg.valid) assigned[col] = 1'b1;
        messages++;
      end
    end

    ref_valid = 1'b0;
    if (!srst && !ref_sent && gap >= ref_at) begin
      ref_sent = 1'b1;
      if (!chance(80)) begin
        ref_valid = 1'b1;
        ref_ts = core_ts;
      end
    end

    // Edges, often of the lowest bunch still allowed
    low   = label_low();
    latch = '0;
    for (int register = 0; register < CHANNELS; register++) begin
      if (!held[register] && chance(latch_permille)) begin
        latch[register] = 1'b1;
        latch_ts[register] = chance(500) ? low :
            low + ts_t'($urandom_range(int'(ts_t'(core_ts + 1'b1 - low))));
        latches++;
      end
    end

    // Pending registers: every held one, and some in hold-off
    for (int register = 0; register < CHANNELS; register++) begin
      pending[register] = held[register] || chance(100);
    end

    // Markers and selects share the slot; reads slow down now and then
    if (slow_left != 0) slow_left--;
    else if (chance(5)) slow_left = $urandom_range(20, 200);
    marker_ack = !srst && g_watch[0].u_fine.marker_req && room && chance(400);
    sel_valid = 1'b0;
    discard = 1'b0;
    if (!srst && !marker_ack && chance(slow_left != 0 ? 20 : read_permille)) begin
      sel = ch_t'($urandom_range(CHANNELS - 1));
      sel_valid = 1'b1;
    end

    // Read an old edge first, because the read age of a register is bounded
    for (int register = 0; register < CHANNELS; register++) begin
      if (!srst && !marker_ack && held[register]
          && ts_t'(core_ts + 1'b1 - g_watch[0].u_fine.label_r[register]) >= ts_t'(OLD_BUNCHES)) begin
        sel = ch_t'(register);
        sel_valid = 1'b1;
      end
    end
    if (sel_valid) begin
      discard   = chance(50);
      sel_valid = pending[sel] && (!held[sel] || discard || room);
    end

  endtask

  // Count markers and completions of the first harness, and note a granted stamp read
  always @(posedge clk) begin
    drain_granted <= rd_req_valid && g_watch[0].u_fine.rd_req_ready;
    if (g_watch[0].u_fine.marker_valid) markers++;
    if (g_watch[0].u_fine.done_valid) completions++;
  end

  initial begin
    void'($value$plusargs("steps=%d", steps));
    void'($value$plusargs("reads=%d", read_permille));
    void'($value$plusargs("latches=%d", latch_permille));
    ts_start   = ts_t'($urandom);
    bunch_seen = ts_start;
    foreach (known[ts]) known[ts] = 1'b0;
    foreach (watch_ch[index]) watch_ch[index] = ch_t'($urandom_range(CHANNELS - 1));
    foreach (watched_writes[index]) begin
      watched_writes[index] = 0;
      watched_drops[index] = 0;
      stale_clears[index] = 0;
      writes_before_done[index] = 0;
    end
    $display("tb_formal_fine: %0d steps, reads %0d and edges %0d in 1,000 cycles, first bunch %0d",
             steps, read_permille, latch_permille, ts_start);

    for (int unsigned cycle = 1; cycle <= steps; cycle++) begin
      @(posedge clk);
      #(PERIOD / 8);
      drive();
      if (cycle % 10000 == 0)
        $display(
            "tb_formal_fine: step %0d, %0d messages, %0d markers, %0d drains, %0d stamps in watched columns",
            cycle,
            messages,
            markers,
            drains,
            watched_writes.sum()
        );
    end

    $display(
        "tb_formal_fine: %0d messages, %0d edges, %0d markers, %0d completions, %0d drains, %0d resets",
        messages, latches, markers, completions, drains, resets);
    $display(
        "tb_formal_fine: watched columns: %0d stamps written, %0d dropped, %0d stale entries cleared",
        watched_writes.sum(), watched_drops.sum(), stale_clears.sum());
    $display("tb_formal_fine: %0d stamps written while the column's bunch was not yet complete",
             writes_before_done.sum());
    if (messages < steps / 20 || markers < steps / 200 || drains < steps / 1000 || watched_writes.sum() < steps / 400
        || watched_drops.sum() == 0 || stale_clears.sum() == 0 || resets == 0) begin
      $display("FAIL: tb_formal_fine saw too little activity");
      $fatal(1);
    end
    $display("PASS: tb_formal_fine");
    $finish;
  end

endmodule
