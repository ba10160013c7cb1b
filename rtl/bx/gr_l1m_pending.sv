// Pending list of committed columns

module gr_l1m_pending
  import gr_pkg::*;
#(
    parameter build_e BUILD = BUILD_CONT,
    parameter int COLUMNS = CONT_COLUMNS
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  ts_t                                i_ts,
    input  logic     [                    7:0] i_latency,
    input  logic     [                    1:0] i_window,
    input  logic                               i_match,
    input  logic                               i_clear,
    input  logic                               i_keep_last,
    input  logic                               i_push,
    input  col_t                               i_push_col,
    input  logic                               i_pop,
    input  logic                               i_flush,
    output logic     [$clog2(MAX_MATCH+1)-1:0] o_take_count,
    output col_t                               o_take_col   [MAX_MATCH],
    output offset_t                            o_take_offset[MAX_MATCH],
    output colmask_t                           o_take_mask,
    output colmask_t                           o_release,
    output col_t                               o_head_col,
    output ncol_t                              o_count,
    output colmask_t                           o_members
);

  localparam int PTR_W = $clog2(COLUMNS);
  localparam int COUNT_W = $clog2(COLUMNS + 1);
  localparam int TAKE_W = $clog2(MAX_MATCH + 1);
  localparam int AGE_W = TS_W + 1;
  localparam colmask_t BUILT = colmask_t'((64'd1 << COLUMNS) - 1);
  localparam bit TRAIN = BUILD == BUILD_TRAIN;

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [TAKE_W-1:0] take_t;
  typedef logic [AGE_W-1:0] age_t;

  // List in flops, oldest at the head
  col_t col_r[COLUMNS];
  ts_t ts_r[COLUMNS];
  ptr_t head_r;
  ptr_t tail_r;
  count_t count_r;
  colmask_t members_r;

  // Head entries
  ptr_t slot[MAX_MATCH];
  logic present[MAX_MATCH];
  ts_t age[MAX_MATCH];
  logic in_window[MAX_MATCH];
  logic expired[MAX_MATCH];
  logic match_head;
  logic [MAX_MATCH-1:0] take;
  logic [MAX_MATCH-1:0] drop;
  logic [MAX_MATCH-1:0] pop;
  take_t take_count;
  take_t pop_count;
  colmask_t take_mask;
  colmask_t drop_mask;
  colmask_t push_mask;
  colmask_t pop_head_mask;
  age_t expiry;

  // Entry of the previous bunch, which a clear may keep
  ptr_t last_slot;
  ts_t last_age;
  logic keep_candidate;
  logic take_last;
  logic keep;
  colmask_t last_mask;
  colmask_t keep_mask;

  // Advance a pointer around the list
  function automatic ptr_t step(ptr_t pointer, int unsigned amount);
    int unsigned sum;
    sum = int'(pointer) + amount;
    if (sum >= COLUMNS) sum = sum - COLUMNS;
    step = ptr_t'(sum);
  endfunction

  // Compare the four head entries with the accept window and the expiry.
  // Entries are in TS order, so the matching and the expired ones are a
  // prefix of the list and no other entry needs a compare.
  assign expiry = age_t'(i_latency) + age_t'(i_window);

  always_comb begin
    for (int index = 0; index < MAX_MATCH; index++) begin
      slot[index] = step(head_r, index);
      present[index] = count_t'(index) < count_r;
      age[index] = i_ts - ts_r[slot[index]];
      in_window[index] = ts_t'(age[index] - ts_t'(i_latency)) <= ts_t'(i_window);
      expired[index] = age_t'(age[index]) >= expiry;
    end
  end

  // Take matching columns for the accept, drop expired ones.
  // The train build keeps every column until it is streamed.
  assign match_head = !TRAIN && i_match && !i_clear;

  for (genvar index = 0; index < MAX_MATCH; index++) begin : g_take
    if (index == 0) begin : g_first
      assign take[index] = match_head && present[index] && in_window[index];
      assign drop[index] = !TRAIN && present[index] && expired[index] && !take[index];
    end else begin : g_next
      assign take[index] = match_head && present[index] && in_window[index] && take[index-1];
      assign drop[index] = !TRAIN && present[index] && expired[index] && !take[index] && pop[index-1];
    end
    assign pop[index] = take[index] || drop[index];
  end

  // Keep or take the entry of the previous bunch at a clear
  assign last_slot = step(tail_r, COLUMNS - 1);
  assign last_age = i_ts - ts_r[last_slot];
  assign keep_candidate = !TRAIN && i_clear && i_keep_last && (count_r != '0) && (last_age == ts_t'(1));
  assign take_last = keep_candidate && i_match && (ts_t'(last_age - ts_t'(i_latency)) <= ts_t'(i_window));
  assign keep = keep_candidate && !take_last && (age_t'(last_age) < expiry);
  assign last_mask = (colmask_t'(1) << col_r[last_slot]) & BUILT;
  assign keep_mask = keep ? last_mask : '0;

  always_comb begin
    take_count = '0;
    pop_count  = '0;
    take_mask  = '0;
    drop_mask  = '0;
    for (int index = 0; index < MAX_MATCH; index++) begin
      take_count = take_count + take_t'(take[index]);
      pop_count  = pop_count + take_t'(pop[index]);
      if (take[index]) take_mask = take_mask | (colmask_t'(1) << col_r[slot[index]]);
      if (drop[index]) drop_mask = drop_mask | (colmask_t'(1) << col_r[slot[index]]);
      o_take_col[index] = take[index] ? col_r[slot[index]] : '0;
      o_take_offset[index] = take[index] ? offset_t'(age[index] - ts_t'(i_latency)) : '0;
    end
    pop_count = pop_count + take_t'(TRAIN && i_pop);
    if (i_clear) begin
      take_count = take_t'(take_last);
      take_mask = take_last ? last_mask : '0;
      o_take_col[0] = take_last ? col_r[last_slot] : '0;
      o_take_offset[0] = take_last ? offset_t'(last_age - ts_t'(i_latency)) : '0;
    end
  end

  assign o_take_count = take_count;
  assign o_take_mask = take_mask & BUILT;
  assign o_release = (i_clear ? members_r & ~keep_mask & ~take_mask : drop_mask) & BUILT;
  assign push_mask = i_push ? (colmask_t'(1) << i_push_col) & BUILT : '0;

  // Present the head for the train stream
  assign o_head_col = col_r[head_r];
  assign o_count = ncol_t'(count_r);
  assign o_members = members_r;
  assign pop_head_mask = (TRAIN && i_pop) ? (colmask_t'(1) << col_r[head_r]) & BUILT : '0;

  // Pop, clear and append
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      tail_r <= '0;
      count_r <= '0;
      members_r <= '0;
    end else if (i_clear) begin
      head_r <= keep ? last_slot : tail_r;
      tail_r <= i_push ? step(tail_r, 1) : tail_r;
      count_r <= count_t'(keep) + count_t'(i_push);
      members_r <= keep_mask | push_mask;
    end else if (TRAIN && i_flush) begin
      head_r <= tail_r;
      tail_r <= i_push ? step(tail_r, 1) : tail_r;
      count_r <= count_t'(i_push);
      members_r <= push_mask;
    end else begin
      head_r <= step(head_r, int'(pop_count));
      tail_r <= i_push ? step(tail_r, 1) : tail_r;
      count_r <= count_r - count_t'(pop_count) + count_t'(i_push);
      members_r <= (members_r & ~take_mask & ~drop_mask & ~pop_head_mask) | push_mask;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      col_r[tail_r] <= i_push_col;
      ts_r[tail_r]  <= i_ts;
    end
  end

`ifndef SYNTHESIS

  a_no_overfill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_push && !i_clear) |-> (count_r - count_t'(pop_count)) < count_t'(COLUMNS))
  else $error("gr_l1m_pending: push into a full list");

  a_push_new :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push |-> (members_r & push_mask & ~(i_clear ? ~keep_mask : take_mask | drop_mask)) == '0)
  else $error("gr_l1m_pending: column pushed twice");

  a_clear_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear && !i_keep_last |-> !i_match)
  else $error("gr_l1m_pending: match during a clear");

  a_members :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_t'($countones(
      members_r
  )) == count_r)
  else $error("gr_l1m_pending: member mask and count disagree");

  if (TRAIN) begin : g_train_checks
    a_train_pop_present :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> count_r != '0 && !i_flush)
    else $error("gr_l1m_pending: stream of a column not in the list");

    a_train_keeps :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_release == '0 && take == '0)
    else $error("gr_l1m_pending: column released or matched in the train build");
  end else begin : g_cont_checks
    a_head_fresh :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (count_r != '0 && !i_clear) |-> age_t'(age[0]) <= expiry)
    else $error("gr_l1m_pending: head entry older than its expiry");

    a_no_train_stream :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_pop && !i_flush)
    else $error("gr_l1m_pending: train stream in the continuous build");
  end

  initial begin
    if (COLUMNS < MAX_MATCH || COLUMNS > COL_MAX) $fatal(1, "gr_l1m_pending: COLUMNS out of range");
  end

`endif

endmodule
