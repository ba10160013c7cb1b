// Column release and streaming proof harness

module formal_l1m_colmgr
  import gr_pkg::*;
#(
    parameter int CHANNELS = 2,
    parameter int COLUMNS  = 4
) (
    input logic       i_clk,
    input logic       i_hit_any,
    input logic       i_noise_veto,
    input logic       i_running,
    input ncol_t      i_depth,
    input logic       i_accept,
    input logic       i_boundary,
    input logic       i_cfg_load,
    input logic [7:0] i_latency,
    input logic [1:0] i_window,
    input logic       i_ret_valid,
    input ret_t       i_ret_data,
    input logic       i_quiesce,
    input logic       i_free_core_cols,
    input logic       i_bx_reset,
    input logic       i_s_ready
);

  logic [1:0] edges_r = '0;
  logic hard_rst_n;
  logic rst_n;
  logic quiesce_r;
  logic sreset_done;
  ts_t ts_r;
  evnum_t evnum_r;
  fcmd_dec_t dec;

  logic commit_valid;
  col_t commit_col;
  col_t rd_col;
  colmask_t release_mask;
  logic sent_valid;
  col_t sent_col;
  colmask_t sent_mask;
  colmask_t held;
  colmask_t core;
  logic release_held;
  logic sent_held;

  // Hard reset for two edges
  always_ff @(posedge i_clk) if (edges_r != 2'd2) edges_r <= edges_r + 2'd1;

  assign hard_rst_n = edges_r == 2'd2;

  // Reset both units together inside the quiesce, as a bunch soft reset does
  assign rst_n = hard_rst_n && !(i_bx_reset && i_quiesce && quiesce_r);

  // Count the TS and number the accepts
  always_ff @(posedge i_clk) begin
    if (!hard_rst_n) begin
      ts_r      <= '0;
      evnum_r   <= '0;
      quiesce_r <= 1'b0;
    end else begin
      ts_r      <= ts_r + 1'b1;
      evnum_r   <= evnum_r + evnum_t'(i_accept && i_running);
      quiesce_r <= i_quiesce;
    end
  end

  always_comb begin
    dec        = '0;
    dec.accept = i_accept;
  end

  assign sreset_done = quiesce_r && !i_quiesce;

  gr_colmgr #(
      .BUILD   (BUILD_CONT),
      .CHANNELS(CHANNELS),
      .COLUMNS (COLUMNS)
  ) u_colmgr (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_hit           ('0),
      .i_gain          ('0),
      .i_hit_any       (i_hit_any),
      .i_noise_veto    (i_noise_veto),
      .i_ts            (ts_r),
      .i_bcid          ('0),
      .i_wrap          ('0),
      .i_running       (i_running),
      .i_depth         (i_depth),
      .i_release       (release_mask),
      .i_sent_valid    (sent_valid),
      .i_sent_col      (sent_col),
      .i_ret_valid     (i_ret_valid),
      .o_ret_ready     (),
      .i_ret_data      (i_ret_data),
      .i_quiesce       (i_quiesce),
      .i_free_core_cols(i_free_core_cols),
      .i_rd_col        (rd_col),
      .o_rd_bcid       (),
      .o_rd_wrap       (),
      .o_rd_hit        (),
      .o_rd_gain       (),
      .o_col_sel_en    (),
      .o_col_sel       (),
      .o_col_erase     (),
      .o_chip_sat      (),
      .o_commit_valid  (commit_valid),
      .o_commit_col    (commit_col),
      .o_blind_hit     (),
      .o_cnt_blind     (),
      .o_cnt_dropped   (),
      .o_cnt_veto      (),
      .o_event_end     (),
      .o_free_count    (),
      .o_fmsg_valid    (),
      .o_fmsg          (),
      .i_fmsg_ready    (1'b1),
      .i_fmsg_stop     (1'b0)
  );

  gr_l1m #(
      .BUILD   (BUILD_CONT),
      .CHANNELS(CHANNELS),
      .COLUMNS (COLUMNS)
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
      .i_commit_valid  (commit_valid),
      .i_commit_col    (commit_col),
      .i_blind_hit     (1'b0),
      .o_rd_col        (rd_col),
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
      .o_s_valid       (),
      .i_s_ready       (i_s_ready),
      .o_s_data        (),
      .o_release       (release_mask),
      .o_sent_valid    (sent_valid),
      .o_sent_col      (sent_col),
      .o_aq_busy       (),
      .o_cnt_overflow  (),
      .o_aq_level      ()
  );

  // Read the columns that gr_l1m holds and those the core holds
  assign held = u_colmgr.held_r;
  assign core = u_colmgr.core_r;
  assign sent_mask = sent_valid ? colmask_t'(1) << sent_col : '0;

  // Release only held columns, and stream a held column that is not released
  assign release_held = (release_mask & ~held) == '0;
  assign sent_held = (sent_mask & ~held) == '0 && (sent_mask & release_mask) == '0;

`ifdef FORMAL
  // Load latency and window only at a boundary, free core columns in the
  // handshake, and return only columns the core holds
  logic [9:0] setting_r;

  always_ff @(posedge i_clk) setting_r <= {i_latency, i_window};

  always_comb begin
    if (hard_rst_n) begin
      if (!i_cfg_load) assume ({i_latency, i_window} == setting_r);
      if (i_free_core_cols) assume (i_quiesce);
    end
    if (rst_n && i_ret_valid) begin
      assume (i_ret_data.kind == RET_COLUMN || i_ret_data.kind == RET_EVENT_END);
      assume (!i_free_core_cols && !i_quiesce);
      if (i_ret_data.kind == RET_COLUMN) begin
        assume (int'(i_ret_data.col) < COLUMNS);
        assume (core[i_ret_data.col]);
      end
    end
  end

  // Strengthen the induction: every column is in exactly one state of
  // gr_colmgr, and a held column is either in the pending list or in a queued
  // event that has not streamed it, exactly once
  colmask_t pending_mask;
  colmask_t queued_mask;
  logic own_legal;

  // Count the states a column is in
  function automatic logic [2:0] count_states(int column);
    return 3'(u_colmgr.free_r[column]) + 3'(u_colmgr.open_r[column]) + 3'(u_colmgr.wait_r[column])
        + 3'(u_colmgr.held_r[column]) + 3'(u_colmgr.core_r[column]);
  endfunction

  always_comb begin
    logic [1:0] slot;
    logic [3:0] entry_slot;
    logic [1:0] phase;

    // Column states
    own_legal = 1'b1;
    for (int column = 0; column < COL_MAX; column++) begin
      if (column < COLUMNS) begin
        if (count_states(column) != 3'd1) own_legal = 1'b0;
      end else if (u_colmgr.free_r[column] || u_colmgr.open_r[column] || u_colmgr.wait_r[column]
                   || u_colmgr.held_r[column] || u_colmgr.core_r[column]) begin
        own_legal = 1'b0;
      end
    end
    if ((u_colmgr.open_r & (u_colmgr.open_r - 1'b1)) != '0) own_legal = 1'b0;
    if ((u_colmgr.wait_r & (u_colmgr.wait_r - 1'b1)) != '0) own_legal = 1'b0;

    // Pending list, with the pointer widths of 4 columns
    pending_mask = '0;
    if (u_l1m.u_pending.count_r > 3'(COLUMNS)) own_legal = 1'b0;
    if (u_l1m.u_pending.tail_r != 2'(u_l1m.u_pending.head_r + 2'(u_l1m.u_pending.count_r))) own_legal = 1'b0;
    for (int index = 0; index < COLUMNS; index++) begin
      if (3'(index) < u_l1m.u_pending.count_r) begin
        slot = 2'(u_l1m.u_pending.head_r + 2'(index));
        if (int'(u_l1m.u_pending.col_r[slot]) >= COLUMNS) own_legal = 1'b0;
        if (pending_mask[u_l1m.u_pending.col_r[slot]]) own_legal = 1'b0;
        pending_mask[u_l1m.u_pending.col_r[slot]] = 1'b1;
      end
    end
    if (pending_mask != u_l1m.u_pending.members_r) own_legal = 1'b0;

    // Queued columns not yet streamed
    queued_mask = '0;
    phase = u_l1m.u_stream.phase_r;
    for (int entry = 0; entry < AQ_DEPTH; entry++) begin
      if (5'(entry) < u_l1m.u_queue.count_r) begin
        entry_slot = 4'(u_l1m.u_queue.head_r + 4'(entry));
        if (!u_l1m.u_queue.is_cfg_r[entry_slot]) begin
          if (u_l1m.u_queue.ncol_r[entry_slot] > 3'(MAX_MATCH)) own_legal = 1'b0;
          for (int index = 0; index < MAX_MATCH; index++) begin
            if (3'(index) < u_l1m.u_queue.ncol_r[entry_slot]
                && !(entry == 0 && (phase == 2'd2 || (phase == 2'd1 && 2'(index) < u_l1m.u_stream.index_r)))) begin
              if (int'(u_l1m.u_queue.cols_r[entry_slot][index]) >= COLUMNS) own_legal = 1'b0;
              if (queued_mask[u_l1m.u_queue.cols_r[entry_slot][index]]) own_legal = 1'b0;
              queued_mask[u_l1m.u_queue.cols_r[entry_slot][index]] = 1'b1;
            end
          end
        end
      end
    end
    if ((pending_mask & queued_mask) != '0) own_legal = 1'b0;
    if (u_colmgr.held_r != (pending_mask | queued_mask)) own_legal = 1'b0;

    // Queue and stream positions
    if (u_l1m.u_queue.count_r > 5'(AQ_DEPTH)) own_legal = 1'b0;
    if (u_l1m.u_queue.tail_r != 4'(u_l1m.u_queue.head_r + 4'(u_l1m.u_queue.count_r))) own_legal = 1'b0;
    if (u_l1m.u_queue.count_r == 5'(AQ_DEPTH)
        && !u_l1m.u_queue.is_cfg_r[4'(u_l1m.u_queue.head_r + 4'(AQ_DEPTH - 1))]) own_legal = 1'b0;
    if (phase == 2'd3) own_legal = 1'b0;
    if (phase != 2'd0 && u_l1m.u_queue.count_r == '0) own_legal = 1'b0;
    entry_slot = u_l1m.u_queue.head_r;
    if (phase == 2'd1 && (u_l1m.u_queue.is_cfg_r[entry_slot] || u_l1m.u_queue.ncol_r[entry_slot] == '0
        || 3'(u_l1m.u_stream.index_r) >= u_l1m.u_queue.ncol_r[entry_slot]))
      own_legal = 1'b0;
    if (phase == 2'd2 && (u_l1m.u_stream.left_r == '0 || u_l1m.u_stream.left_r > u_l1m.u_queue.ovf_r[entry_slot]))
      own_legal = 1'b0;
  end

  always_comb begin
    if (rst_n) q_own : assert (own_legal);
  end

  always_comb begin
    if (rst_n) begin
      p_release_held : assert (release_held);
      p_sent_held : assert (sent_held);
    end
  end
`else
  // Check the same in the simulator
  a_release_held :
  assert property (@(posedge i_clk) disable iff (!rst_n) release_held)
  else $error("formal_l1m_colmgr: column released that gr_l1m does not hold (%h, held %h)",
              release_mask, held);

  a_sent_held :
  assert property (@(posedge i_clk) disable iff (!rst_n) sent_valid |-> sent_held)
  else $error("formal_l1m_colmgr: column %0d streamed that is released or not held", sent_col);
`endif

endmodule
