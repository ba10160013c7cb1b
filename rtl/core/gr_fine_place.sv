// Fine time stamp placement and write queue

module gr_fine_place
  import gr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Head of the hit queue with its candidates
    input  logic       i_h_valid,
    input  fine_hit_t  i_h,
    input  fine_cand_t i_cand,
    output logic       o_h_ready,

    // Stamp writes to the store
    output logic     o_wr_valid,
    output fine_wr_t o_wr,
    input  logic     i_wr_ready,

    // Markers leaving the write queue
    output logic o_marker_valid,
    output ts_t  o_marker_ts,

    // Hits without a bunch
    output logic o_cnt_no_bunch
);

  localparam int WQ_PTR_W = $clog2(FINE_WQ_DEPTH);
  localparam int WQ_COUNT_W = WQ_PTR_W + 1;
  localparam int SIGN_BIT = FINE_TIME_W - 1;
  localparam logic signed [FINE_TIME_W-1:0] STAMP_LOW = FINE_TIME_W'(FINE_STAMP_MIN);
  localparam logic signed [FINE_TIME_W-1:0] STAMP_HIGH = FINE_TIME_W'(FINE_STAMP_MAX);
  localparam int HIT_WRITES = 2;

  typedef logic [WQ_PTR_W-1:0] wq_ptr_t;
  typedef logic [WQ_COUNT_W-1:0] wq_count_t;

  // Write queue entry, a stamp write or a marker
  typedef struct packed {
    logic     marker;
    fine_wr_t wr;
  } wq_entry_t;

  // Stamp inside the two-sided range
  function automatic logic in_range(fine_time_t stamp);
    logic signed [FINE_TIME_W-1:0] value;
    value = stamp;
    return (value >= STAMP_LOW) && (value <= STAMP_HIGH);
  endfunction

  // Write of a hit for one bunch
  function automatic wq_entry_t stamp_entry(ts_t ts, col_t col, ch_t ch, fine_stamp_t stamp);
    wq_entry_t entry;
    entry.marker = 1'b0;
    entry.wr.ts = ts;
    entry.wr.col = col;
    entry.wr.ch = ch;
    entry.wr.stamp = stamp;
    return entry;
  endfunction

  logic pop;
  logic is_hit;
  fine_time_t stamp_prev;
  fine_time_t stamp_main;
  fine_time_t stamp_next;
  fine_time_t next_lead;
  logic rule_prev;
  logic rule_next;
  logic known_prev;
  logic known_main;
  logic known_next;
  logic fit_prev;
  logic fit_main;
  logic fit_next;
  logic take_prev;
  logic take_main;
  logic take_next;
  logic no_bunch_r;

  wq_entry_t first;
  wq_entry_t second;
  logic push_first;
  logic push_second;
  wq_entry_t stage_first_r;
  wq_entry_t stage_second_r;
  logic stage_push_first_r;
  logic stage_push_second_r;

  wq_entry_t queue_r[FINE_WQ_DEPTH];
  wq_ptr_t wr_ptr_r;
  wq_ptr_t rd_ptr_r;
  wq_count_t count_r;
  wq_count_t count_nxt;
  wq_count_t held_nxt;
  wq_entry_t head;
  logic head_valid;
  logic head_pop;
  logic ready_r;

  assign pop = i_h_valid && ready_r;
  assign is_hit = pop && !i_h.marker;

  // ---------------------------------------------------------------------------
  // Bunch choice

  // Give the hit to its main bunch, and to the neighbour whose reference edge is within the guard
  assign stamp_prev = i_h.time_ext - i_cand.prev.t_ref;
  assign stamp_main = i_h.time_ext - i_cand.main.t_ref;
  assign stamp_next = i_h.time_ext - i_cand.next.t_ref;
  assign next_lead = i_cand.next.t_ref - i_h.time_ext;

  assign rule_prev = i_cand.main.ref_valid && (stamp_main < FINE_TIME_W'(FINE_GUARD));
  assign rule_next = i_cand.next.ref_valid && !next_lead[SIGN_BIT]
      && (next_lead <= FINE_TIME_W'(FINE_GUARD));

  assign known_prev = rule_prev && i_cand.prev.ref_valid && i_cand.prev.msg_valid;
  assign known_main = i_cand.main.ref_valid && i_cand.main.msg_valid;
  assign known_next = rule_next && i_cand.next.msg_valid;

  assign fit_prev = known_prev && in_range(stamp_prev);
  assign fit_main = known_main && in_range(stamp_main);
  assign fit_next = known_next && in_range(stamp_next);

  // A third bunch can only fall in the guard when bunches are shorter than two guards, and is
  // then left out so that a hit never pushes more than two writes.
  assign take_prev = is_hit && fit_prev && i_cand.prev.col_valid;
  assign take_main = is_hit && fit_main && i_cand.main.col_valid;
  assign take_next = is_hit && fit_next && i_cand.next.col_valid && !take_prev;

  // Count a hit that no known bunch can take, because a missing reference puts it out of range
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      no_bunch_r <= 1'b0;
    end else begin
      no_bunch_r <= is_hit && !fit_prev && !fit_main && !fit_next;
    end
  end

  assign o_cnt_no_bunch = no_bunch_r;

  // ---------------------------------------------------------------------------
  // Pushes in bunch order

  always_comb begin
    first = stamp_entry(i_cand.main.ts, i_cand.main.col, i_h.ch, stamp_main[FINE_STAMP_W-1:0]);
    second = stamp_entry(i_cand.next.ts, i_cand.next.col, i_h.ch, stamp_next[FINE_STAMP_W-1:0]);
    push_first = take_main;
    push_second = take_next;
    if (take_prev) begin
      first = stamp_entry(i_cand.prev.ts, i_cand.prev.col, i_h.ch, stamp_prev[FINE_STAMP_W-1:0]);
      second = stamp_entry(i_cand.main.ts, i_cand.main.col, i_h.ch, stamp_main[FINE_STAMP_W-1:0]);
      push_first = 1'b1;
      push_second = take_main;
    end else if (!take_main) begin
      first = second;
      push_first = take_next;
      push_second = 1'b0;
    end
    if (pop && i_h.marker) begin
      first.marker = 1'b1;
      first.wr = '0;
      first.wr.ts = i_h.ts;
      push_first = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Push stage

  // Register the chosen writes and push them in the next cycle, to keep the bunch choice and the
  // queue slot decode in separate cycles.
  always_ff @(posedge i_clk) begin
    stage_first_r  <= first;
    stage_second_r <= second;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_push_first_r  <= 1'b0;
      stage_push_second_r <= 1'b0;
    end else begin
      stage_push_first_r  <= push_first;
      stage_push_second_r <= push_second;
    end
  end

  // ---------------------------------------------------------------------------
  // Write queue

  assign head = queue_r[rd_ptr_r];
  assign head_valid = (count_r != '0);
  assign head_pop = head_valid && (head.marker || i_wr_ready);
  assign count_nxt = count_r + wq_count_t'(stage_push_first_r) + wq_count_t'(stage_push_second_r)
      - wq_count_t'(head_pop);

  // Hold room for a hit popped now, whose writes are still in the push stage next cycle
  assign held_nxt = pop ? wq_count_t'(2 * HIT_WRITES) : wq_count_t'(HIT_WRITES);

  always_ff @(posedge i_clk) begin
    if (stage_push_first_r) begin
      queue_r[wr_ptr_r] <= stage_first_r;
    end
    if (stage_push_second_r) begin
      queue_r[wr_ptr_r+wq_ptr_t'(1)] <= stage_second_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
      ready_r  <= 1'b0;
    end else begin
      wr_ptr_r <= wr_ptr_r + wq_ptr_t'(stage_push_first_r) + wq_ptr_t'(stage_push_second_r);
      rd_ptr_r <= rd_ptr_r + wq_ptr_t'(head_pop);
      count_r  <= count_nxt;
      ready_r  <= (wq_count_t'(FINE_WQ_DEPTH) - count_nxt) >= held_nxt;
    end
  end

  assign o_h_ready = ready_r;
  assign o_wr_valid = head_valid && !head.marker;
  assign o_wr = head.wr;
  assign o_marker_valid = head_valid && head.marker;
  assign o_marker_ts = head.wr.ts;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions

  initial begin
    if ((1 << WQ_PTR_W) != FINE_WQ_DEPTH) begin
      $fatal(1, "gr_fine_place: write queue depth must be a power of two");
    end
  end

  a_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (int'(count_r) + int'(stage_push_first_r)
      + int'(stage_push_second_r) - int'(head_pop)) <= FINE_WQ_DEPTH)
  else $error("gr_fine_place: write queue overflow");

  a_pop_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> (int'(count_r)
      + int'(stage_push_first_r) + int'(stage_push_second_r) + HIT_WRITES) <= FINE_WQ_DEPTH)
  else $error("gr_fine_place: hit popped without room for its writes behind the push stage");

  a_stage_second_after_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_push_second_r |-> stage_push_first_r)
  else $error("gr_fine_place: staged second write without a first");

  a_second_after_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_second |-> push_first)
  else $error("gr_fine_place: second write pushed without a first");

  a_write_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_wr_valid && !i_wr_ready) |=> (o_wr_valid
      && $stable(
      o_wr
  )))
  else $error("gr_fine_place: write changed before the store took it");
`endif

endmodule
