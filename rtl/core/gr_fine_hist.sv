// Fine time stamp hit queue and bunch history

module gr_fine_hist
  import gr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Cycle number and core copy of the bunch count
    input fine_cycle_t i_now,
    input ts_t         i_core_ts,

    // Decoded reads
    input  logic       i_rd_valid,
    input  fine_read_t i_rd,
    output logic       o_hq_room,

    // Column messages
    input logic      i_msg_valid,
    input fine_msg_t i_msg,

    // Reference pairings
    output logic o_ref_valid,
    output ts_t  o_ref_ts,

    // Head of the hit queue with its candidates
    output logic       o_h_valid,
    output fine_hit_t  o_h,
    output fine_cand_t o_cand,
    input  logic       i_h_ready
);

  localparam int STEPS = 4;
  localparam int HQ_PTR_W = $clog2(FINE_HQ_DEPTH);
  localparam int HQ_COUNT_W = HQ_PTR_W + 1;
  localparam int PAIR_WINDOW = 288;
  localparam int STALE_BIT = FINE_TIME_W - 1;

  typedef logic [FINE_HIST_W-1:0] hist_index_t;
  typedef logic [HQ_PTR_W-1:0] hq_ptr_t;
  typedef logic [HQ_COUNT_W-1:0] hq_count_t;

  localparam fine_bunch_t BUNCH_NONE = '{
      ts: '0,
      ref_valid: 1'b0,
      t_ref: '0,
      msg_valid: 1'b0,
      col_valid: 1'b0,
      col: '0
  };

  // Clear the valid bits of an entry that is not the bunch expected
  function automatic fine_bunch_t checked(fine_bunch_t entry, logic keep);
    fine_bunch_t result;
    result = entry;
    if (!keep) begin
      result.ref_valid = 1'b0;
      result.msg_valid = 1'b0;
      result.col_valid = 1'b0;
    end
    return result;
  endfunction

  // Test whether a hit may leave the queue in a cycle, from that cycle's last reference
  function automatic logic placeable(logic marker, fine_time_t time_ext, fine_cycle_t now,
                                     logic ref_valid, fine_time_t ref_time);
    fine_cycle_t age;
    fine_time_t lead;
    logic waited;
    logic passed;
    age = now - time_ext[FINE_TIME_W-1:FINE_PHASE_W];
    lead = ref_time - time_ext;
    waited = age >= fine_cycle_t'(FINE_PLACE_WAIT);
    passed = ref_valid && !lead[STALE_BIT] && (lead > FINE_TIME_W'(FINE_GUARD));
    return marker || waited || passed;
  endfunction

  fine_time_t now_time;

  ts_t ts_prev_r;
  ts_t step_ts_r[STEPS];
  fine_cycle_t step_cycle_r[STEPS];
  logic [STEPS-1:0] step_valid_r;

  logic rd_ref;
  logic [STEPS-1:0] step_match;
  logic pair_found;
  ts_t pair_ts;
  logic ref_valid_r;
  ts_t ref_ts_r;
  fine_time_t ref_time_r;
  logic last_ref_valid_r;
  logic last_ref_valid_nxt;
  fine_time_t last_ref_time_r;
  fine_time_t last_ref_time_nxt;
  fine_time_t last_ref_age;

  fine_bunch_t hist_r[FINE_HIST];
  fine_bunch_t hist_nxt[FINE_HIST];
  hist_index_t scrub_index;
  fine_time_t scrub_age;

  fine_hit_t queue_r[FINE_HQ_DEPTH];
  hq_ptr_t wr_ptr_r;
  hq_ptr_t rd_ptr_r;
  hq_count_t count_r;
  hq_count_t count_nxt;
  hq_count_t count_push;
  logic push;
  logic room_r;

  fine_cycle_t now_next;
  hq_ptr_t rd_ptr_next;
  fine_hit_t read_entry;
  fine_hit_t second;
  logic write_head;
  logic write_second;
  logic stay_placeable;
  logic second_placeable;
  logic read_placeable;
  fine_hit_t head_r;
  fine_hit_t head_nxt;
  logic head_placeable_r;
  logic head_placeable_nxt;
  logic queue_move;

  logic [FINE_HIST-1:0] not_later;
  logic s1_valid_r;
  fine_hit_t s1_hit_r;
  logic [FINE_HIST-1:0] s1_newest_first_r;
  ts_t s1_base_r;
  logic s1_move;
  logic s1_free;

  logic [FINE_HIST-1:0] newest_first;
  logic [CH_W:0] main_pick;
  ts_t main_ts;
  hist_index_t main_index;
  fine_cand_t cand;

  logic out_valid_r;
  fine_hit_t out_hit_r;
  fine_cand_t out_cand_r;
  logic out_free;

  assign now_time = {i_now, FINE_PHASE_W'(0)};

  // ---------------------------------------------------------------------------
  // Bunch steps

  // Follow the bunch count through the reset too, so that no step shows at its end
  always_ff @(posedge i_clk) begin
    ts_prev_r <= i_core_ts;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_valid_r <= '0;
    end else if (i_core_ts != ts_prev_r) begin
      step_valid_r <= {step_valid_r[STEPS-2:0], 1'b1};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_core_ts != ts_prev_r) begin
      step_ts_r[0] <= i_core_ts;
      step_cycle_r[0] <= i_now;
      for (int step = 1; step < STEPS; step++) begin
        step_ts_r[step] <= step_ts_r[step-1];
        step_cycle_r[step] <= step_cycle_r[step-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference pairing

  // Pair the reference with the earliest step less than nine cycles after it
  assign rd_ref = i_rd_valid && (i_rd.kind == FINE_RD_REF);

  always_comb begin
    fine_time_t lead;
    for (int step = 0; step < STEPS; step++) begin
      lead = {step_cycle_r[step], FINE_PHASE_W'(0)} - i_rd.time_ext;
      step_match[step] = step_valid_r[step] && (lead < FINE_TIME_W'(PAIR_WINDOW));
    end
    pair_found = 1'b0;
    pair_ts = step_ts_r[0];
    for (int step = 0; step < STEPS; step++) begin
      if (step_match[step]) begin
        pair_found = 1'b1;
        pair_ts = step_ts_r[step];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_valid_r <= 1'b0;
    end else begin
      ref_valid_r <= rd_ref && pair_found;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_ref) begin
      ref_ts_r   <= pair_ts;
      ref_time_r <= i_rd.time_ext;
    end
  end

  assign o_ref_valid = ref_valid_r;
  assign o_ref_ts = ref_ts_r;

  // Keep the latest paired reference until it is too old to compare
  assign last_ref_age = now_time - last_ref_time_r;

  always_comb begin
    last_ref_valid_nxt = last_ref_valid_r;
    last_ref_time_nxt  = last_ref_time_r;
    if (ref_valid_r) begin
      last_ref_valid_nxt = 1'b1;
      last_ref_time_nxt  = ref_time_r;
    end else if (last_ref_age[STALE_BIT]) begin
      last_ref_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_ref_valid_r <= 1'b0;
    end else begin
      last_ref_valid_r <= last_ref_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    last_ref_time_r <= last_ref_time_nxt;
  end

  // ---------------------------------------------------------------------------
  // Bunch history

  // Scrub one entry per cycle, so that no reference time stays long enough to wrap
  assign scrub_index = i_now[FINE_HIST_W-1:0];
  assign scrub_age   = now_time - hist_r[scrub_index].t_ref;

  // Apply the scrub, then the message, then the pairing
  always_comb begin
    for (int entry = 0; entry < FINE_HIST; entry++) begin
      hist_nxt[entry] = hist_r[entry];
      if (hist_index_t'(entry) == scrub_index && scrub_age[STALE_BIT]) begin
        hist_nxt[entry].ref_valid = 1'b0;
      end
      if (i_msg_valid && i_msg.ts[FINE_HIST_W-1:0] == hist_index_t'(entry)) begin
        if (hist_nxt[entry].ts != i_msg.ts) begin
          hist_nxt[entry].ref_valid = 1'b0;
        end
        hist_nxt[entry].ts = i_msg.ts;
        hist_nxt[entry].msg_valid = 1'b1;
        hist_nxt[entry].col_valid = i_msg.valid;
        hist_nxt[entry].col = i_msg.col;
      end
      if (ref_valid_r && ref_ts_r[FINE_HIST_W-1:0] == hist_index_t'(entry)) begin
        if (hist_nxt[entry].ts != ref_ts_r) begin
          hist_nxt[entry].msg_valid = 1'b0;
          hist_nxt[entry].col_valid = 1'b0;
        end
        hist_nxt[entry].ts = ref_ts_r;
        hist_nxt[entry].ref_valid = 1'b1;
        hist_nxt[entry].t_ref = ref_time_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int entry = 0; entry < FINE_HIST; entry++) begin
        hist_r[entry] <= BUNCH_NONE;
      end
    end else begin
      hist_r <= hist_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Hit queue

  assign push = i_rd_valid && (i_rd.kind != FINE_RD_REF);
  assign count_nxt = count_r + hq_count_t'(push) - hq_count_t'(queue_move);

  // Leave the pop of this cycle out of the room, which keeps the head compare off the path
  // into the room flag at the cost of one entry for one cycle
  assign count_push = count_r + hq_count_t'(push);

  assign read_entry = '{
          marker: (i_rd.kind == FINE_RD_MARKER),
          ts: i_rd.ts,
          ch: i_rd.ch,
          time_ext: i_rd.time_ext
      };

  always_ff @(posedge i_clk) begin
    if (push) begin
      queue_r[wr_ptr_r] <= read_entry;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
      room_r   <= 1'b0;
    end else begin
      wr_ptr_r <= wr_ptr_r + hq_ptr_t'(push);
      rd_ptr_r <= rd_ptr_r + hq_ptr_t'(queue_move);
      count_r  <= count_nxt;
      room_r   <= (hq_count_t'(FINE_HQ_DEPTH) - count_push) >= hq_count_t'(FINE_HQ_SLACK);
    end
  end

  assign o_hq_room = room_r;

  // Let the head go on once its candidates can no longer change
  assign queue_move = (count_r != '0) && head_placeable_r && s1_free;

  // Find the two entries that can be the head in the next cycle, with the write bypassed
  assign rd_ptr_next = rd_ptr_r + hq_ptr_t'(1);
  assign second = queue_r[rd_ptr_next];
  assign write_head = push && (wr_ptr_r == rd_ptr_r);
  assign write_second = push && (wr_ptr_r == rd_ptr_next);

  // Test each of them against the next cycle's number and last reference
  assign now_next = i_now + fine_cycle_t'(1);
  assign stay_placeable = placeable(
      head_r.marker, head_r.time_ext, now_next, last_ref_valid_nxt, last_ref_time_nxt
  );
  assign second_placeable = placeable(
      second.marker, second.time_ext, now_next, last_ref_valid_nxt, last_ref_time_nxt
  );
  assign read_placeable = placeable(
      read_entry.marker, read_entry.time_ext, now_next, last_ref_valid_nxt, last_ref_time_nxt
  );

  // Keep the head and its placement test in registers, so that the pop takes no compare
  always_comb begin
    if (queue_move) begin
      head_nxt = write_second ? read_entry : second;
      head_placeable_nxt = write_second ? read_placeable : second_placeable;
    end else begin
      head_nxt = write_head ? read_entry : head_r;
      head_placeable_nxt = write_head ? read_placeable : stay_placeable;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_placeable_r <= 1'b0;
    end else begin
      head_placeable_r <= head_placeable_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    head_r <= head_nxt;
  end

  // ---------------------------------------------------------------------------
  // Candidate lookup, first stage

  // Mark each recent bunch whose reference edge is not later than the head hit
  always_comb begin
    fine_time_t offset;
    ts_t bunch_age;
    for (int entry = 0; entry < FINE_HIST; entry++) begin
      offset = head_r.time_ext - hist_r[entry].t_ref;
      bunch_age = i_core_ts - hist_r[entry].ts;
      not_later[entry] = hist_r[entry].ref_valid && !offset[STALE_BIT]
          && (bunch_age < ts_t'(FINE_HIST));
    end
  end

  // Order the marks by bunch age, newest first
  always_comb begin
    for (int age = 0; age < FINE_HIST; age++) begin
      newest_first[age] = not_later[i_core_ts[FINE_HIST_W-1:0]-hist_index_t'(age)];
    end
  end

  assign out_free = !out_valid_r || i_h_ready;
  assign s1_move  = s1_valid_r && out_free;
  assign s1_free  = !s1_valid_r || s1_move;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else if (s1_free) begin
      s1_valid_r <= queue_move;
    end
  end

  // Load these registers whenever the stage is free, to keep the placement test off their
  // enable. Only s1_valid_r says whether a hit came in.
  always_ff @(posedge i_clk) begin
    if (s1_free) begin
      s1_hit_r <= head_r;
      s1_newest_first_r <= newest_first;
      s1_base_r <= i_core_ts;
    end
  end

  // ---------------------------------------------------------------------------
  // Candidate lookup, second stage

  // Take the newest marked bunch as the main one, with its neighbours
  assign main_pick = fine_lowest_set(CH_MAX'(s1_newest_first_r));
  assign main_index = s1_base_r[FINE_HIST_W-1:0] - main_pick[FINE_HIST_W-1:0];
  assign main_ts = s1_base_r - ts_t'(main_pick[FINE_HIST_W-1:0]);

  always_comb begin
    logic main_found;
    main_found = main_pick[CH_W] && !s1_hit_r.marker;
    cand.main = checked(hist_r[main_index], main_found);
    cand.prev = checked(
      hist_r[main_index-hist_index_t'(1)],
      main_found && (hist_r[main_index-hist_index_t'(1)].ts == main_ts - ts_t'(1))
    );
    cand.next = checked(
      hist_r[main_index+hist_index_t'(1)],
      main_found && (hist_r[main_index+hist_index_t'(1)].ts == main_ts + ts_t'(1))
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (out_free) begin
      out_valid_r <= s1_move;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_move) begin
      out_hit_r  <= s1_hit_r;
      out_cand_r <= cand;
    end
  end

  assign o_h_valid = out_valid_r;
  assign o_h = out_hit_r;
  assign o_cand = out_cand_r;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions

  initial begin
    if ((1 << FINE_HIST_W) != FINE_HIST || (1 << HQ_PTR_W) != FINE_HQ_DEPTH) begin
      $fatal(1, "gr_fine_hist: history and queue depths must be powers of two");
    end
  end

  fine_time_t main_offset;
  assign main_offset = o_h.time_ext - o_cand.main.t_ref;

  a_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> (count_r != hq_count_t'(
      FINE_HQ_DEPTH
  )) || queue_move)
  else $error("gr_fine_hist: hit queue overflow");

  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= hq_count_t'(FINE_HQ_DEPTH))
  else $error("gr_fine_hist: hit queue count %0d above its depth", count_r);

  a_head_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (count_r != '0) |-> (head_r === queue_r[
      rd_ptr_r
  ]))
  else $error("gr_fine_hist: head register differs from the queue entry");

  a_head_test :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (count_r != '0) |-> (head_placeable_r
      == placeable(
      head_r.marker, head_r.time_ext, i_now, last_ref_valid_r, last_ref_time_r
  )))
  else $error("gr_fine_hist: registered placement test differs from the head");

  a_head_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_h_valid && !i_h_ready) |=> (o_h_valid
      && $stable(
      o_h
  ) && $stable(
      o_cand
  )))
  else $error("gr_fine_hist: head changed before it was taken");

  a_main_not_later :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_h_valid && !o_h.marker
      && o_cand.main.ref_valid) |-> !main_offset[STALE_BIT])
  else $error("gr_fine_hist: main bunch starts after its hit");
`endif

endmodule
