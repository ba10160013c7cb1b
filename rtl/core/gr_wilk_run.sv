// Conversion run sequencer

module gr_wilk_run
  import gr_pkg::*;
#(
    parameter build_e BUILD = BUILD_CONT
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    // Settings and column from the stream
    input logic                 i_cfg_load,
    input time_src_e            i_cfg_time_src,
    input chmask_t              i_cfg_enable,
    input logic      [     7:0] i_cfg_reset,
    input logic      [     7:0] i_cfg_settle,
    input logic                 i_cfg_dual,
    input logic                 i_start_column,
    input col_t                 i_col,
    input chmask_t              i_hit,
    input chmask_t              i_enable,
    input code_t                i_max_code,
    input logic      [CODE_W:0] i_switch_tick,

    // Capture banks
    input  chmask_t i_high_fired,
    input  chmask_t i_low_fired,
    output logic    o_clear_high,
    output logic    o_clear_low,
    output logic    o_stuck_check,
    output logic    o_window,
    output logic    o_last_tick,
    output code_t   o_gray,
    output logic    o_copy,
    output logic    o_switch_mark,
    output logic    o_runs_end,

    // Drain order
    input  logic         i_out_load,
    input  logic         i_drain_ready,
    output logic         o_idle,
    output logic         o_d0_valid,
    output logic         o_d0_end,
    output logic         o_d0_move,
    output logic         o_issue,
    output ch_t          o_pick_ch,
    output logic         o_fine,
    output fine_rd_rsp_t o_stamp,
    output logic         o_col_no_stamp,

    // Analog side
    output logic o_rd_col_en,
    output logic o_rd_time,
    output logic o_rd_dual,
    output logic o_ramp_reset,
    output logic o_ramp_start,

    // Fine time stamps
    input  colmask_t     i_fine_done,
    output logic         o_stamp_req_valid,
    output fine_rd_req_t o_stamp_req,
    input  logic         i_stamp_req_ready,
    input  logic         i_stamp_rsp_valid,
    input  fine_rd_rsp_t i_stamp_rsp,
    output logic         o_cnt_no_stamp
);

  localparam int TICK_W = CODE_W + 1;

  typedef enum logic [2:0] {
    ST_IDLE   = 3'd0,
    ST_RESET  = 3'd1,
    ST_SETTLE = 3'd2,
    ST_RAMP   = 3'd3,
    ST_DRAIN  = 3'd4
  } state_e;

  // Isolate the lowest set bit with a log-depth prefix OR
  function automatic chmask_t lowest_bit(chmask_t mask);
    chmask_t below;
    below = mask << 1;
    for (int span = 1; span < CH_MAX; span = span * 2) begin
      below = below | (below << span);
    end
    return mask & ~below;
  endfunction

  // Encode a one-hot channel mask
  function automatic ch_t onehot_index(chmask_t onehot);
    ch_t index;
    index = '0;
    for (int channel = 0; channel < CH_MAX; channel++) begin
      if (onehot[channel]) begin
        index = index | ch_t'(channel);
      end
    end
    return index;
  endfunction

  state_e state_r;
  state_e state_nxt;
  logic run_time_r;
  logic run_time_nxt;
  logic [7:0] phase_count_r;
  logic [7:0] phase_count_nxt;
  logic [TICK_W-1:0] tick_r;
  logic [TICK_W-1:0] tick_nxt;
  code_t count_nxt;
  code_t gray_r;
  code_t gray_d1_r;
  code_t gray_d2_r;

  logic rd_col_en_r;
  logic rd_col_en_nxt;
  logic rd_time_r;
  logic rd_time_nxt;
  logic rd_dual_r;
  logic rd_dual_nxt;
  logic ramp_reset_r;
  logic ramp_reset_nxt;
  logic ramp_start_r;
  logic ramp_start_nxt;

  logic in_ramp;
  logic last_tick;
  logic all_fired;
  logic run_end;
  logic clear_bank;

  chmask_t remaining_r;
  chmask_t remaining_nxt;
  chmask_t pick;
  logic d0_valid_r;
  logic d0_valid_nxt;
  logic d0_end_r;
  logic d0_end_nxt;
  logic d0_move;
  logic d0_free;
  logic issue;

  // Interpolator mode of the column and its stamps
  logic col_fine;
  logic drain_go;

  // ---------------------------------------------------------------------------
  // Run sequencer

  // The synchronized comparators lag the counter by two cycles. A comparator seen high at tick 1
  // was high when the ramp started, captures open at tick 2, and the ramp runs two cycles past full
  // scale so that the delayed copy reaches it. A dual run waits for both banks.
  assign in_ramp = (state_r == ST_RAMP);
  assign last_tick = in_ramp && (tick_r == TICK_W'(i_max_code) + TICK_W'(2));
  assign all_fired = &(i_high_fired | ~i_enable) && (!rd_dual_r || &(i_low_fired | ~i_enable));
  assign run_end = in_ramp && (last_tick || all_fired);
  assign clear_bank = (state_r != ST_RAMP) && (state_nxt == ST_RAMP);

  assign o_clear_high = clear_bank;
  assign o_clear_low = clear_bank && !run_time_r;
  assign o_stuck_check = in_ramp && (tick_r == TICK_W'(1));
  assign o_window = in_ramp && (tick_r >= TICK_W'(2));
  assign o_last_tick = last_tick;
  assign o_gray = gray_d2_r;
  assign o_copy = (state_r == ST_RESET) && run_time_r;
  assign o_switch_mark = in_ramp && !run_time_r && (tick_r == i_switch_tick);
  assign o_runs_end = run_end && (run_time_r || col_fine);

  always_comb begin
    state_nxt = state_r;
    run_time_nxt = run_time_r;
    phase_count_nxt = phase_count_r;
    rd_col_en_nxt = rd_col_en_r;
    rd_time_nxt = rd_time_r;
    rd_dual_nxt = rd_dual_r;
    ramp_reset_nxt = ramp_reset_r;
    ramp_start_nxt = ramp_start_r;
    case (state_r)
      ST_IDLE: begin
        if (i_start_column) begin
          state_nxt = ST_RESET;
          run_time_nxt = 1'b0;
          rd_col_en_nxt = 1'b1;
          rd_time_nxt = 1'b0;
          rd_dual_nxt = i_cfg_dual;
          ramp_reset_nxt = 1'b1;
          phase_count_nxt = (i_cfg_reset == 8'd0) ? 8'd0 : i_cfg_reset - 8'd1;
        end
      end
      ST_RESET: begin
        if (phase_count_r == 8'd0) begin
          ramp_reset_nxt = 1'b0;
          if (i_cfg_settle == 8'd0) begin
            state_nxt = ST_RAMP;
            ramp_start_nxt = 1'b1;
          end else begin
            state_nxt = ST_SETTLE;
            phase_count_nxt = i_cfg_settle - 8'd1;
          end
        end else begin
          phase_count_nxt = phase_count_r - 8'd1;
        end
      end
      ST_SETTLE: begin
        if (phase_count_r == 8'd0) begin
          state_nxt = ST_RAMP;
          ramp_start_nxt = 1'b1;
        end else begin
          phase_count_nxt = phase_count_r - 8'd1;
        end
      end
      ST_RAMP: begin
        if (run_end) begin
          ramp_start_nxt = 1'b0;
          if (!run_time_r && !col_fine) begin
            state_nxt = ST_RESET;
            run_time_nxt = 1'b1;
            rd_time_nxt = 1'b1;
            rd_dual_nxt = 1'b0;
            ramp_reset_nxt = 1'b1;
            phase_count_nxt = (i_cfg_reset == 8'd0) ? 8'd0 : i_cfg_reset - 8'd1;
          end else begin
            state_nxt = ST_DRAIN;
            rd_col_en_nxt = 1'b0;
            if (col_fine) rd_time_nxt = 1'b1;
          end
        end
      end
      ST_DRAIN: begin
        if (issue && remaining_r == '0) begin
          state_nxt = ST_IDLE;
        end
      end
      default: state_nxt = ST_IDLE;
    endcase
  end

  // Count the ramp and keep the Gray counter and its delayed copies
  always_comb begin
    tick_nxt = '0;
    if (in_ramp && !run_end) begin
      tick_nxt = tick_r + TICK_W'(1);
    end
    count_nxt = tick_nxt[CODE_W-1:0];
    if (tick_nxt > TICK_W'(i_max_code)) begin
      count_nxt = i_max_code;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      state_r <= ST_IDLE;
      run_time_r <= 1'b0;
      phase_count_r <= '0;
      tick_r <= '0;
      gray_r <= '0;
      gray_d1_r <= '0;
      gray_d2_r <= '0;
      rd_col_en_r <= 1'b0;
      ramp_reset_r <= 1'b0;
      ramp_start_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      run_time_r <= run_time_nxt;
      phase_count_r <= phase_count_nxt;
      tick_r <= tick_nxt;
      gray_r <= count_nxt ^ (count_nxt >> 1);
      gray_d1_r <= gray_r;
      gray_d2_r <= gray_d1_r;
      rd_col_en_r <= rd_col_en_nxt;
      ramp_reset_r <= ramp_reset_nxt;
      ramp_start_r <= ramp_start_nxt;
    end
  end

  // Keep the read-time select through an abort, because it may change only in ramp reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_time_r <= 1'b0;
    end else if (!i_abort) begin
      rd_time_r <= rd_time_nxt;
    end
  end

  // Keep the dual-sample select through an abort and a core soft reset, as the ramp range is kept
  always_ff @(posedge i_clk) begin
    if (!i_rst_n && !i_abort) begin
      rd_dual_r <= 1'b0;
    end else if (i_rst_n && !i_abort) begin
      rd_dual_r <= rd_dual_nxt;
    end
  end

  assign o_idle = (state_r == ST_IDLE);
  assign o_rd_col_en = rd_col_en_r;
  assign o_rd_time = rd_time_r;
  assign o_rd_dual = rd_dual_r;
  assign o_ramp_reset = ramp_reset_r;
  assign o_ramp_start = ramp_start_r;

  // ---------------------------------------------------------------------------
  // Drain order

  assign d0_move = d0_valid_r && i_out_load;
  assign d0_free = !d0_valid_r || d0_move;
  assign pick = lowest_bit(remaining_r);
  assign issue = (state_r == ST_DRAIN) && d0_free && (i_drain_ready || remaining_r == '0) && drain_go;

  always_comb begin
    remaining_nxt = remaining_r;
    d0_valid_nxt = d0_valid_r && !d0_move;
    d0_end_nxt = d0_end_r;
    if (state_r == ST_RAMP && state_nxt == ST_DRAIN) begin
      remaining_nxt = i_enable;
    end
    if (issue) begin
      d0_valid_nxt = 1'b1;
      d0_end_nxt = (remaining_r == '0);
      remaining_nxt = remaining_r & ~pick;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      remaining_r <= '0;
      d0_valid_r <= 1'b0;
      d0_end_r <= 1'b0;
    end else begin
      remaining_r <= remaining_nxt;
      d0_valid_r <= d0_valid_nxt;
      d0_end_r <= d0_end_nxt;
    end
  end

  assign o_d0_valid = d0_valid_r;
  assign o_d0_end = d0_end_r;
  assign o_d0_move = d0_move;
  assign o_issue = issue;
  assign o_pick_ch = onehot_index(pick);

  // ---------------------------------------------------------------------------
  // Stamp reads of the interpolator mode

  if (BUILD == BUILD_CONT) begin : g_fine
    gr_wilk_stamps u_stamps (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_abort       (i_abort),
        .i_cfg_load    (i_cfg_load),
        .i_cfg_time_src(i_cfg_time_src),
        .i_start_column(i_start_column),
        .i_enable      (i_cfg_enable),
        .i_col         (i_col),
        .i_hit         (i_hit),
        .i_fine_done   (i_fine_done),
        .o_req_valid   (o_stamp_req_valid),
        .o_req         (o_stamp_req),
        .i_req_ready   (i_stamp_req_ready),
        .i_rsp_valid   (i_stamp_rsp_valid),
        .i_rsp         (i_stamp_rsp),
        .i_idle        (state_r == ST_IDLE),
        .i_issue       (issue),
        .i_last        (remaining_r == '0),
        .i_pick        (pick),
        .i_pick_ch     (o_pick_ch),
        .i_move        (d0_move),
        .o_fine        (col_fine),
        .o_drain_go    (drain_go),
        .o_stamp       (o_stamp),
        .o_col_no_stamp(o_col_no_stamp),
        .o_cnt_no_stamp(o_cnt_no_stamp)
    );
  end else begin : g_no_fine
    logic unused_fine;

    assign col_fine = 1'b0;
    assign drain_go = 1'b1;
    assign o_stamp = '0;
    assign o_col_no_stamp = 1'b0;
    assign o_stamp_req_valid = 1'b0;
    assign o_stamp_req = '0;
    assign o_cnt_no_stamp = 1'b0;
    assign unused_fine = ^{i_cfg_load, i_cfg_time_src, i_cfg_enable, i_col, i_hit, i_fine_done,
                           i_stamp_req_ready, i_stamp_rsp_valid, i_stamp_rsp};
  end

  assign o_fine = col_fine;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions

  // Hold at most one COLUMN entry beyond the stream crossing
  logic column_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      column_held_r <= 1'b0;
    end else if (i_start_column) begin
      column_held_r <= 1'b1;
    end else if (state_r == ST_DRAIN && state_nxt == ST_IDLE) begin
      column_held_r <= 1'b0;
    end
  end

  a_one_column_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) i_start_column |-> !column_held_r)
  else $error("gr_wilk_run: COLUMN entry taken before the previous column left");

  a_start_in_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      i_start_column |-> (state_r == ST_IDLE))
  else $error("gr_wilk_run: column started during a conversion");

  a_ramp_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_ramp_reset && o_ramp_start))
  else $error("gr_wilk_run: ramp reset and start together");

  a_rd_time_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $changed(
      o_rd_time
  ) |-> o_ramp_reset || (col_fine && !o_rd_col_en))
  else $error("gr_wilk_run: read-time select changed outside ramp reset");

  a_ramp_with_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_ramp_start || o_ramp_reset) |-> o_rd_col_en)
  else $error("gr_wilk_run: ramp active without a column");

  a_tick_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_ramp |-> (tick_r <= TICK_W'(i_max_code) + TICK_W'(2)))
  else $error("gr_wilk_run: ramp ran past full scale");

  a_gray_one_bit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) (in_ramp && $past(
      in_ramp
  )) |-> ($countones(
      gray_r ^ $past(gray_r)
  ) <= 1))
  else $error("gr_wilk_run: Gray counter changed more than one bit");

  a_drain_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      (issue && remaining_r != '0) |-> ((pick & (pick - 1'b1) & remaining_r) == '0))
  else $error("gr_wilk_run: drain skipped a channel");

  a_no_idle_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_IDLE) |-> (remaining_r == '0))
  else $error("gr_wilk_run: channels left undrained");

  a_runs_end_to_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      (o_runs_end && i_rst_n && !i_abort) |=> (state_r == ST_DRAIN && $past(
      state_r
  ) == ST_RAMP))
  else $error("gr_wilk_run: fault count outside the end of the last run");

  // Dual conversion
  a_rd_dual_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n && !i_abort) $changed(
      o_rd_dual
  ) |-> o_ramp_reset)
  else $error("gr_wilk_run: dual-sample select changed outside ramp reset");

  a_rd_dual_charge_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (in_ramp && run_time_r) |-> !o_rd_dual)
  else $error("gr_wilk_run: dual-sample select high in a time run");

  a_low_capture_dual :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((i_low_fired & ~$past(
      i_low_fired
  )) != '0) |-> $past(
      o_rd_dual && in_ramp
  ))
  else $error("gr_wilk_run: low-gain capture while o_rd_dual was 0");

  a_dual_run_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (in_ramp && o_rd_dual) |-> (tick_r <= TICK_W'(i_max_code) + TICK_W'(2)))
  else $error("gr_wilk_run: dual run passed full scale");

  a_dual_run_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      (run_end && o_rd_dual && i_rst_n) |=> (((i_high_fired & i_low_fired) | ~i_enable) == '1))
  else $error("gr_wilk_run: dual run ended before both comparators of every channel");

  // Interpolator mode
  a_charge_run_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) col_fine |-> !run_time_r)
  else $error("gr_wilk_run: time run of a column in interpolator mode");

  if (BUILD == BUILD_TRAIN) begin : g_train_checks
    a_no_stamp_reads :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_stamp_req_valid && !col_fine)
    else $error("gr_wilk_run: stamp read in the train build");
  end
`endif

endmodule
