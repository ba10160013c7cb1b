// Fine time stamp completion

module gr_fine_done
  import gr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Core copy of the bunch count and reference pairings
    input ts_t  i_core_ts,
    input logic i_ref_valid,
    input ts_t  i_ref_ts,

    // Pending registers and selects
    input logic [CONT_CHANNELS-1:0] i_pending,
    input logic                     i_sel_valid,
    input ch_t                      i_sel,

    // Marker requests
    output logic o_marker_req,
    output ts_t  o_marker_ts,
    input  logic i_marker_ack,

    // Markers back from the write queue
    input logic i_marker_valid,
    input ts_t  i_marker_ts,

    // Completed bunches
    output logic o_done_valid,
    output ts_t  o_done_ts
);

  localparam int HITS = CONT_CHANNELS;
  localparam int REF_AHEAD = 2;
  localparam int WRAP_BIT = TS_W - 1;

  logic started_r;
  ts_t bunch_r;
  logic tracking_r;
  logic [HITS-1:0] snapshot_r;
  logic [HITS-1:0] sel_mask;

  logic last_ref_valid_r;
  ts_t last_ref_ts_r;
  ts_t ref_lead;
  ts_t ref_age;
  ts_t bunch_age;
  logic point;
  logic overdue;
  logic drained;
  logic request_free;
  logic request;
  logic skip;

  ts_t done_next_r;
  logic open_ahead;
  ts_t done_age;
  logic marker_due;
  logic late;
  logic complete;

  logic req_r;
  ts_t req_ts_r;
  logic done_valid_r;
  ts_t done_ts_r;

  // ---------------------------------------------------------------------------
  // Latest reference pairing

  // Forget a pairing that the bunch count has left far behind, so it never wraps ahead
  assign ref_age = i_core_ts - last_ref_ts_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_ref_valid_r <= 1'b0;
    end else if (i_ref_valid) begin
      last_ref_valid_r <= 1'b1;
    end else if (ref_age[WRAP_BIT]) begin
      last_ref_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ref_valid) begin
      last_ref_ts_r <= i_ref_ts;
    end
  end

  // ---------------------------------------------------------------------------
  // Point of the tracked bunch

  assign ref_lead = last_ref_ts_r - bunch_r;
  assign bunch_age = i_core_ts - bunch_r;
  assign point = started_r && !tracking_r && ((last_ref_valid_r && !ref_lead[WRAP_BIT]
      && (ref_lead >= ts_t'(REF_AHEAD))) || (!bunch_age[WRAP_BIT]
      && (bunch_age >= ts_t'(FINE_DONE_AGE))));

  // Drop a register from the snapshot once it is selected or holds nothing
  always_comb begin
    sel_mask = '0;
    if (i_sel_valid) begin
      sel_mask[i_sel] = 1'b1;
    end
  end

  // Complete an overdue bunch without its snapshot or a marker. Its late hits are looked up after
  // the bunch has left the history, so they count as no bunch instead of writing into a finished
  // column, and its last stamps were placed at least 16 bunches ago and have left the write queue.
  assign overdue = !bunch_age[WRAP_BIT] && (bunch_age >= ts_t'(FINE_DONE_LAG));
  assign drained = tracking_r && (snapshot_r == '0) && !overdue;
  assign request_free = !req_r || i_marker_ack;
  assign request = drained && request_free;
  assign skip = tracking_r && overdue && !open_ahead;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r  <= 1'b0;
      tracking_r <= 1'b0;
      snapshot_r <= '0;
    end else begin
      started_r <= 1'b1;
      if (point) begin
        tracking_r <= 1'b1;
        snapshot_r <= i_pending & ~sel_mask;
      end else if (request || skip) begin
        tracking_r <= 1'b0;
      end else begin
        snapshot_r <= snapshot_r & i_pending & ~sel_mask;
      end
    end
  end

  // Start one bunch before the count as it stands out of reset
  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      bunch_r <= i_core_ts - ts_t'(1);
    end else if (request || skip) begin
      bunch_r <= bunch_r + ts_t'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Marker requests

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r <= 1'b0;
    end else if (request) begin
      req_r <= 1'b1;
    end else if (i_marker_ack) begin
      req_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (request) begin
      req_ts_r <= bunch_r;
    end
  end

  assign o_marker_req = req_r;
  assign o_marker_ts  = req_ts_r;

  // ---------------------------------------------------------------------------
  // Completed bunches

  // Complete the oldest open bunch on its marker or once it is overdue. A marker that returns
  // after its bunch was completed overdue is dropped. The tracked bunch itself is completed
  // overdue only from its point on, so that it is skipped in the same cycle.
  assign open_ahead = (done_next_r != bunch_r);
  assign done_age = i_core_ts - done_next_r;
  assign marker_due = i_marker_valid && (i_marker_ts == done_next_r);
  assign late = started_r && !done_age[WRAP_BIT] && (done_age >= ts_t'(FINE_DONE_LAG))
      && (open_ahead || tracking_r);
  assign complete = marker_due || late;

  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      done_next_r <= i_core_ts - ts_t'(1);
    end else if (complete) begin
      done_next_r <= done_next_r + ts_t'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_valid_r <= 1'b0;
    end else begin
      done_valid_r <= complete;
    end
  end

  always_ff @(posedge i_clk) begin
    if (complete) begin
      done_ts_r <= done_next_r;
    end
  end

  assign o_done_valid = done_valid_r;
  assign o_done_ts = done_ts_r;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions

  initial begin
    if (FINE_DONE_LAG <= FINE_HIST + REF_AHEAD || FINE_DONE_LAG >= (1 << WRAP_BIT)) begin
      $fatal(1,
             "gr_fine_done: completion lag limit must lie between the history and half the count");
    end
  end

  logic returned_r;
  ts_t  returned_ts_r;
  ts_t  marker_step;
  ts_t  marker_behind;

  assign marker_step   = i_marker_ts - returned_ts_r;
  assign marker_behind = done_next_r - i_marker_ts;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      returned_r <= 1'b0;
    end else if (i_marker_valid) begin
      returned_r <= 1'b1;
      returned_ts_r <= i_marker_ts;
    end
  end

  a_ack_with_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_marker_ack |-> o_marker_req)
  else $error("gr_fine_done: marker acknowledged without a request");

  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_marker_req && !i_marker_ack) |=> (
      o_marker_req && $stable(
      o_marker_ts
  )))
  else $error("gr_fine_done: marker request dropped before its acknowledge");

  a_lag_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) started_r |-> !bunch_age[WRAP_BIT])
  else $error("gr_fine_done: completion of bunch %0d fell half the count behind", bunch_r);

  a_done_lag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) started_r |-> (!done_age[WRAP_BIT]
      && (done_age <= ts_t'(FINE_DONE_LAG))))
  else $error("gr_fine_done: bunch %0d open %0d bunches behind the count", done_next_r, done_age);

  // Markers skip the bunches that were completed overdue
  a_markers_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_marker_valid && returned_r) |-> (
      marker_step != '0 && !marker_step[WRAP_BIT]))
  else $error("gr_fine_done: marker of bunch %0d out of order", i_marker_ts);

  a_marker_not_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_marker_valid |-> !marker_behind[WRAP_BIT])
  else $error("gr_fine_done: marker of bunch %0d ahead of completion", i_marker_ts);
`endif

endmodule
