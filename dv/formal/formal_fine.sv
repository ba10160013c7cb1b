// Fine stamp store proof harness

module formal_fine
  import gr_pkg::*;
#(
    parameter int COLUMNS      = 4,
    parameter int CHANNELS     = 4,
    parameter int STREAM_DEPTH = 2,
    parameter int WQ_DEPTH     = FINE_WQ_DEPTH,
    parameter int BUNCH_CYCLES = 8,
    parameter int LABEL_AGE    = 64,
    parameter bit INDUCTION    = 1'b0
) (
    input logic                                  i_clk,
    input logic                                  i_srst,
    input ts_t                                   i_ts_start,
    input logic                                  i_step,
    input logic                                  i_msg_valid,
    input fine_msg_t                             i_msg,
    input logic         [CHANNELS-1:0]           i_latch,
    input logic         [CHANNELS-1:0][TS_W-1:0] i_latch_ts,
    input logic         [CHANNELS-1:0]           i_pending,
    input logic                                  i_sel_valid,
    input ch_t                                   i_sel,
    input logic                                  i_discard,
    input logic                                  i_marker_ack,
    input logic                                  i_ref_valid,
    input ts_t                                   i_ref_ts,
    input logic                                  i_h_valid,
    input fine_time_t                            i_h_time,
    input fine_cand_t                            i_cand,
    input logic                                  i_rd_req_valid,
    input fine_rd_req_t                          i_rd_req,
    input col_t                                  i_watch_col,
    input ch_t                                   i_watch_ch
);

  localparam int GAP_W = $clog2(BUNCH_CYCLES + 1);
  localparam int COUNT_W = $clog2(STREAM_DEPTH + 1);
  localparam int AGE_W = $clog2(LABEL_AGE + 1);
  localparam int REF_RECENT = 8;

  typedef logic [GAP_W-1:0] gap_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [AGE_W-1:0] age_t;

  // Item of the read stream, a hit with the earliest bunch it can be written for, or a marker
  typedef struct packed {
    logic marker;
    ts_t  ts;
    ch_t  ch;
  } item_t;

  logic [1:0] edges_r = '0;
  logic hard_rst_n;
  logic rst_n;

  // Bunch count copy and column messages
  ts_t core_ts_r;
  gap_t gap_r;
  logic step;
  logic msg_ready_r;
  logic msg_seen_r;
  ts_t msg_last_r;
  logic msg_watch;

  // Reference pairings
  logic ref_seen_r;
  ts_t ref_last_r;
  logic [3:0] ref_steps_r;
  logic ref_recent;
  ts_t ref_step;
  ts_t ref_age;

  // Hit registers and the read stream
  logic [CHANNELS-1:0] held_r;
  ts_t label_r[CHANNELS];
  item_t stream_r[STREAM_DEPTH];
  count_t stream_count_r;
  item_t head;
  logic stream_room;
  logic push_hit;
  logic push_marker;
  item_t push_item;
  logic pop;

  // Units under proof
  fine_hit_t h;
  logic h_ready;
  logic wr_valid;
  fine_wr_t wr;
  logic wr_ready;
  logic marker_valid;
  ts_t marker_ts;
  logic marker_req;
  ts_t marker_req_ts;
  logic done_valid;
  ts_t done_ts;
  logic rd_req_ready;
  colmask_t col_done;

  // Watched column and entry
  col_t watch_col_r;
  ch_t watch_ch_r;
  logic watch_owned_r;
  ts_t watch_owner_r;
  age_t watch_age_r;
  logic write_watch;
  logic wrote_r;
  ts_t wrote_ts_r;
  logic stale_r;
  logic drained_r;

  // Hard reset for two edges
  always_ff @(posedge i_clk) if (edges_r != 2'd2) edges_r <= edges_r + 2'd1;

  assign hard_rst_n = edges_r == 2'd2;
  assign rst_n = hard_rst_n && !i_srst;

  // ---------------------------------------------------------------------------
  // Bunch count copy

  // Step the copy at most once in BUNCH_CYCLES core cycles, the first time at once
  assign step = i_step && (gap_r >= gap_t'(BUNCH_CYCLES - 1));

  always_ff @(posedge i_clk) begin
    if (!hard_rst_n) begin
      core_ts_r <= i_ts_start;
      gap_r <= gap_t'(BUNCH_CYCLES);
    end else if (step) begin
      core_ts_r <= core_ts_r + 1'b1;
      gap_r <= '0;
    end else if (gap_r != gap_t'(BUNCH_CYCLES)) begin
      gap_r <= gap_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Column messages and reference pairings

  // Take messages from the second cycle out of reset, as the unit top does
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      msg_ready_r <= 1'b0;
    end else begin
      msg_ready_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!hard_rst_n) begin
      msg_seen_r <= 1'b0;
    end else if (i_msg_valid) begin
      msg_seen_r <= 1'b1;
      msg_last_r <= i_msg.ts;
    end
  end

  // Follow the last pairing for REF_RECENT bunches, and forget it as the completion does
  always_ff @(posedge i_clk) begin
    if (!hard_rst_n) begin
      ref_seen_r <= 1'b0;
    end else if (i_ref_valid) begin
      ref_seen_r <= 1'b1;
      ref_last_r <= i_ref_ts;
    end else if (ref_age[TS_W-1]) begin
      ref_seen_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ref_valid) begin
      ref_steps_r <= 4'(step);
    end else if (step && ref_steps_r < 4'(REF_RECENT)) begin
      ref_steps_r <= ref_steps_r + 1'b1;
    end
  end

  assign ref_recent = ref_seen_r && ref_steps_r < 4'(REF_RECENT);
  assign ref_step = i_ref_ts - ref_last_r;
  assign ref_age = core_ts_r - ref_last_r;

  // ---------------------------------------------------------------------------
  // Hit registers

  // Latch an edge into an empty register, and empty a register when it is selected
  always_ff @(posedge i_clk) begin
    for (int register = 0; register < CHANNELS; register++) begin
      if (!rst_n) begin
        held_r[register] <= 1'b0;
      end else if (i_sel_valid && i_sel == ch_t'(register)) begin
        held_r[register] <= 1'b0;
      end else if (i_latch[register] && !held_r[register]) begin
        held_r[register]  <= 1'b1;
        label_r[register] <= i_latch_ts[register];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read stream

  // Keep reads and markers in the order of their slots, as the read pipeline and the hit queue do
  assign head = stream_r[0];
  assign stream_room = stream_count_r < count_t'(STREAM_DEPTH);
  assign push_hit = i_sel_valid && held_r[i_sel] && !i_discard;
  assign push_marker = i_marker_ack;
  assign pop = i_h_valid && h_ready;

  always_comb begin
    push_item = '0;
    if (push_marker) begin
      push_item.marker = 1'b1;
      push_item.ts = marker_req_ts;
    end else begin
      push_item.ts = label_r[i_sel];
      push_item.ch = i_sel;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      stream_count_r <= '0;
    end else begin
      stream_count_r <= stream_count_r + count_t'(push_hit || push_marker) - count_t'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < STREAM_DEPTH; slot++) begin
      if (pop) begin
        if (slot + 1 < STREAM_DEPTH) stream_r[slot] <= stream_r[slot+1];
        if ((push_hit || push_marker) && count_t'(slot + 1) == stream_count_r) begin
          stream_r[slot] <= push_item;
        end
      end else if ((push_hit || push_marker) && count_t'(slot) == stream_count_r) begin
        stream_r[slot] <= push_item;
      end
    end
  end

  always_comb begin
    h.marker = head.marker;
    h.ts = head.ts;
    h.ch = head.ch;
    h.time_ext = i_h_time;
  end

  // ---------------------------------------------------------------------------
  // Units under proof

  gr_fine_place #(
      .WQ_DEPTH(WQ_DEPTH)
  ) u_place (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_h_valid     (i_h_valid),
      .i_h           (h),
      .i_cand        (i_cand),
      .o_h_ready     (h_ready),
      .o_wr_valid    (wr_valid),
      .o_wr          (wr),
      .i_wr_ready    (wr_ready),
      .o_marker_valid(marker_valid),
      .o_marker_ts   (marker_ts),
      .o_cnt_no_bunch()
  );

  gr_fine_store #(
      .COLUMNS (COLUMNS),
      .CHANNELS(CHANNELS)
  ) u_store (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_msg_valid   (i_msg_valid),
      .i_msg         (i_msg),
      .i_wr_valid    (wr_valid),
      .i_wr          (wr),
      .o_wr_ready    (wr_ready),
      .i_rd_req_valid(i_rd_req_valid),
      .o_rd_req_ready(rd_req_ready),
      .i_rd_req      (i_rd_req),
      .o_rd_rsp_valid(),
      .o_rd_rsp      (),
      .i_done_valid  (done_valid),
      .i_done_ts     (done_ts),
      .o_col_done    (col_done)
  );

  gr_fine_done #(
      .CHANNELS(CHANNELS)
  ) u_done (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_core_ts     (core_ts_r),
      .i_ref_valid   (i_ref_valid),
      .i_ref_ts      (i_ref_ts),
      .i_pending     (i_pending),
      .i_sel_valid   (i_sel_valid),
      .i_sel         (i_sel),
      .o_marker_req  (marker_req),
      .o_marker_ts   (marker_req_ts),
      .i_marker_ack  (i_marker_ack),
      .i_marker_valid(marker_valid),
      .i_marker_ts   (marker_ts),
      .o_done_valid  (done_valid),
      .o_done_ts     (done_ts)
  );

  // ---------------------------------------------------------------------------
  // Watched column

  assign msg_watch   = i_msg_valid && i_msg.valid && i_msg.col == watch_col_r;
  assign write_watch = rst_n && u_store.write_now && u_store.access_r.col == watch_col_r;

  always_ff @(posedge i_clk) begin
    watch_col_r <= i_watch_col;
    watch_ch_r  <= i_watch_ch;
  end

  // Follow the owner of the watched column and count the bunches since its message
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      watch_owned_r <= 1'b0;
    end else if (msg_watch) begin
      watch_owned_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (msg_watch) begin
      watch_owner_r <= i_msg.ts;
      watch_age_r   <= age_t'(step);
    end else if (step && watch_age_r != age_t'(LABEL_AGE)) begin
      watch_age_r <= watch_age_r + 1'b1;
    end
  end

  // Note each stamp written into the watched column with its bunch
  always_ff @(posedge i_clk) begin
    wrote_r <= write_watch;
    wrote_ts_r <= u_store.access_r.ts;
  end

  // Mark the watched entry stale from a message for its column until a stamp is written into it
  always_ff @(posedge i_clk) begin
    if (!hard_rst_n) begin
      stale_r <= 1'b0;
    end else if (write_watch && u_store.access_r.ch == watch_ch_r) begin
      stale_r <= 1'b0;
    end else if (msg_watch) begin
      stale_r <= 1'b1;
    end
  end

  // Note a drain read of the watched column until the column is assigned again
  always_ff @(posedge i_clk) begin
    if (!hard_rst_n) begin
      drained_r <= 1'b0;
    end else if (msg_watch) begin
      drained_r <= 1'b0;
    end else if (rst_n && rd_req_ready && i_rd_req.col == watch_col_r) begin
      drained_r <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Rules of the world outside the units

  // An edge of a bunch latches before that bunch's completion can start: no reference of a bunch
  // two later has been paired and the count copy is at most three bunches on
  function automatic logic label_ok(ts_t label);
    ts_t back;
    ts_t lead;
    back = core_ts_r + 1'b1 - label;
    lead = ref_last_r - label;
    return back <= ts_t'(FINE_DONE_AGE) && !(ref_recent && !lead[TS_W-1] && lead >= ts_t'(2));
  endfunction

  // A candidate that can take a stamp is the hit's bunch or the next one, inside the history, and
  // names the watched column only for a bunch whose message named it
  function automatic logic candidate_ok(fine_bunch_t bunch, ts_t label);
    ts_t offset;
    ts_t age;
    ts_t behind;
    offset = bunch.ts - label;
    age = core_ts_r - bunch.ts;
    behind = watch_owner_r - bunch.ts;
    return !(bunch.ref_valid && bunch.msg_valid && bunch.col_valid) || (offset <= ts_t'(1)
        && age < ts_t'(FINE_HIST) && int'(bunch.col) < COLUMNS && (bunch.col != watch_col_r
        || (watch_owned_r && watch_age_r < age_t'(FINE_HIST) && behind < ts_t'(FINE_HIST))));
  endfunction

  logic [CHANNELS-1:0] latch_ok;
  logic [CHANNELS-1:0] age_ok;
  logic stream_age_ok;
  logic message_ok;
  logic reference_ok;
  logic select_ok;
  logic marker_ok;
  logic prev_ok;
  logic main_ok;
  logic next_ok;
  logic head_ok;
  logic drain_ok;
  logic watch_ok;

  always_comb begin
    for (int register = 0; register < CHANNELS; register++) begin
      latch_ok[register] = !rst_n || !i_latch[register] || held_r[register] ||
          label_ok(i_latch_ts[register]);
      age_ok[register] = !held_r[register] || ((core_ts_r + 1'b1 - label_r[register]) < ts_t'(LABEL_AGE)
          && i_pending[register]);
    end
    stream_age_ok = !marker_req || (core_ts_r + 1'b1 - marker_req_ts) < ts_t'(LABEL_AGE);
    for (int slot = 0; slot < STREAM_DEPTH; slot++) begin
      if (count_t'(slot) < stream_count_r
          && (core_ts_r + 1'b1 - stream_r[slot].ts) >= ts_t'(LABEL_AGE)) begin
        stream_age_ok = 1'b0;
      end
    end
  end

  assign message_ok = !i_msg_valid || (msg_ready_r && i_msg.ts == core_ts_r
      && int'(i_msg.col) < COLUMNS && !(msg_seen_r && i_msg.ts == msg_last_r));
  assign reference_ok = !i_ref_valid || (rst_n && (core_ts_r - i_ref_ts) <= ts_t'(1)
      && (!ref_seen_r || (ref_step != '0 && !ref_step[TS_W-1])));
  assign select_ok = !i_sel_valid || (rst_n && int'(i_sel) < CHANNELS && i_pending[i_sel]
      && !i_marker_ack && (!push_hit || stream_room));
  assign marker_ok = !i_marker_ack || (rst_n && marker_req && stream_room);
  assign prev_ok = candidate_ok(i_cand.prev, head.ts);
  assign main_ok = candidate_ok(i_cand.main, head.ts);
  assign next_ok = candidate_ok(i_cand.next, head.ts);
  assign head_ok = !i_h_valid || (rst_n && stream_count_r != '0 && (head.marker || (prev_ok
      && main_ok && next_ok)));
  assign drain_ok = !i_rd_req_valid || (rst_n && int'(i_rd_req.col) < COLUMNS
      && int'(i_rd_req.ch) < CHANNELS && col_done[i_rd_req.col]
      && !(i_msg_valid && i_msg.valid && i_msg.col == i_rd_req.col));
  assign watch_ok = int'(i_watch_col) < COLUMNS && int'(i_watch_ch) < CHANNELS
      && (edges_r == '0 || (i_watch_col == watch_col_r && i_watch_ch == watch_ch_r));

`ifdef FORMAL
  always_comb begin
    assume (watch_ok);
    assume (message_ok);
    assume (reference_ok);
    assume (&latch_ok);
    assume (&age_ok);
    assume (stream_age_ok);
    assume (select_ok);
    assume (marker_ok);
    assume (head_ok);
    assume (drain_ok);
  end

  always_comb begin
    if (hard_rst_n) begin
      p_owned :
      assert (!wrote_r || (u_store.owned_r[watch_col_r]
          && u_store.owner_r[watch_col_r] == wrote_ts_r));
      p_cleared : assert (!(stale_r && u_store.valid_r[watch_col_r][watch_ch_r]));
      p_drain_complete : assert (!(drained_r && write_watch));
    end
  end

`else
  // Check the stimulus against the rules of the world
  a_rule_watch :
  assert property (@(posedge i_clk) disable iff (!hard_rst_n) watch_ok)
  else $error("formal_fine: stimulus breaks the watched entry rule");

  a_rule_message :
  assert property (@(posedge i_clk) disable iff (!hard_rst_n) message_ok)
  else $error("formal_fine: stimulus breaks the message rule");

  a_rule_reference :
  assert property (@(posedge i_clk) disable iff (!hard_rst_n) reference_ok)
  else $error("formal_fine: stimulus breaks the reference rule");

  a_rule_latch :
  assert property (@(posedge i_clk) disable iff (!hard_rst_n) &latch_ok)
  else $error("formal_fine: stimulus breaks the edge rule");

  a_rule_age :
  assert property (@(posedge i_clk) disable iff (!hard_rst_n) &age_ok)
  else $error("formal_fine: stimulus breaks the register age rule");

  a_rule_stream_age :
  assert property (@(posedge i_clk) disable iff (!hard_rst_n) stream_age_ok)
  else $error("formal_fine: stimulus breaks the stream age rule");

  a_rule_select :
  assert property (@(posedge i_clk) disable iff (!hard_rst_n) select_ok)
  else $error("formal_fine: stimulus breaks the select rule");

  a_rule_marker :
  assert property (@(posedge i_clk) disable iff (!hard_rst_n) marker_ok)
  else $error("formal_fine: stimulus breaks the marker rule");

  a_rule_head :
  assert property (@(posedge i_clk) disable iff (!hard_rst_n) head_ok)
  else $error("formal_fine: stimulus breaks the candidate rule");

  a_rule_drain :
  assert property (@(posedge i_clk) disable iff (!hard_rst_n) drain_ok)
  else $error("formal_fine: stimulus breaks the drain rule");

  // Check the properties in the simulator
  a_owned :
  assert property (@(posedge i_clk) disable iff (!hard_rst_n) wrote_r |-> u_store.owned_r[watch_col_r]
      && u_store.owner_r[watch_col_r] == wrote_ts_r)
  else
    $error(
        "formal_fine: stamp of bunch %0d written into column %0d of another bunch",
        wrote_ts_r,
        watch_col_r
    );

  a_cleared :
  assert property (@(posedge i_clk) disable iff (!hard_rst_n)
      !(stale_r && u_store.valid_r[watch_col_r][watch_ch_r]))
  else
    $error(
        "formal_fine: entry %0d of column %0d valid after its column was assigned again",
        watch_ch_r,
        watch_col_r
    );

  a_drain_complete :
  assert property (@(posedge i_clk) disable iff (!hard_rst_n) !(drained_r && write_watch))
  else
    $error(
        "formal_fine: stamp of bunch %0d written into column %0d after its drain started",
        u_store.access_r.ts,
        watch_col_r
    );
`endif

  // Strengthen the induction. A stamp in flight is for a bunch not yet complete, too old to be
  // looked up, or not for the owner of the watched column. The reads behind a marker are for later
  // bunches, and a queued write leaves within 16 cycles, so its bunch is never completed late while
  // it waits.
  if (INDUCTION) begin : g_induction
    localparam int WQ_PTR_W = $clog2(WQ_DEPTH);
    localparam int WRITE_AGE = FINE_HIST + 1;
    localparam int QUEUE_CYCLES = 2 * WQ_DEPTH - 1;

    typedef logic [WQ_PTR_W-1:0] wq_ptr_t;

    logic [4:0] slot_cycles_r[WQ_DEPTH];
    logic [1:0] slot_steps_r[WQ_DEPTH];

    logic requested_r;
    ts_t requested_ts_r;
    ts_t requested_age;
    logic completed_r;

    assign requested_age = core_ts_r - requested_ts_r;

    // Note a bunch completed since reset
    always_ff @(posedge i_clk) begin
      if (!rst_n) begin
        completed_r <= 1'b0;
      end else if (u_done.started_r && u_done.complete) begin
        completed_r <= 1'b1;
      end
    end

    // Note the last marker requested since reset
    always_ff @(posedge i_clk) begin
      if (!rst_n) begin
        requested_r <= 1'b0;
      end else if (u_done.request) begin
        requested_r <= 1'b1;
        requested_ts_r <= u_done.bunch_r;
      end else if (requested_age[TS_W-1]) begin
        requested_r <= 1'b0;
      end
    end

    // Count the cycles and bunch steps since each queue slot was written
    always_ff @(posedge i_clk) begin
      for (int slot = 0; slot < WQ_DEPTH; slot++) begin
        if ((u_place.stage_push_first_r && wq_ptr_t'(slot) == u_place.wr_ptr_r)
            || (u_place.stage_push_second_r && wq_ptr_t'(slot) == u_place.wr_ptr_r + 1'b1)) begin
          slot_cycles_r[slot] <= '0;
          slot_steps_r[slot]  <= '0;
        end else begin
          if (slot_cycles_r[slot] != '1) slot_cycles_r[slot] <= slot_cycles_r[slot] + 1'b1;
          if (step && slot_steps_r[slot] != '1) slot_steps_r[slot] <= slot_steps_r[slot] + 1'b1;
        end
      end
    end

    // Difference of two counts inside low to high, which lie below the count's range
    function automatic logic span(ts_t value, int low, int high);
      return value >= ts_t'(low) && value <= ts_t'(high);
    endfunction

    ts_t  done_next;
    ts_t  bunch;
    logic started;
    logic owned;
    ts_t  owner;

    assign done_next = u_done.done_next_r;
    assign bunch = u_done.bunch_r;
    assign started = u_done.started_r;
    assign owned = u_store.owned_r[watch_col_r];
    assign owner = u_store.owner_r[watch_col_r];

    // Stamp of a bunch that can still reach the watched column's owner after its completion
    function automatic logic exposed(ts_t ts);
      return !span(ts - done_next, 0, FINE_DONE_LAG + 2) && owned && owner == ts &&
          watch_age_r != age_t'(LABEL_AGE);
    endfunction

    // Read that can still give a stamp to an exposed bunch
    function automatic logic read_exposed(ts_t label);
      return (exposed(label) && span(core_ts_r - label, 0, FINE_HIST - 1)) ||
          (exposed(label + 1'b1) && span(core_ts_r - label - 1'b1, 0, FINE_HIST - 1));
    endfunction

    // Marker of a bunch before the tracked one, and not after the last marker requested
    function automatic logic marker_behind(ts_t marker);
      return span(bunch - marker, 1, LABEL_AGE + 8) && requested_r &&
          span(requested_ts_r - marker, 0, LABEL_AGE + 8);
    endfunction

    // Write in flight and its age bound
    function automatic logic write_ok(fine_wr_t write, int age);
      return span(core_ts_r - write.ts, 0, age) &&
          !(write.col == watch_col_r && exposed(write.ts)) && int'(write.col) < COLUMNS &&
          (write.col != watch_col_r ||
           (watch_owned_r && span(watch_owner_r - write.ts, 0, LABEL_AGE - 1) &&
            int'(watch_age_r) <= int'(ts_t'(core_ts_r - write.ts))));
    endfunction

    logic marker_ahead;
    ts_t  marker_last;
    logic order_ok;
    logic queue_ok;
    logic time_ok;
    logic stream_ok;
    logic held_ok;
    logic access_ok;

    always_comb begin
      // Write queue in order from its head, then the push stage
      order_ok = 1'b1;
      queue_ok = 1'b1;
      time_ok = 1'b1;
      marker_ahead = 1'b0;
      marker_last = '0;
      for (int index = 0; index < WQ_DEPTH; index++) begin
        automatic wq_ptr_t slot = u_place.rd_ptr_r + wq_ptr_t'(index);
        if (index < int'(u_place.count_r)) begin
          if (u_place.queue_r[slot].marker) begin
            if (marker_ahead && !span(u_place.queue_r[slot].wr.ts - marker_last, 1, 2 * LABEL_AGE))
              order_ok = 1'b0;
            if (!span(
                    core_ts_r - u_place.queue_r[slot].wr.ts, 1, LABEL_AGE + int'(slot_steps_r[slot])
                ) || !marker_behind(
                    u_place.queue_r[slot].wr.ts
                ))
              queue_ok = 1'b0;
            marker_ahead = 1'b1;
            marker_last  = u_place.queue_r[slot].wr.ts;
          end else begin
            if (!write_ok(u_place.queue_r[slot].wr, WRITE_AGE + int'(slot_steps_r[slot])))
              queue_ok = 1'b0;
            if (marker_ahead && !span(u_place.queue_r[slot].wr.ts - marker_last, 1, 2 * LABEL_AGE))
              order_ok = 1'b0;
          end
          if (int'(slot_cycles_r[slot]) + 2 * index + int'(u_store.turn_r == 1'b0) > QUEUE_CYCLES)
            time_ok = 1'b0;
          if (slot_steps_r[slot] != '0 && int'(slot_cycles_r[slot])
              < BUNCH_CYCLES * (int'(slot_steps_r[slot]) - 1) + int'(gap_r))
            time_ok = 1'b0;
        end
      end
      if (u_place.stage_push_first_r) begin
        if (u_place.stage_first_r.marker) begin
          if (marker_ahead && !span(u_place.stage_first_r.wr.ts - marker_last, 1, 2 * LABEL_AGE))
            order_ok = 1'b0;
          if (!span(
                  core_ts_r - u_place.stage_first_r.wr.ts, 1, LABEL_AGE - 1
              ) || !marker_behind(
                  u_place.stage_first_r.wr.ts
              ))
            queue_ok = 1'b0;
          marker_ahead = 1'b1;
          marker_last  = u_place.stage_first_r.wr.ts;
        end else begin
          if (!write_ok(u_place.stage_first_r.wr, FINE_HIST)) queue_ok = 1'b0;
          if (marker_ahead && !span(u_place.stage_first_r.wr.ts - marker_last, 1, 2 * LABEL_AGE))
            order_ok = 1'b0;
        end
      end
      if (u_place.stage_push_second_r) begin
        if (u_place.stage_second_r.marker || !u_place.stage_push_first_r || u_place.stage_first_r.marker
            || !write_ok(
                u_place.stage_second_r.wr, FINE_HIST
            ))
          queue_ok = 1'b0;
        if (marker_ahead && !span(u_place.stage_second_r.wr.ts - marker_last, 1, 2 * LABEL_AGE))
          order_ok = 1'b0;
      end

      // Read stream behind them
      stream_ok = 1'b1;
      for (int slot = 0; slot < STREAM_DEPTH; slot++) begin
        if (count_t'(slot) < stream_count_r) begin
          if (stream_r[slot].marker) begin
            if (marker_ahead && !span(stream_r[slot].ts - marker_last, 1, 2 * LABEL_AGE))
              stream_ok = 1'b0;
            if (!span(
                    core_ts_r - stream_r[slot].ts, 1, LABEL_AGE - 2
                ) || !marker_behind(
                    stream_r[slot].ts
                ))
              stream_ok = 1'b0;
            marker_ahead = 1'b1;
            marker_last  = stream_r[slot].ts;
          end else begin
            if (read_exposed(stream_r[slot].ts) || int'(stream_r[slot].ch) >= CHANNELS)
              stream_ok = 1'b0;
            if (marker_ahead && !span(stream_r[slot].ts - marker_last, 1, 2 * LABEL_AGE))
              stream_ok = 1'b0;
          end
        end
      end

      // Requested marker, then the registers
      if (u_done.req_r) begin
        if (marker_ahead && !span(u_done.req_ts_r - marker_last, 1, 2 * LABEL_AGE))
          stream_ok = 1'b0;
        if (!span(core_ts_r - u_done.req_ts_r, 1, LABEL_AGE - 2) || !marker_behind(u_done.req_ts_r))
          stream_ok = 1'b0;
        marker_ahead = 1'b1;
        marker_last  = u_done.req_ts_r;
      end

      held_ok = 1'b1;
      for (int register = 0; register < CHANNELS; register++) begin
        if (held_r[register]) begin
          if (read_exposed(label_r[register])) held_ok = 1'b0;
          if (marker_ahead && !span(label_r[register] - marker_last, 1, 2 * LABEL_AGE))
            held_ok = 1'b0;
          if (u_done.tracking_r && span(
                  bunch - label_r[register], 0, LABEL_AGE
              ) && !u_done.snapshot_r[register])
            held_ok = 1'b0;
        end
      end

      // Write in the store's access register
      access_ok = !u_store.access_write_r || write_ok(u_store.access_r, WRITE_AGE + 3);
    end

    logic hold_edges;
    logic hold_count;
    logic hold_fresh;
    logic hold_done;
    logic hold_ref;
    logic hold_closed;
    logic hold_requested;
    logic hold_watch;
    logic hold_queue;
    logic hold_order;
    logic hold_time;
    logic hold_stream;
    logic hold_held;
    logic hold_access;

    assign hold_edges = edges_r != 2'd3;
    assign hold_count = !hard_rst_n || (gap_r <= gap_t'(BUNCH_CYCLES)
            && stream_count_r <= count_t'(STREAM_DEPTH) && int'(u_place.count_r) <= WQ_DEPTH
            && u_place.wr_ptr_r == u_place.rd_ptr_r + wq_ptr_t'(u_place.count_r)
            && int'(u_place.count_r) + int'(u_place.stage_push_first_r) + int'(u_place.stage_push_second_r)
            <= (u_place.ready_r ? WQ_DEPTH - 2 : WQ_DEPTH));
    assign hold_fresh = !hard_rst_n || (started || (!u_place.stage_push_first_r && !u_place.stage_push_second_r
            && u_place.count_r == '0 && !u_store.access_write_r && !u_store.access_read_r
            && stream_count_r == '0 && held_r == '0 && !u_done.req_r && !u_done.tracking_r
            && !u_done.done_valid_r && !watch_owned_r && !u_store.owned_r[watch_col_r]
            && !msg_ready_r && !completed_r && !requested_r));
    assign hold_done = !hard_rst_n || (!started || (span(
        core_ts_r - done_next, 1, FINE_DONE_LAG
    ) && span(
        bunch - done_next, 0, FINE_DONE_LAG - 1
    ) && span(
        core_ts_r - bunch, 1, FINE_DONE_LAG
    ) && (core_ts_r - bunch != ts_t'(FINE_DONE_LAG) || u_done.tracking_r || gap_r < gap_t
          '(BUNCH_CYCLES - 1)) && (!u_done.done_valid_r || u_done.done_ts_r == done_next - 1'b1) &&
        (!u_done.tracking_r || (!label_ok(
        bunch
    ) && !label_ok(
        bunch - 1'b1
    )))));
    assign hold_ref = !hard_rst_n || ((!u_done.last_ref_valid_r || (ref_seen_r && ref_last_r == u_done.last_ref_ts_r))
            && (!ref_seen_r || (ref_steps_r < 4'(REF_RECENT)
            ? span(
        ref_age, int'(ref_steps_r), int'(ref_steps_r) + 1
    ) : (ref_steps_r == 4'(REF_RECENT) && span(
        ref_age, REF_RECENT, 1 << (TS_W - 1)
    )))));
    assign hold_closed = !hard_rst_n || ((!completed_r || !label_ok(
        done_next - 1'b1
    )) && (!(owned && u_store.done_r[watch_col_r]) || completed_r) &&
        (!u_done.done_valid_r || completed_r));
    assign hold_requested = !hard_rst_n || ((!u_done.req_r || (requested_r && requested_ts_r == u_done.req_ts_r))
            && (!requested_r || span(
        bunch - requested_ts_r, 1, 1 << (TS_W - 1)
    )) && (!requested_r || (!label_ok(
        requested_ts_r
    ) && span(
        requested_age, 2, 1 << (TS_W - 1)
    ))));
    assign hold_watch = !hard_rst_n || ((owned == watch_owned_r) && (!owned || owner == watch_owner_r)
            && (owned || u_store.done_r[watch_col_r]) && (!drained_r || u_store.done_r[watch_col_r])
            && (!watch_owned_r || watch_age_r == age_t'(LABEL_AGE) || (watch_age_r < age_t'(LABEL_AGE)
            && msg_seen_r && span(
        msg_last_r - watch_owner_r, 0, LABEL_AGE - 1
    ) && span(
        core_ts_r - msg_last_r, 0, LABEL_AGE - 1
    ) && core_ts_r - watch_owner_r == ts_t'(watch_age_r))) &&
        (!started || !owned || watch_age_r == age_t'(LABEL_AGE) ||
         (u_store.done_r[watch_col_r] ? span(
        done_next - owner, 1, LABEL_AGE
    ) : (span(
        owner - done_next, 0, FINE_DONE_LAG
    ) || (u_done.done_valid_r && u_done.done_ts_r == owner)))));
    assign hold_queue = !hard_rst_n || (queue_ok);
    assign hold_order = !hard_rst_n || (order_ok);
    assign hold_time = !hard_rst_n || (time_ok);
    assign hold_stream = !hard_rst_n || (stream_ok);
    assign hold_held = !hard_rst_n || (held_ok);
    assign hold_access = !hard_rst_n || (access_ok);

`ifdef FORMAL
    always_comb begin
      q_edges : assert (hold_edges);
      q_count : assert (hold_count);
      q_fresh : assert (hold_fresh);
      q_done : assert (hold_done);
      q_ref : assert (hold_ref);
      q_closed : assert (hold_closed);
      q_requested : assert (hold_requested);
      q_watch : assert (hold_watch);
      q_queue : assert (hold_queue);
      q_order : assert (hold_order);
      q_time : assert (hold_time);
      q_stream : assert (hold_stream);
      q_held : assert (hold_held);
      q_access : assert (hold_access);
    end
`else
    a_edges :
    assert property (@(posedge i_clk) hold_edges)
    else $error("formal_fine: invariant q_edges broken");

    a_count :
    assert property (@(posedge i_clk) hold_count)
    else $error("formal_fine: invariant q_count broken");

    a_fresh :
    assert property (@(posedge i_clk) hold_fresh)
    else $error("formal_fine: invariant q_fresh broken");

    a_done :
    assert property (@(posedge i_clk) hold_done)
    else $error("formal_fine: invariant q_done broken");

    a_ref :
    assert property (@(posedge i_clk) hold_ref)
    else $error("formal_fine: invariant q_ref broken");

    a_closed :
    assert property (@(posedge i_clk) hold_closed)
    else $error("formal_fine: invariant q_closed broken");

    a_requested :
    assert property (@(posedge i_clk) hold_requested)
    else $error("formal_fine: invariant q_requested broken");

    a_watch :
    assert property (@(posedge i_clk) hold_watch)
    else $error("formal_fine: invariant q_watch broken");

    a_queue :
    assert property (@(posedge i_clk) hold_queue)
    else $error("formal_fine: invariant q_queue broken");

    a_order :
    assert property (@(posedge i_clk) hold_order)
    else $error("formal_fine: invariant q_order broken");

    a_time :
    assert property (@(posedge i_clk) hold_time)
    else $error("formal_fine: invariant q_time broken");

    a_stream :
    assert property (@(posedge i_clk) hold_stream)
    else $error("formal_fine: invariant q_stream broken");

    a_held :
    assert property (@(posedge i_clk) hold_held)
    else $error("formal_fine: invariant q_held broken");

    a_access :
    assert property (@(posedge i_clk) hold_access)
    else $error("formal_fine: invariant q_access broken");
`endif
  end

endmodule
