// Accept matching

module gr_l1m
  import gr_pkg::*;
#(
    parameter build_e BUILD = BUILD_CONT,
    parameter int CHANNELS = CONT_CHANNELS,
    parameter int COLUMNS = CONT_COLUMNS,
    parameter int AQ_SLOTS = AQ_DEPTH,
    parameter int OVF_SLOTS = OVF_DEPTH
) (
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  logic            i_hard_rst_n,
    input  ts_t             i_ts,
    input  bcid_t           i_bcid,
    input  fcmd_dec_t       i_dec,
    input  evnum_t          i_evnum,
    input  logic            i_running,
    input  logic            i_boundary,
    input  logic            i_jump_valid,
    input  ts_t             i_jump_ts,
    input  bcid_t           i_jump_prev_bcid,
    input  logic            i_cmd_error,
    input  logic            i_commit_valid,
    input  col_t            i_commit_col,
    input  logic            i_blind_hit,
    output col_t            o_rd_col,
    input  bcid_t           i_rd_bcid,
    input  wrap_t           i_rd_wrap,
    input  chmask_t         i_rd_hit,
    input  chmask_t         i_rd_gain,
    input  logic      [7:0] i_latency,
    input  logic      [1:0] i_window,
    input  logic      [4:0] i_aq_high_water,
    input  logic            i_cfg_load,
    input  core_cfg_t       i_core_cfg,
    input  logic            i_quiesce,
    input  logic            i_sreset_done,
    input  logic            i_conv_start,
    input  logic            i_train_sat,
    input  logic            i_map_lost,
    output logic            o_s_valid,
    input  logic            i_s_ready,
    output stream_t         o_s_data,
    output colmask_t        o_release,
    output logic            o_sent_valid,
    output col_t            o_sent_col,
    output logic            o_aq_busy,
    output logic            o_cnt_overflow,
    output logic      [4:0] o_aq_level
);

  localparam int TAKE_W = $clog2(MAX_MATCH + 1);
  localparam int LEVEL_W = $clog2(AQ_SLOTS + 1);
  localparam int LATENCY_W = 8;
  localparam int WINDOW_W = 2;
  localparam int SPAN_W = LATENCY_W + 1;
  localparam int TS_COUNT = 1 << TS_W;
  localparam bit TRAIN = BUILD == BUILD_TRAIN;
  localparam int NCOL_BITS = TRAIN ? $clog2(COLUMNS + 1) : TAKE_W;

  typedef logic [TAKE_W-1:0] take_t;
  typedef logic [LEVEL_W-1:0] level_t;
  typedef logic [LATENCY_W-1:0] latency_t;
  typedef logic [WINDOW_W-1:0] window_t;
  typedef logic [SPAN_W-1:0] span_t;
  typedef logic [NCOL_BITS-1:0] event_ncol_t;

  // Settings in force
  latency_t latency;
  latency_t latency_prev_r;
  window_t window_prev_r;
  logic change;
  logic boundary_prev_r;
  logic change_late;
  span_t change_span;
  ts_t boundary_ts;
  span_t change_left_r;
  logic cfg_first_r;
  logic cfg_push;

  // Accept
  logic accept;
  logic accept_taken;
  logic accept_change;
  logic match;
  take_t take_count;
  col_t take_cols[MAX_MATCH];
  offset_t take_offsets[MAX_MATCH];
  colmask_t take_mask;
  colmask_t expire_mask;
  bcid_t header_bcid;
  ts_t jump_age;
  logic jump_inside;
  flags_t accept_flags;
  logic cmd_error_r;

  // Blind bunches by TS
  logic [TS_COUNT-1:0] lost_r;
  logic data_lost;
  ts_t lost_slot[MAX_MATCH];

  // Queue and stream writer
  logic overflow;
  level_t level;
  logic head_valid;
  logic head_is_cfg;
  evnum_t head_evnum;
  bcid_t head_bcid;
  flags_t head_flags;
  event_ncol_t head_ncol;
  col_t head_cols[MAX_MATCH];
  offset_t head_offsets[MAX_MATCH];
  core_cfg_t head_cfg;
  evnum_t head_ovf;
  logic ovf_valid;
  evnum_t ovf_evnum;
  bcid_t ovf_bcid;
  flags_t ovf_flags;
  logic pop;
  logic ovf_pop;
  logic unknown_pop;
  logic beyond;
  logic accept_lost;
  logic accept_saved;
  logic flag_accept;
  logic flag_clear;
  colmask_t cut_mask;
  colmask_t drop_mask;
  logic cnt_overflow_r;

  // Train event
  logic train_push;
  logic train_lost;
  logic train_drop;
  flags_t train_flags;
  col_t list_col;
  ncol_t list_count;
  colmask_t list_members;
  logic list_pop;
  logic cut;
  logic queue_push;
  bcid_t queue_bcid;
  flags_t queue_flags;
  event_ncol_t queue_ncol;

  // Take latency 0 as 1
  assign latency = (i_latency == '0) ? latency_t'(1) : i_latency;

  // Detect a latency or window change at a load by the values of the cycle before.
  // The copies follow the shadows in reset too, so that a load right after a
  // soft reset compares with the values in force and not with reset values.
  always_ff @(posedge i_clk) begin
    latency_prev_r <= latency;
    window_prev_r  <= i_window;
  end

  assign change = !TRAIN && i_cfg_load && ((latency != latency_prev_r) || (i_window != window_prev_r));

  // Place the change at the boundary bunch. A load that follows the boundary
  // by one bunch is the boundary's own, so the boundary is the previous bunch
  // and its column and blind record are kept. A deferred load is its own
  // boundary.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      boundary_prev_r <= 1'b0;
    end else begin
      boundary_prev_r <= i_boundary;
    end
  end

  assign change_late = change && boundary_prev_r;
  assign change_span = span_t'(latency) + span_t'(i_window);
  assign boundary_ts = change_late ? ts_t'(i_ts - 1'b1) : i_ts;

  // Flag accepts whose window reaches back before the boundary
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      change_left_r <= '0;
    end else if (change_late) begin
      change_left_r <= (change_span > span_t'(1)) ? change_span - span_t'(2) : '0;
    end else if (change) begin
      change_left_r <= change_span - span_t'(1);
    end else if (change_left_r != '0) begin
      change_left_r <= change_left_r - 1'b1;
    end
  end

  // Queue a CONFIG entry at each load and once after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_first_r <= 1'b1;
    end else begin
      cfg_first_r <= 1'b0;
    end
  end

  assign cfg_push = i_cfg_load || cfg_first_r;

  // Take the accepts of the run; a handshake loses them.
  // The train build ignores accepts.
  assign accept = !TRAIN && i_dec.accept && i_running;
  assign accept_taken = accept && !i_quiesce;
  assign accept_change = change ? !(change_late && change_span == span_t'(1)) : (change_left_r != '0);
  assign match = accept_taken && !accept_change;

  gr_l1m_pending #(
      .BUILD  (BUILD),
      .COLUMNS(COLUMNS)
  ) u_pending (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ts         (i_ts),
      .i_latency    (latency),
      .i_window     (i_window),
      .i_match      (match),
      .i_clear      (change),
      .i_keep_last  (change_late),
      .i_push       (i_commit_valid),
      .i_push_col   (i_commit_col),
      .i_pop        (list_pop),
      .i_flush      (TRAIN && (cut || train_lost || train_drop)),
      .o_take_count (take_count),
      .o_take_col   (take_cols),
      .o_take_offset(take_offsets),
      .o_take_mask  (take_mask),
      .o_release    (expire_mask),
      .o_head_col   (list_col),
      .o_count      (list_count),
      .o_members    (list_members)
  );

  // Record blind bunches and read them for the window.
  // A latency or window change forgets the blind bunches before the boundary.
  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < TS_COUNT; slot++) begin
      if (!i_rst_n) begin
        lost_r[slot] <= 1'b0;
      end else if (ts_t'(slot) == i_ts) begin
        lost_r[slot] <= i_blind_hit;
      end else if (change && ts_t'(slot) != boundary_ts) begin
        lost_r[slot] <= 1'b0;
      end
    end
  end

  always_comb begin
    data_lost = 1'b0;
    for (int offset = 0; offset < MAX_MATCH; offset++) begin
      lost_slot[offset] = ts_t'(i_ts - ts_t'(latency) - ts_t'(offset));
      if (window_t'(offset) <= i_window && (!change || lost_slot[offset] == boundary_ts))
        data_lost = data_lost | lost_r[lost_slot[offset]];
    end
  end

  // Find the BCID of the target bunch, across at most one BC0 or RESYNC.
  // A target before the jump counts back from the value the jump bunch
  // would have had without it.
  assign jump_age = i_ts - i_jump_ts;
  assign jump_inside = i_jump_valid && (jump_age < ts_t'(latency));
  assign header_bcid = jump_inside ? i_jump_prev_bcid - bcid_t'(latency) + bcid_t'(jump_age)
                                   : i_bcid - bcid_t'(latency);

  // Keep a dropped command for the next accepted event
  always_comb begin
    accept_flags = '0;
    accept_flags.data_lost = data_lost;
    accept_flags.cmd_error = cmd_error_r || i_cmd_error;
    accept_flags.config_change = accept_change;
  end

  // Keep the flag through a bunch soft reset, which drops no command. A
  // double error inside the handshake still sets it, and the accepts lost
  // there leave it for the first accept taken.
  always_ff @(posedge i_clk) begin
    if (!i_hard_rst_n) begin
      cmd_error_r <= 1'b0;
    end else if (accept_taken) begin
      cmd_error_r <= 1'b0;
    end else if (i_cmd_error) begin
      cmd_error_r <= 1'b1;
    end
  end

  // Queue the train event at the start of conversion, with every column
  // committed up to that bunch. Its BCID is 0 and only the saturation and
  // soft-reset flags can be set. A start during a handshake or in its last
  // bunch clock queues nothing and releases the columns, because the
  // handshake ends in CONVERSION and loses the map.
  assign train_lost = TRAIN && i_conv_start && (i_quiesce || i_sreset_done);
  assign train_push = TRAIN && i_conv_start && !train_lost;

  // Release the columns of a train whose map a handshake lost before the
  // conversion start. The columns of its last bunches are decided up to two
  // bunches later, so the list is released again in every bunch clock while
  // the map is lost.
  assign train_drop = TRAIN && i_map_lost && (list_count != '0);

  always_comb begin
    train_flags = '0;
    train_flags.data_lost = i_train_sat;
  end

  // Carry the soft-reset flag on the accept that owes it
  assign accept_lost  = accept && i_quiesce;
  assign accept_saved = accept_taken && !beyond;

  always_comb begin
    queue_flags = TRAIN ? train_flags : accept_flags;
    queue_flags.soft_reset = !TRAIN && flag_accept;
  end

  assign queue_push = accept_taken || train_push;
  assign queue_bcid = TRAIN ? '0 : header_bcid;
  assign queue_ncol = TRAIN ? event_ncol_t'(list_count + ncol_t'(i_commit_valid)) : event_ncol_t'(take_count);

  gr_l1m_queue #(
      .NCOL_BITS(NCOL_BITS),
      .AQ_SLOTS (AQ_SLOTS),
      .OVF_SLOTS(OVF_SLOTS)
  ) u_queue (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg_push    (cfg_push),
      .i_cfg         (i_core_cfg),
      .i_accept      (queue_push),
      .i_evnum       (i_evnum),
      .i_bcid        (queue_bcid),
      .i_flags       (queue_flags),
      .i_ncol        (queue_ncol),
      .i_cols        (take_cols),
      .i_offsets     (take_offsets),
      .i_pop         (pop),
      .i_ovf_pop     (ovf_pop),
      .i_unknown_pop (unknown_pop),
      .i_flag_clear  (flag_clear),
      .o_overflow    (overflow),
      .o_beyond      (beyond),
      .o_count       (level),
      .o_head_valid  (head_valid),
      .o_head_is_cfg (head_is_cfg),
      .o_head_evnum  (head_evnum),
      .o_head_bcid   (head_bcid),
      .o_head_flags  (head_flags),
      .o_head_ncol   (head_ncol),
      .o_head_cols   (head_cols),
      .o_head_offsets(head_offsets),
      .o_head_cfg    (head_cfg),
      .o_head_ovf    (head_ovf),
      .o_ovf_valid   (ovf_valid),
      .o_ovf_evnum   (ovf_evnum),
      .o_ovf_bcid    (ovf_bcid),
      .o_ovf_flags   (ovf_flags)
  );

  gr_l1m_stream #(
      .BUILD    (BUILD),
      .COLUMNS  (COLUMNS),
      .NCOL_BITS(NCOL_BITS)
  ) u_stream (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_quiesce     (i_quiesce),
      .i_sreset_done (i_sreset_done),
      .i_accept_lost (accept_lost),
      .i_accept_saved(accept_saved),
      .o_flag_accept (flag_accept),
      .o_flag_clear  (flag_clear),
      .i_head_valid  (head_valid),
      .i_head_is_cfg (head_is_cfg),
      .i_head_evnum  (head_evnum),
      .i_head_bcid   (head_bcid),
      .i_head_flags  (head_flags),
      .i_head_ncol   (head_ncol),
      .i_head_cols   (head_cols),
      .i_head_offsets(head_offsets),
      .i_head_cfg    (head_cfg),
      .i_head_ovf    (head_ovf),
      .i_ovf_valid   (ovf_valid),
      .i_ovf_evnum   (ovf_evnum),
      .i_ovf_bcid    (ovf_bcid),
      .i_ovf_flags   (ovf_flags),
      .i_list_col    (list_col),
      .i_list_members(list_members),
      .o_list_pop    (list_pop),
      .o_cut         (cut),
      .o_rd_col      (o_rd_col),
      .i_rd_bcid     (i_rd_bcid),
      .i_rd_wrap     (i_rd_wrap),
      .i_rd_hit      (i_rd_hit),
      .i_rd_gain     (i_rd_gain),
      .o_s_valid     (o_s_valid),
      .i_s_ready     (i_s_ready),
      .o_s_data      (o_s_data),
      .o_pop         (pop),
      .o_ovf_pop     (ovf_pop),
      .o_unknown_pop (unknown_pop),
      .o_sent_valid  (o_sent_valid),
      .o_sent_col    (o_sent_col),
      .o_release     (cut_mask)
  );

  // Release expired columns, those of an overflow record, a cut event or a lost train
  assign drop_mask = cut_mask | ((train_lost || train_drop) ? list_members : '0);
  assign o_release = expire_mask | (overflow ? take_mask : '0) | drop_mask;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_overflow_r <= 1'b0;
    end else begin
      cnt_overflow_r <= overflow;
    end
  end

  assign o_cnt_overflow = cnt_overflow_r;
  assign o_aq_level = 5'(level);
  assign o_aq_busy = 5'(level) >= i_aq_high_water;

  // Ignore the inputs that only the train build or other units need
  logic unused_inputs;
  assign unused_inputs = ^{i_dec.bc0, i_dec.cal_pulse, i_dec.resync, i_dec.ecr};

`ifndef SYNTHESIS

  // Follow the accepts in order and check the events the stream carries.
  // A record beyond the overflow FIFO takes the number after its
  // predecessor, so the number after it may jump.
  evnum_t expect_evnum_q[$];
  bit expect_gap_q[$];
  bit lost_since;
  bit seen_event;
  bit prev_unknown;
  evnum_t prev_evnum;
  bit expect_valid;
  evnum_t expect_evnum;
  bit expect_gap;
  bit head_written;
  ent_event_t written;
  logic event_write;

  assign written = o_s_data.payload;

  logic unused_written;
  assign unused_written = ^{written.pad, written.ncol};
  assign event_write = o_s_valid && i_s_ready && (o_s_data.tag == ENT_EVENT);

  /* verilator lint_off BLKSEQ */
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_evnum_q.delete();
      expect_gap_q.delete();
      lost_since   = 1'b0;
      seen_event   = 1'b0;
      head_written = 1'b0;
    end else begin

      // A train event dropped before its EVENT entry leaves the expected list
      if (TRAIN && cut && !head_written && expect_evnum_q.size() != 0) begin
        void'(expect_evnum_q.pop_front());
        void'(expect_gap_q.pop_front());
        lost_since = 1'b1;
      end
      if (event_write) head_written = 1'b1;
      if (pop) head_written = 1'b0;

      if (event_write && expect_evnum_q.size() != 0) begin
        void'(expect_evnum_q.pop_front());
        void'(expect_gap_q.pop_front());
      end
      if (event_write) begin
        prev_evnum   = written.evnum;
        prev_unknown = written.flags.bcid_unknown;
        seen_event   = 1'b1;
      end
      if (queue_push) begin
        expect_evnum_q.push_back(i_evnum);
        expect_gap_q.push_back(lost_since);
        lost_since = 1'b0;
      end else if (accept || train_lost || train_drop) begin
        lost_since = 1'b1;
      end
    end
    expect_valid = expect_evnum_q.size() != 0;
    expect_evnum = expect_valid ? expect_evnum_q[0] : '0;
    expect_gap   = expect_valid ? expect_gap_q[0] : 1'b0;
  end
  /* verilator lint_on BLKSEQ */

  a_event_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) event_write |-> expect_valid)
  else $error("gr_l1m: event written without an accept");

  a_event_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (event_write && !written.flags.bcid_unknown) |-> written.evnum == expect_evnum)
  else $error("gr_l1m: event out of accept order");

  a_unknown_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (event_write && written.flags.bcid_unknown) |-> written.evnum == evnum_t'(prev_evnum + 1'b1) && written.bcid == '0)
  else $error("gr_l1m: record beyond the overflow FIFO misnumbered");

  a_release_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (expire_mask & drop_mask) == '0 && (!o_sent_valid || (o_release & (colmask_t'(1) << o_sent_col)) == '0))
  else $error("gr_l1m: column released twice or while sent");

  a_quiet_when_quiesced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_s_valid && i_quiesce))
  else $error("gr_l1m: stream write while quiesced");

  a_reset_quiesced :
  assert property (@(posedge i_clk) (i_hard_rst_n && !i_rst_n) |-> i_quiesce)
  else $error("gr_l1m: soft reset outside a handshake");

  a_no_match_when_quiesced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_quiesce |-> !match && !overflow)
  else $error("gr_l1m: accept matched while quiesced");

  if (TRAIN) begin : g_train_checks
    // Follow the train event from its start to its last column
    logic train_open_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        train_open_r <= 1'b0;
      end else if (train_push) begin
        train_open_r <= 1'b1;
      end else if (pop && !head_is_cfg) begin
        train_open_r <= 1'b0;
      end
    end

    a_train_one_event :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) train_push |-> !train_open_r)
    else $error("gr_l1m: conversion started while the train event is still queued");

    a_train_no_late_commit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) train_open_r |-> !i_commit_valid)
    else $error("gr_l1m: column committed after the train event was queued");

    a_train_release_at_cut :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_release != '0) |-> cut || train_lost || train_drop)
    else $error("gr_l1m: column released in the train build outside a cut");

    a_train_lost_no_commit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) train_lost |-> !i_commit_valid && !train_open_r)
    else $error("gr_l1m: conversion start lost with a column committed or a train event queued");

    a_train_drop_unqueued :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) train_drop |-> !train_open_r && !i_conv_start)
    else $error("gr_l1m: columns of a lost train released while its event is queued or starts");

    a_lost_train_released :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_map_lost |=> !i_map_lost || list_count == ncol_t'($past(i_commit_valid)))
    else $error("gr_l1m: column of a lost train still pending after the handshake");

    a_train_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !overflow)
    else $error("gr_l1m: overflow record in the train build");
  end else begin : g_cont_checks
    a_no_train :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_conv_start)
    else $error("gr_l1m: conversion start in the continuous build");
  end

  a_event_consecutive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (event_write && seen_event) |-> (written.evnum == evnum_t'(prev_evnum + 1'b1) || written.evnum == '0
          || expect_gap || prev_unknown || written.flags.soft_reset))
  else $error("gr_l1m: event numbers not consecutive");

  a_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level <= level_t'(AQ_SLOTS))
  else $error("gr_l1m: accept queue level out of range");

  initial begin
    if (COLUMNS < MAX_MATCH || COLUMNS > COL_MAX) $fatal(1, "gr_l1m: COLUMNS out of range");
    if (CHANNELS < 1 || CHANNELS > CH_MAX) $fatal(1, "gr_l1m: CHANNELS out of range");
    if (BUILD != BUILD_CONT && BUILD != BUILD_TRAIN) $fatal(1, "gr_l1m: unknown build");
  end

`endif

endmodule
