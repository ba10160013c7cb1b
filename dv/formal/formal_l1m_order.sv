// Accept order proof harness

module formal_l1m_order
  import gr_pkg::*;
#(
    parameter int CHANNELS = 2,
    parameter int COLUMNS  = 4,
    parameter int FILL     = 0,
    parameter int DRAIN    = 0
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
  count_t written_r;
  count_t mark_r;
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
      .BUILD   (BUILD_CONT),
      .CHANNELS(CHANNELS),
      .COLUMNS (COLUMNS)
  ) u_l1m (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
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

  // Count the accepts taken and the events written since the unit's reset.
  // The mark is the number of accepts taken before the last accept lost in
  // a handshake.
  assign push = i_accept && !i_ecr && i_running && !i_quiesce;
  assign lost = i_accept && !i_ecr && i_running && i_quiesce;
  assign written = s_data.payload;
  assign event_write = s_valid && i_s_ready && s_data.tag == ENT_EVENT;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      queued_r     <= '0;
      written_r    <= '0;
      mark_r       <= '0;
      last_evnum_r <= '0;
    end else begin
      queued_r  <= queued_r + count_t'(push) - count_t'(event_write);
      written_r <= written_r + count_t'(event_write);
      if (lost) mark_r <= written_r + queued_r;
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
      follow_r <= 1'b0;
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
      written.flags.soft_reset == (flag_due && written_r >= mark_r));

`ifdef FORMAL
  // Load latency and window only at a boundary
  logic [9:0] setting_r;

  always_ff @(posedge i_clk) setting_r <= {i_latency, i_window};

  always_comb begin
    if (hard_rst_n) begin
      assume (!(i_accept && i_ecr));
      if (!i_cfg_load) assume ({i_latency, i_window} == setting_r);
    end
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
      if (int'(age_r) < FILL) assume (i_accept && !i_s_ready);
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
`else
  // Check the same in the simulator
  a_event_accepted :
  assert property (@(posedge i_clk) disable iff (!rst_n) event_write |-> queued_r != '0)
  else $error("formal_l1m_order: event written without an accept");

  a_order :
  assert property (@(posedge i_clk) disable iff (!rst_n) watch_write |-> order_ok)
  else $error("formal_l1m_order: event %0d written in place of event %0d", written.evnum, watch_evnum_r);

  a_follow :
  assert property (@(posedge i_clk) disable iff (!rst_n) follow_write |-> follow_ok)
  else $error("formal_l1m_order: event %0d follows event %0d, expected %0d", written.evnum,
              last_evnum_r, next_evnum_r);

  a_reset_flagged :
  assert property (@(posedge i_clk) disable iff (!rst_n) event_write |-> flag_ok)
  else
    $error(
        "formal_l1m_order: event %0d with soft_reset %0d, expected %0d",
        written.evnum,
        written.flags.soft_reset,
        flag_due && written_r >= mark_r
    );
`endif

endmodule
