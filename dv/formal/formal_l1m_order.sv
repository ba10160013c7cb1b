// Accept order proof harness

module formal_l1m_order
  import gr_pkg::*;
#(
    parameter int CHANNELS    = 2,
    parameter int COLUMNS     = 4,
    parameter int AQ_SLOTS    = AQ_DEPTH,
    parameter int OVF_SLOTS   = OVF_DEPTH,
    parameter int LATENCY_MAX = 255,
    parameter int WINDOW_MAX  = 3,
    parameter int FILL        = 0,
    parameter int DRAIN       = 0,
    parameter bit INDUCTION   = 1'b0
) (
    input logic       i_clk,
    input logic       i_accept,
    input logic       i_ecr,
    input logic       i_running,
    input logic       i_boundary,
    input logic       i_cfg_load,
    input logic [7:0] i_latency,
    input logic [1:0] i_window,
    input logic       i_commit_valid,
    input col_t       i_commit_col,
    input logic       i_quiesce,
    input logic       i_bx_reset,
    input logic       i_second_done,
    input logic       i_s_ready,
    input logic       i_pick
);

  typedef logic [15:0] count_t;

  logic [1:0] edges_r = '0;
  logic hard_rst_n;
  logic rst_n;
  ts_t ts_r;
  evnum_t evnum_r;
  fcmd_dec_t dec;
  logic quiesce_r;
  logic done_r;
  logic sreset_done;
  colmask_t owned_r;
  logic commit;

  logic s_valid;
  stream_t s_data;
  ent_event_t written;
  colmask_t release_mask;
  logic sent_valid;
  col_t sent_col;

  logic push;
  logic lost;
  logic event_write;
  count_t queued_r;
  count_t older_r;
  evnum_t last_evnum_r;
  logic watching_r;
  count_t ahead_r;
  evnum_t watch_evnum_r;
  logic follow_r;
  logic next_seen_r;
  evnum_t next_evnum_r;
  logic flag_due_r;
  logic flag_due;
  logic flag_ok;
  logic watch_write;
  logic follow_write;
  logic order_ok;
  logic follow_ok;

  // Hard reset for two edges
  always_ff @(posedge i_clk) if (edges_r != 2'd2) edges_r <= edges_r + 2'd1;

  assign hard_rst_n = edges_r == 2'd2;

  // Hold the unit in a bunch soft reset only inside the quiesce, as the handshake does
  assign rst_n = hard_rst_n && !(i_bx_reset && i_quiesce && quiesce_r);

  // Count the TS and number the accepts as gr_fcmd does. A bunch soft reset
  // keeps the event counter.
  always_ff @(posedge i_clk) begin
    if (!hard_rst_n) begin
      ts_r    <= '0;
      evnum_r <= '0;
    end else begin
      ts_r <= ts_r + 1'b1;
      if (i_ecr) evnum_r <= '0;
      else if (i_accept && i_running) evnum_r <= evnum_r + 1'b1;
    end
  end

  always_comb begin
    dec        = '0;
    dec.accept = i_accept && !i_ecr;
    dec.ecr    = i_ecr;
  end

  // Pulse done in the first bunch after the quiesce, and once more after a
  // handshake that resets both domains
  always_ff @(posedge i_clk) begin
    if (!hard_rst_n) begin
      quiesce_r <= 1'b0;
      done_r    <= 1'b0;
    end else begin
      quiesce_r <= i_quiesce;
      done_r    <= quiesce_r && !i_quiesce && i_second_done;
    end
  end

  assign sreset_done = (quiesce_r && !i_quiesce) || done_r;

  // Commit only columns that the unit does not hold
  assign commit = i_commit_valid && int'(i_commit_col) < COLUMNS && !owned_r[i_commit_col];

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      owned_r <= '0;
    end else begin
      owned_r <= (owned_r & ~release_mask & ~(sent_valid ? colmask_t'(1) << sent_col : '0))
          | (commit ? colmask_t'(1) << i_commit_col : '0);
    end
  end

  gr_l1m #(
      .BUILD    (BUILD_CONT),
      .CHANNELS (CHANNELS),
      .COLUMNS  (COLUMNS),
      .AQ_SLOTS (AQ_SLOTS),
      .OVF_SLOTS(OVF_SLOTS)
  ) u_l1m (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_hard_rst_n    (hard_rst_n),
      .i_ts            (ts_r),
      .i_bcid          ('0),
      .i_dec           (dec),
      .i_evnum         (evnum_r),
      .i_running       (i_running),
      .i_boundary      (i_boundary),
      .i_jump_valid    (1'b0),
      .i_jump_ts       ('0),
      .i_jump_prev_bcid('0),
      .i_cmd_error     (1'b0),
      .i_commit_valid  (commit),
      .i_commit_col    (i_commit_col),
      .i_blind_hit     (1'b0),
      .o_rd_col        (),
      .i_rd_bcid       ('0),
      .i_rd_wrap       ('0),
      .i_rd_hit        ('0),
      .i_rd_gain       ('0),
      .i_latency       (i_latency),
      .i_window        (i_window),
      .i_aq_high_water (5'd12),
      .i_cfg_load      (i_cfg_load),
      .i_core_cfg      (CORE_CFG_RESET),
      .i_quiesce       (i_quiesce),
      .i_sreset_done   (sreset_done),
      .i_conv_start    (1'b0),
      .i_train_sat     (1'b0),
      .i_map_lost      (1'b0),
      .o_s_valid       (s_valid),
      .i_s_ready       (i_s_ready),
      .o_s_data        (s_data),
      .o_release       (release_mask),
      .o_sent_valid    (sent_valid),
      .o_sent_col      (sent_col),
      .o_aq_busy       (),
      .o_cnt_overflow  (),
      .o_aq_level      ()
  );

  // Count the events owed, and those of them taken before the last accept
  // lost in a handshake. Counting down rather than marking a total keeps
  // the comparison right when the counters wrap.
  assign push = i_accept && !i_ecr && i_running && !i_quiesce;
  assign lost = i_accept && !i_ecr && i_running && i_quiesce;
  assign written = s_data.payload;
  assign event_write = s_valid && i_s_ready && s_data.tag == ENT_EVENT;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      queued_r     <= '0;
      older_r      <= '0;
      last_evnum_r <= '0;
    end else begin
      queued_r <= queued_r + count_t'(push) - count_t'(event_write);
      if (lost) older_r <= queued_r;
      else if (event_write && older_r != '0) older_r <= older_r - 1'b1;
      if (event_write) last_evnum_r <= written.evnum;
    end
  end

  // Watch one accept chosen freely, count the events ahead of it, then watch
  // the event that follows it on the stream
  assign watch_write  = watching_r && event_write && ahead_r == '0;
  assign follow_write = follow_r && event_write;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      watching_r <= 1'b0;
      follow_r   <= 1'b0;
    end else if (!watching_r && !follow_r) begin
      if (push && i_pick) begin
        watching_r    <= 1'b1;
        ahead_r       <= queued_r - count_t'(event_write);
        watch_evnum_r <= evnum_r;
        next_seen_r   <= 1'b0;
      end
    end else begin
      if (watch_write) begin
        watching_r <= 1'b0;
        follow_r   <= 1'b1;
      end else if (event_write) begin
        ahead_r <= ahead_r - 1'b1;
      end
      if (follow_write) follow_r <= 1'b0;

      // Note the number of the next accept taken
      if (push && !next_seen_r) begin
        next_seen_r  <= 1'b1;
        next_evnum_r <= evnum_r;
      end
    end
  end

  // Check the watched event and the one after it
  assign order_ok = !watch_write || (written.flags.bcid_unknown ?
      written.evnum == evnum_t'(last_evnum_r + 1'b1) : written.evnum == watch_evnum_r);

  assign follow_ok = !follow_write || (written.flags.bcid_unknown ?
      written.evnum == evnum_t'(last_evnum_r + 1'b1) :
      (next_seen_r && written.evnum == next_evnum_r));

  // After a handshake, flag exactly the first event accepted after every
  // lost accept, unless it is a record beyond the overflow FIFO, which has
  // no room for the flag
  assign flag_due = flag_due_r || sreset_done;

  always_ff @(posedge i_clk) begin
    if (!rst_n) flag_due_r <= 1'b0;
    else if (event_write && written.flags.soft_reset) flag_due_r <= 1'b0;
    else if (sreset_done) flag_due_r <= 1'b1;
  end

  assign flag_ok = !event_write || (written.flags.bcid_unknown ? !written.flags.soft_reset :
      written.flags.soft_reset == (flag_due && older_r == '0));

  // Place the events that the unit still owes in stream order. Each queue
  // entry gives its EVENT entry, unless the stream writer has sent it, and
  // then its overflow records. The records are stored in the overflow FIFO in
  // that order, each behind the records beyond the FIFO that it counts, and
  // the records beyond the FIFO behind the last stored one come last.
  localparam int SLOT_W = $clog2(AQ_SLOTS);
  localparam int RECORD_W = $clog2(OVF_SLOTS);
  localparam int EVENT_INFO_W = EVNUM_W + BCID_W + FLAGS_W;

  // Phases of the stream writer
  localparam logic [1:0] PHASE_HEAD = 2'd0;
  localparam logic [1:0] PHASE_COLUMN = 2'd1;
  localparam logic [1:0] PHASE_OVERFLOW = 2'd2;

  // Size the sums for every entry holding the largest count of events owed
  localparam int COUNT_W = $bits(count_t);
  localparam int TOTAL_W = COUNT_W + SLOT_W + 2;

  typedef logic [TOTAL_W-1:0] total_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [RECORD_W-1:0] record_t;

  typedef enum logic [1:0] {
    PLACE_NONE     = 2'd0,
    PLACE_NUMBERED = 2'd1,
    PLACE_UNKNOWN  = 2'd2
  } place_e;

  typedef struct packed {
    place_e kind;
    evnum_t evnum;
  } place_t;

  logic [1:0] phase;
  slot_t head_slot;
  logic entry_valid[AQ_SLOTS];
  logic entry_event[AQ_SLOTS];
  evnum_t entry_evnum[AQ_SLOTS];
  flags_t entry_flags[AQ_SLOTS];
  total_t entry_records[AQ_SLOTS];
  total_t entry_start[AQ_SLOTS];
  total_t entry_first_record[AQ_SLOTS];
  evnum_t record_evnum[OVF_SLOTS];
  flags_t record_flags[OVF_SLOTS];
  total_t record_place[OVF_SLOTS];
  total_t record_start[OVF_SLOTS];
  total_t skipped;
  total_t stored;
  total_t owed;
  total_t records;
  place_t watch_place;
  place_t next_place;
  place_t first_place;
  logic queue_ok;
  logic records_ok;
  logic stream_ok;
  logic pending_ok;
  logic watch_ok;
  logic later_found;
  logic later_flag;
  total_t flags_held;
  logic held_ok;
  logic counts_ok;

  // Find the event at a place in the stream order
  function automatic place_t place_of(total_t place);
    place_of = '{kind: PLACE_NONE, evnum: '0};
    if (place < owed) place_of = '{kind: PLACE_UNKNOWN, evnum: '0};
    for (int index = 0; index < OVF_SLOTS; index++) begin
      if (total_t'(index) < stored && record_start[index] == place)
        place_of = '{kind: PLACE_NUMBERED, evnum: record_evnum[index]};
    end
    for (int entry = 0; entry < AQ_SLOTS; entry++) begin
      if (entry_event[entry] && entry_start[entry] == place)
        place_of = '{kind: PLACE_NUMBERED, evnum: entry_evnum[entry]};
    end
  endfunction

  // Read the queue from its head, and the overflow FIFO from its head
  assign phase = u_l1m.u_stream.phase_r;
  assign head_slot = u_l1m.u_queue.head_r;
  assign stored = total_t'(u_l1m.u_queue.rec_count_r);

  always_comb begin
    slot_t   slot;
    record_t record;
    evnum_t  count;
    owed = '0;
    records = '0;
    counts_ok = (u_l1m.u_queue.unknown_r >> COUNT_W) == '0;
    for (int entry = 0; entry < AQ_SLOTS; entry++) begin
      slot = slot_t'(head_slot + slot_t'(entry));
      entry_valid[entry] = total_t'(entry) < total_t'(u_l1m.u_queue.count_r);
      entry_event[entry] = entry_valid[entry] && !u_l1m.u_queue.is_cfg_r[slot]
          && !(entry == 0 && phase != PHASE_HEAD);
      {entry_evnum[entry], entry_flags[entry]} = {
        u_l1m.u_queue.info_r[slot][EVENT_INFO_W-1-:EVNUM_W], u_l1m.u_queue.info_r[slot][FLAGS_W-1:0]
      };
      count = '0;
      if (entry_valid[entry]) begin
        count = (entry == 0 && phase == PHASE_OVERFLOW) ?
            u_l1m.u_stream.left_r : u_l1m.u_queue.ovf_r[slot];
      end
      if ((count >> COUNT_W) != '0) counts_ok = 1'b0;
      entry_records[entry] = total_t'(count_t'(count));
      entry_start[entry] = owed;
      entry_first_record[entry] = records;
      owed = owed + total_t'(entry_event[entry]) + entry_records[entry];
      records = records + entry_records[entry];
    end
    skipped = '0;
    for (int index = 0; index < OVF_SLOTS; index++) begin
      record = record_t'(u_l1m.u_queue.rec_head_r + record_t'(index));
      record_evnum[index] = u_l1m.u_queue.rec_evnum_r[record];
      record_flags[index] = u_l1m.u_queue.rec_flags_r[record];
      if (total_t'(index) < stored) begin
        if ((u_l1m.u_queue.rec_skip_r[record] >> COUNT_W) != '0) counts_ok = 1'b0;
        skipped = skipped + total_t'(count_t'(u_l1m.u_queue.rec_skip_r[record]));
      end
      record_place[index] = skipped + total_t'(index);

      // Count in the EVENT entries ahead of the record
      record_start[index] = record_place[index];
      for (int entry = 0; entry < AQ_SLOTS; entry++) begin
        if (entry_event[entry] && entry_first_record[entry] <= record_place[index])
          record_start[index] = record_start[index] + 1'b1;
      end
    end
  end

  assign watch_place = place_of(total_t'(ahead_r));
  assign next_place  = place_of(total_t'(ahead_r) + 1'b1);
  assign first_place = place_of('0);

  // Check the queue pointers, the CONFIG entry that ends a full queue and
  // the flags of the queued events
  always_comb begin
    queue_ok = u_l1m.u_queue.count_r <= AQ_SLOTS
        && u_l1m.u_queue.tail_r == slot_t'(head_slot + slot_t'(u_l1m.u_queue.count_r))
        && (u_l1m.u_queue.count_r != AQ_SLOTS || u_l1m.u_queue.is_cfg_r[slot_t'(head_slot - 1'b1)]);
    for (int entry = 0; entry < AQ_SLOTS; entry++) begin
      if (entry_valid[entry] && !u_l1m.u_queue.is_cfg_r[slot_t'(head_slot + slot_t'(entry))]
          && entry_flags[entry].bcid_unknown)
        queue_ok = 1'b0;
    end
  end

  // Check the overflow FIFO pointers, its flags, and that the records
  // counted on the entries are the stored ones and those beyond the FIFO.
  // Every count fits the count of events owed, so the sums never wrap.
  always_comb begin
    records_ok = u_l1m.u_queue.rec_count_r <= OVF_SLOTS
        && u_l1m.u_queue.rec_tail_r == record_t'(u_l1m.u_queue.rec_head_r + record_t'(u_l1m.u_queue.rec_count_r))
        && counts_ok
        && records == stored + skipped + total_t'(count_t'(u_l1m.u_queue.unknown_r));
    for (int index = 0; index < OVF_SLOTS; index++) begin
      if (total_t'(index) < stored && record_flags[index].bcid_unknown) records_ok = 1'b0;
    end
  end

  // Check the position of the stream writer inside the head entry, and the
  // number and flag it carries to the next event
  assign stream_ok = phase <= PHASE_OVERFLOW
      && (phase == PHASE_HEAD || u_l1m.u_queue.count_r != '0)
      && (phase != PHASE_COLUMN || (!u_l1m.u_queue.is_cfg_r[head_slot]
          && total_t'(u_l1m.u_stream.index_r) < total_t'(u_l1m.u_queue.ncol_r[head_slot])))
      && (phase != PHASE_OVERFLOW || (u_l1m.u_stream.left_r != '0
          && u_l1m.u_stream.left_r <= u_l1m.u_queue.ovf_r[head_slot]))
      && u_l1m.u_stream.last_evnum_r == last_evnum_r
      && flag_due_r == (u_l1m.u_stream.soft_reset_r || u_l1m.u_stream.owed_r
          || u_l1m.u_stream.queued_r);

  // Find the first stored event behind the older ones, and count the
  // soft_reset flags held in the queue and in the overflow FIFO
  always_comb begin
    total_t first;
    first = '1;
    later_found = 1'b0;
    later_flag = 1'b0;
    flags_held = '0;
    for (int entry = 0; entry < AQ_SLOTS; entry++) begin
      if (entry_event[entry]) begin
        if (!later_found && entry_start[entry] >= total_t'(older_r)) begin
          later_found = 1'b1;
          later_flag  = entry_flags[entry].soft_reset;
          first       = entry_start[entry];
        end
        flags_held = flags_held + total_t'(entry_flags[entry].soft_reset);
      end
    end

    // Take the lowest stored record behind them, because their places rise
    for (int index = OVF_SLOTS - 1; index >= 0; index--) begin
      if (total_t'(index) < stored && record_start[index] >= total_t'(older_r)
          && record_start[index] < first) begin
        later_found = 1'b1;
        later_flag  = record_flags[index].soft_reset;
      end
    end
    for (int index = 0; index < OVF_SLOTS; index++) begin
      if (total_t'(index) < stored) flags_held = flags_held + total_t'(record_flags[index].soft_reset);
    end
  end

  // Check where the stream writer holds the flag. While a handshake that
  // lost an accept goes on, every event owed is older than the lost accept.
  // Otherwise a flag owed to the next accept has only records beyond the
  // FIFO behind the older events, and a stored flag sits on the first stored
  // event behind them.
  assign held_ok = !(u_l1m.u_stream.soft_reset_r && u_l1m.u_stream.owed_r)
      && !(u_l1m.u_stream.soft_reset_r && u_l1m.u_stream.queued_r)
      && !(u_l1m.u_stream.owed_r && u_l1m.u_stream.queued_r)
      && flags_held == total_t'(u_l1m.u_stream.queued_r)
      && older_r <= queued_r
      && (u_l1m.u_stream.lost_r ? (quiesce_r && older_r == queued_r) :
          u_l1m.u_stream.owed_r ? !later_found :
          u_l1m.u_stream.queued_r ? (later_found && later_flag) : older_r == '0);

  // Count the events owed against the accepts taken
  assign pending_ok = owed == total_t'(queued_r) && !(watching_r && follow_r);

  // Find the watched accept at its place, and the next accept behind it
  always_comb begin
    watch_ok = 1'b1;
    if (watching_r) begin
      if (ahead_r >= queued_r) watch_ok = 1'b0;
      if (watch_place.kind == PLACE_NUMBERED && watch_place.evnum != watch_evnum_r) watch_ok = 1'b0;
      if (!next_seen_r && total_t'(queued_r) != total_t'(ahead_r) + 1'b1) watch_ok = 1'b0;
      if (next_seen_r && (total_t'(queued_r) <= total_t'(ahead_r) + 1'b1
          || (next_place.kind == PLACE_NUMBERED && next_place.evnum != next_evnum_r)))
        watch_ok = 1'b0;
    end
    if (follow_r) begin
      if (!next_seen_r && queued_r != '0) watch_ok = 1'b0;
      if (next_seen_r && (queued_r == '0
          || (first_place.kind == PLACE_NUMBERED && first_place.evnum != next_evnum_r)))
        watch_ok = 1'b0;
    end
  end

`ifdef FORMAL
  // Load latency and window only at a boundary
  logic [9:0] setting_r;

  always_ff @(posedge i_clk) setting_r <= {i_latency, i_window};

  always_comb begin
    if (hard_rst_n) begin
      assume (!(i_accept && i_ecr));
      if (!i_cfg_load) assume ({i_latency, i_window} == setting_r);
    end
    assume (int'(i_latency) <= LATENCY_MAX && int'(i_window) <= WINDOW_MAX);
  end

  // Stop accepts while the count of events owed is at its limit, so that
  // the counters of the harness never wrap
  always_comb begin
    if (rst_n) assume (!(push && queued_r == '1));
  end

  // Start with FILL accepts against a stalled stream, then let the stream
  // drain for DRAIN bunches, so that a short free run after them reaches
  // the overflow records
  logic [7:0] age_r;

  always_ff @(posedge i_clk) begin
    if (!hard_rst_n) age_r <= '0;
    else if (age_r != '1) age_r <= age_r + 1'b1;
  end

  always_comb begin
    if (hard_rst_n && int'(age_r) < FILL + DRAIN) begin
      assume (i_running && !i_ecr && !i_quiesce && !i_cfg_load && !i_boundary && !i_commit_valid);
      if (int'(age_r) < FILL)
        assume (i_accept && !i_s_ready);
        else assume (!i_accept && i_s_ready);
    end
  end

  always_comb begin
    if (rst_n) begin
      p_event_accepted : assert (!event_write || queued_r != '0);
      p_order : assert (order_ok);
      p_follow : assert (follow_ok);
      p_reset_flagged : assert (flag_ok);
    end
  end

  // Strengthen the induction. The bounded runs leave these out, because
  // they slow the search several times over and add nothing to it.
  if (INDUCTION) begin : g_induction
    always_comb begin
      if (rst_n) begin
        q_queue : assert (queue_ok);
        q_records : assert (records_ok);
        q_stream : assert (stream_ok);
        q_pending : assert (pending_ok);
        q_watch : assert (watch_ok);
        q_held : assert (held_ok);
      end
    end
  end
`else
  // Check the same in the simulator
  a_event_accepted :
  assert property (@(posedge i_clk) disable iff (!rst_n) event_write |-> queued_r != '0)
  else $error("formal_l1m_order: event written without an accept");

  a_order :
  assert property (@(posedge i_clk) disable iff (!rst_n) watch_write |-> order_ok)
  else
    $error(
        "formal_l1m_order: event %0d written in place of event %0d", written.evnum, watch_evnum_r
    );

  a_follow :
  assert property (@(posedge i_clk) disable iff (!rst_n) follow_write |-> follow_ok)
  else
    $error(
        "formal_l1m_order: event %0d follows event %0d, expected %0d",
        written.evnum,
        last_evnum_r,
        next_evnum_r
    );

  a_reset_flagged :
  assert property (@(posedge i_clk) disable iff (!rst_n) event_write |-> flag_ok)
  else
    $error(
        "formal_l1m_order: event %0d with soft_reset %0d, expected %0d",
        written.evnum,
        written.flags.soft_reset,
        flag_due && older_r == '0
    );

  a_queue :
  assert property (@(posedge i_clk) disable iff (!rst_n) queue_ok)
  else $error("formal_l1m_order: queue pointers or entries inconsistent");

  a_records :
  assert property (@(posedge i_clk) disable iff (!rst_n) records_ok)
  else $error("formal_l1m_order: overflow records out of step with the FIFO");

  a_stream :
  assert property (@(posedge i_clk) disable iff (!rst_n) stream_ok)
  else $error("formal_l1m_order: stream writer out of step with its entry");

  a_pending :
  assert property (@(posedge i_clk) disable iff (!rst_n) pending_ok)
  else $error("formal_l1m_order: events owed differ from accepts taken");

  a_watch :
  assert property (@(posedge i_clk) disable iff (!rst_n) watch_ok)
  else $error("formal_l1m_order: watched accept not at its place");

  a_held :
  assert property (@(posedge i_clk) disable iff (!rst_n) held_ok)
  else $error("formal_l1m_order: soft_reset flag held out of place");
`endif

endmodule
