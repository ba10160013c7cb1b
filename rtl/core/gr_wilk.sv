// Wilkinson conversion

module gr_wilk
  import gr_pkg::*;
#(
    parameter build_e BUILD = BUILD_CONT,
    parameter int CHANNELS = 64,
    parameter int COLUMNS = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // Stream from the bunch domain
    input  logic    i_s_valid,
    output logic    o_s_ready,
    input  stream_t i_s_data,

    // Analog side
    input  logic [CH_MAX-1:0] i_cmp,
    output logic              o_rd_col_en,
    output col_t              o_rd_col,
    output logic              o_rd_time,
    output logic              o_ramp_reset,
    output logic              o_ramp_start,
    output res_t              o_ramp_range,

    // Flow control
    input logic i_abort,
    input logic i_evb_room,
    input logic i_drain_ready,

    // Core stream to the pedestal unit
    output logic      o_c_valid,
    input  logic      i_c_ready,
    output core_ent_t o_c_data,

    // Column fault counts
    output logic o_cnt_timeout,
    output logic o_cnt_stuck,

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
  localparam chmask_t VALID_CH = chmask_t'((65'd1 << CHANNELS) - 65'd1);

  typedef enum logic [2:0] {
    ST_IDLE   = 3'd0,
    ST_RESET  = 3'd1,
    ST_SETTLE = 3'd2,
    ST_RAMP   = 3'd3,
    ST_DRAIN  = 3'd4
  } state_e;

  // Convert a Gray code to binary, each bit as its own XOR tree
  function automatic code_t gray_to_bin(code_t gray);
    code_t bin;
    for (int bit_index = 0; bit_index < CODE_W; bit_index++) begin
      bin[bit_index] = ^(gray >> bit_index);
    end
    return bin;
  endfunction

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

  chmask_t cfg_mask_r;
  res_t cfg_res_r;
  logic [7:0] cfg_reset_r;
  logic [7:0] cfg_settle_r;
  res_t res_clamped;
  col_t col_r;
  chmask_t hit_r;
  chmask_t gain_r;
  chmask_t enable_r;
  code_t max_code_r;
  logic [2:0] shift_r;

  logic rd_col_en_r;
  logic rd_col_en_nxt;
  logic rd_time_r;
  logic rd_time_nxt;
  logic ramp_reset_r;
  logic ramp_reset_nxt;
  logic ramp_start_r;
  logic ramp_start_nxt;
  res_t ramp_range_r;

  logic [CHANNELS-1:0] cmp_sync;
  code_t cap_code_r[CHANNELS];
  chmask_t cap_fired_r;
  chmask_t cap_timeout_r;
  chmask_t cap_stuck_r;
  code_t hold_code_r[CHANNELS];
  chmask_t hold_timeout_r;
  chmask_t hold_stuck_r;

  logic in_ramp;
  logic stuck_check;
  logic window;
  logic last_tick;
  logic all_fired;
  logic run_end;
  logic clear_bank;
  logic copy_bank;

  chmask_t remaining_r;
  chmask_t remaining_nxt;
  chmask_t pick;
  logic d0_valid_r;
  logic d0_valid_nxt;
  logic d0_end_r;
  logic d0_end_nxt;
  ch_t d0_ch_r;
  ch_t d0_ch_nxt;
  logic col_timeout;
  logic col_stuck;
  chmask_t hold_timeout_used;
  chmask_t hold_stuck_used;
  logic time_end_r;

  logic out_valid_r;
  core_ent_t out_data_r;
  logic out_load;
  logic d0_move;
  logic d0_free;
  logic issue;
  logic take;
  logic start_column;
  logic from_input;
  core_ent_t input_entry;
  ent_config_t in_config;
  ent_column_t in_column;
  core_ent_t drain_entry;
  chmask_t cfg_enable;

  // Interpolator mode of the column and its stamps
  logic col_fine;
  logic drain_go;
  fine_rd_rsp_t d0_stamp;
  logic col_no_stamp;

  // ---------------------------------------------------------------------------
  // Comparator synchronizers

  for (genvar channel = 0; channel < CH_MAX; channel++) begin : g_sync
    if (channel < CHANNELS) begin : g_used
      gr_cell_sync #(
          .STAGES(2)
      ) u_sync (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_d    (i_cmp[channel]),
          .o_q    (cmp_sync[channel])
      );
    end else begin : g_unused
      logic unused_cmp;
      assign unused_cmp = i_cmp[channel];
    end
  end

  // ---------------------------------------------------------------------------
  // Input and output handshakes

  assign out_load = !out_valid_r || i_c_ready;
  assign d0_move  = d0_valid_r && out_load;
  assign d0_free  = !d0_valid_r || d0_move;

  always_comb begin
    o_s_ready = 1'b0;
    if (!i_rst_n) begin
      o_s_ready = 1'b0;
    end else if (i_abort) begin
      o_s_ready = 1'b1;
    end else if (state_r == ST_IDLE && !d0_valid_r && out_load) begin
      o_s_ready = (i_s_data.tag != ENT_COLUMN) || i_evb_room;
    end
  end

  assign take = i_s_valid && o_s_ready && !i_abort;
  assign start_column = take && (i_s_data.tag == ENT_COLUMN);
  assign from_input = take && (i_s_data.tag != ent_tag_e'(2'd3));

  assign in_config = ent_config_t'(i_s_data.payload);
  assign in_column = ent_column_t'(i_s_data.payload);

  assign cfg_enable = ~cfg_mask_r & VALID_CH;

  // Fields used further on, by the pedestal unit and the event builder
  logic unused_fields;
  assign unused_fields = ^{in_config.pad, in_config.cfg.ped_sub_en, in_config.cfg.ped_sup_en,
                           in_config.cfg.trunc_limit, in_config.cfg.derand_high_water,
                           in_column.bcid, in_column.wrap, in_column.offset, in_column.last};

  // Clamp the resolution code to 12 bits
  always_comb begin
    res_clamped = cfg_res_r;
    if (cfg_res_r > res_t'(RES_MAX - RES_MIN)) begin
      res_clamped = res_t'(RES_MAX - RES_MIN);
    end
  end

  // ---------------------------------------------------------------------------
  // Run sequencer

  // The synchronized comparators lag the counter by two cycles. A comparator seen high at tick 1
  // was high when the ramp started, captures open at tick 2, and the ramp runs two cycles past full
  // scale so that the delayed copy reaches it.
  assign in_ramp = (state_r == ST_RAMP);
  assign stuck_check = in_ramp && (tick_r == TICK_W'(1));
  assign window = in_ramp && (tick_r >= TICK_W'(2));
  assign last_tick = in_ramp && (tick_r == TICK_W'(max_code_r) + TICK_W'(2));
  assign all_fired = &(cap_fired_r | ~enable_r);
  assign run_end = in_ramp && (last_tick || all_fired);
  assign clear_bank = (state_r != ST_RAMP) && (state_nxt == ST_RAMP);
  assign copy_bank = (state_r == ST_RESET) && run_time_r;

  always_comb begin
    state_nxt = state_r;
    run_time_nxt = run_time_r;
    phase_count_nxt = phase_count_r;
    rd_col_en_nxt = rd_col_en_r;
    rd_time_nxt = rd_time_r;
    ramp_reset_nxt = ramp_reset_r;
    ramp_start_nxt = ramp_start_r;
    case (state_r)
      ST_IDLE: begin
        if (start_column) begin
          state_nxt = ST_RESET;
          run_time_nxt = 1'b0;
          rd_col_en_nxt = 1'b1;
          rd_time_nxt = 1'b0;
          ramp_reset_nxt = 1'b1;
          phase_count_nxt = (cfg_reset_r == 8'd0) ? 8'd0 : cfg_reset_r - 8'd1;
        end
      end
      ST_RESET: begin
        if (phase_count_r == 8'd0) begin
          ramp_reset_nxt = 1'b0;
          if (cfg_settle_r == 8'd0) begin
            state_nxt = ST_RAMP;
            ramp_start_nxt = 1'b1;
          end else begin
            state_nxt = ST_SETTLE;
            phase_count_nxt = cfg_settle_r - 8'd1;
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
            ramp_reset_nxt = 1'b1;
            phase_count_nxt = (cfg_reset_r == 8'd0) ? 8'd0 : cfg_reset_r - 8'd1;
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
    if (tick_nxt > TICK_W'(max_code_r)) begin
      count_nxt = max_code_r;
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

  // Latch the settings and the column
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_mask_r <= CORE_CFG_RESET.ch_mask;
      cfg_res_r <= CORE_CFG_RESET.res_code;
      cfg_reset_r <= CORE_CFG_RESET.ramp_reset;
      cfg_settle_r <= CORE_CFG_RESET.ramp_settle;
      col_r <= '0;
      hit_r <= '0;
      gain_r <= '0;
      enable_r <= '0;
      max_code_r <= '1;
      shift_r <= '0;
    end else if (take) begin
      if (i_s_data.tag == ENT_CONFIG) begin
        cfg_mask_r <= in_config.cfg.ch_mask;
        cfg_res_r <= in_config.cfg.res_code;
        cfg_reset_r <= in_config.cfg.ramp_reset;
        cfg_settle_r <= in_config.cfg.ramp_settle;
      end
      if (i_s_data.tag == ENT_COLUMN) begin
        col_r <= in_column.col;
        hit_r <= in_column.hit & VALID_CH;
        gain_r <= in_column.gain & VALID_CH;
        enable_r <= cfg_enable;
        max_code_r <= code_t'((13'd1 << (RES_MIN + int'(res_clamped))) - 13'd1);
        shift_r <= 3'(RES_MAX - RES_MIN) - 3'(res_clamped);
      end
    end
  end

  // Tell the ramp the column's resolution. It loads with the column, on the
  // edge where o_ramp_reset rises. A core soft reset always comes with an
  // abort, so only a reset without one (i_rst_n) clears it, and a soft reset
  // leaves the slope alone.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n && !i_abort) begin
      ramp_range_r <= CORE_CFG_RESET.res_code;
    end else if (start_column) begin
      ramp_range_r <= res_clamped;
    end
  end

  // ---------------------------------------------------------------------------
  // Capture and hold banks

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_bank
    logic armed;
    assign armed = enable_r[channel] && !cap_fired_r[channel];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || clear_bank) begin
        cap_fired_r[channel]   <= 1'b0;
        cap_timeout_r[channel] <= 1'b0;
        cap_stuck_r[channel]   <= 1'b0;
      end else if (armed && stuck_check && cmp_sync[channel]) begin
        cap_fired_r[channel] <= 1'b1;
        cap_stuck_r[channel] <= 1'b1;
      end else if (armed && window && (cmp_sync[channel] || last_tick)) begin
        cap_fired_r[channel]   <= 1'b1;
        cap_timeout_r[channel] <= !cmp_sync[channel];
      end
    end

    // Take the code from the counter copy delayed by the synchronizer depth
    always_ff @(posedge i_clk) begin
      if (armed && stuck_check && cmp_sync[channel]) begin
        cap_code_r[channel] <= '0;
      end else if (armed && window && (cmp_sync[channel] || last_tick)) begin
        cap_code_r[channel] <= gray_d2_r;
      end
    end

    // Copy the charge results during the ramp reset of the time run
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        hold_timeout_r[channel] <= 1'b0;
        hold_stuck_r[channel]   <= 1'b0;
      end else if (copy_bank) begin
        hold_timeout_r[channel] <= cap_timeout_r[channel];
        hold_stuck_r[channel]   <= cap_stuck_r[channel];
      end
    end

    always_ff @(posedge i_clk) begin
      if (copy_bank) begin
        hold_code_r[channel] <= cap_code_r[channel];
      end
    end
  end

  for (genvar channel = CHANNELS; channel < CH_MAX; channel++) begin : g_no_bank
    assign cap_fired_r[channel] = 1'b0;
    assign cap_timeout_r[channel] = 1'b0;
    assign cap_stuck_r[channel] = 1'b0;
    assign hold_timeout_r[channel] = 1'b0;
    assign hold_stuck_r[channel] = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Drain

  assign pick = lowest_bit(remaining_r);
  assign issue = (state_r == ST_DRAIN) && d0_free && (i_drain_ready || remaining_r == '0) && drain_go;

  // Take the flags of the charge run alone in interpolator mode, since the
  // hold bank still has the previous column's
  assign hold_timeout_used = col_fine ? '0 : hold_timeout_r;
  assign hold_stuck_used = col_fine ? '0 : hold_stuck_r;
  assign col_timeout = |((cap_timeout_r | hold_timeout_used) & enable_r);
  assign col_stuck = |((cap_stuck_r | hold_stuck_used) & enable_r);

  // Count the column's faults one cycle after its last run, once the last captures have landed
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      time_end_r <= 1'b0;
    end else begin
      time_end_r <= run_end && (run_time_r || col_fine);
    end
  end

  assign o_cnt_timeout = time_end_r && i_rst_n && !i_abort && col_timeout;
  assign o_cnt_stuck   = time_end_r && i_rst_n && !i_abort && col_stuck;

  always_comb begin
    remaining_nxt = remaining_r;
    d0_valid_nxt = d0_valid_r && !d0_move;
    d0_end_nxt = d0_end_r;
    d0_ch_nxt = d0_ch_r;
    if (state_r == ST_RAMP && state_nxt == ST_DRAIN) begin
      remaining_nxt = enable_r;
    end
    if (issue) begin
      d0_valid_nxt = 1'b1;
      d0_end_nxt = (remaining_r == '0);
      d0_ch_nxt = onehot_index(pick);
      remaining_nxt = remaining_r & ~pick;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      remaining_r <= '0;
      d0_valid_r <= 1'b0;
      d0_end_r <= 1'b0;
      d0_ch_r <= '0;
    end else begin
      remaining_r <= remaining_nxt;
      d0_valid_r <= d0_valid_nxt;
      d0_end_r <= d0_end_nxt;
      d0_ch_r <= d0_ch_nxt;
    end
  end

  // Format a drained channel or the column end
  always_comb begin
    core_channel_t channel_word;
    code_t charge_bin;
    code_t time_bin;
    logic [PAYLOAD_W-1:0] end_payload;
    code_t hold_gray;
    code_t cap_gray;
    hold_gray = '0;
    cap_gray  = '0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (int'(d0_ch_r) == channel) begin
        hold_gray = hold_code_r[channel];
        cap_gray  = cap_code_r[channel];
      end
    end

    // Take the charge from the capture bank and the time from the store in interpolator mode
    charge_bin = gray_to_bin(col_fine ? cap_gray : hold_gray);
    time_bin = gray_to_bin(cap_gray);
    channel_word.other_code = '0;
    channel_word.ch = d0_ch_r;
    channel_word.hit = hit_r[d0_ch_r];
    channel_word.gain = gain_r[d0_ch_r];
    channel_word.charge = charge_bin << shift_r;
    channel_word.time_code = time_bin << shift_r;
    if (col_fine) begin
      channel_word.time_code = (hit_r[d0_ch_r] && d0_stamp.valid) ? d0_stamp.stamp : FINE_NO_STAMP;
    end
    channel_word.timeout = hold_timeout_used[d0_ch_r] || cap_timeout_r[d0_ch_r];
    channel_word.stuck = hold_stuck_used[d0_ch_r] || cap_stuck_r[d0_ch_r];
    channel_word.ped_stale = 1'b0;
    end_payload = '0;
    end_payload[COL_W-1:0] = col_r;
    end_payload[COL_END_TIMEOUT] = col_timeout;
    end_payload[COL_END_STUCK] = col_stuck;
    end_payload[COL_END_NO_STAMP] = col_no_stamp;
    if (d0_end_r) begin
      drain_entry.tag = CORE_COL_END;
      drain_entry.payload = end_payload;
    end else begin
      drain_entry.tag = CORE_CHANNEL;
      drain_entry.payload = PAYLOAD_W'(channel_word);
    end
  end

  // Map a stream entry to its core tag
  always_comb begin
    input_entry.payload = i_s_data.payload;
    case (i_s_data.tag)
      ENT_CONFIG: input_entry.tag = CORE_CONFIG;
      ENT_COLUMN: input_entry.tag = CORE_COLUMN;
      default: input_entry.tag = CORE_EVENT;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Stamp reads of the interpolator mode

  if (BUILD == BUILD_CONT) begin : g_fine
    gr_wilk_stamps u_stamps (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_abort       (i_abort),
        .i_cfg_load    (take && i_s_data.tag == ENT_CONFIG),
        .i_cfg_time_src(in_config.cfg.time_src),
        .i_start_column(start_column),
        .i_enable      (cfg_enable),
        .i_col         (col_r),
        .i_hit         (hit_r),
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
        .i_pick_ch     (d0_ch_nxt),
        .i_move        (d0_move),
        .o_fine        (col_fine),
        .o_drain_go    (drain_go),
        .o_stamp       (d0_stamp),
        .o_col_no_stamp(col_no_stamp),
        .o_cnt_no_stamp(o_cnt_no_stamp)
    );
  end else begin : g_no_fine
    logic unused_fine;

    assign col_fine = 1'b0;
    assign drain_go = 1'b1;
    assign d0_stamp = '0;
    assign col_no_stamp = 1'b0;
    assign o_stamp_req_valid = 1'b0;
    assign o_stamp_req = '0;
    assign o_cnt_no_stamp = 1'b0;
    assign unused_fine = ^{in_config.cfg.time_src, i_fine_done, i_stamp_req_ready,
                           i_stamp_rsp_valid, i_stamp_rsp};
  end

  // ---------------------------------------------------------------------------
  // Output register

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      out_valid_r <= 1'b0;
    end else if (out_load) begin
      out_valid_r <= d0_valid_r || from_input;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_load) begin
      if (d0_valid_r) begin
        out_data_r <= drain_entry;
      end else if (from_input) begin
        out_data_r <= input_entry;
      end
    end
  end

  assign o_c_valid = out_valid_r;
  assign o_c_data = out_data_r;
  assign o_rd_col_en = rd_col_en_r;
  assign o_rd_col = rd_col_en_r ? col_r : '0;
  assign o_rd_time = rd_time_r;
  assign o_ramp_reset = ramp_reset_r;
  assign o_ramp_start = ramp_start_r;
  assign o_ramp_range = ramp_range_r;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions

  initial begin
    if (CHANNELS > CH_MAX || COLUMNS > COL_MAX) begin
      $fatal(1, "gr_wilk: %0d channels or %0d columns beyond the package widths", CHANNELS,
             COLUMNS);
    end
  end

  // Hold at most one COLUMN entry beyond the stream crossing
  logic column_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      column_held_r <= 1'b0;
    end else if (start_column) begin
      column_held_r <= 1'b1;
    end else if (state_r == ST_DRAIN && state_nxt == ST_IDLE) begin
      column_held_r <= 1'b0;
    end
  end

  a_one_column_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) start_column |-> !column_held_r)
  else $error("gr_wilk: COLUMN entry taken before the previous column left");

  a_column_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_col_en |-> (int'(o_rd_col) < COLUMNS))
  else $error("gr_wilk: read column %0d beyond %0d columns", o_rd_col, COLUMNS);

  a_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_s_ready)
  else $error("gr_wilk: stream ready while in reset");

  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      (o_c_valid && !i_c_ready) |=> (o_c_valid && $stable(
      o_c_data
  )))
  else $error("gr_wilk: output entry changed while stalled");

  a_ramp_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_ramp_reset && o_ramp_start))
  else $error("gr_wilk: ramp reset and start together");

  a_rd_time_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $changed(
      o_rd_time
  ) |-> o_ramp_reset || (col_fine && !o_rd_col_en))
  else $error("gr_wilk: read-time select changed outside ramp reset");

  a_ramp_range_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n && !i_abort) $changed(
      o_ramp_range
  ) |-> o_ramp_reset)
  else $error("gr_wilk: ramp range changed outside ramp reset");

  a_ramp_range_is_column_res :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_col_en |-> (shift_r == 3'(RES_MAX - RES_MIN) - 3'(o_ramp_range)))
  else $error("gr_wilk: ramp range %0d apart from the column's scaling", o_ramp_range);

  a_column_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_rd_col_en && $past(
      o_rd_col_en
  )) |-> $stable(
      o_rd_col
  ))
  else $error("gr_wilk: read column changed during a conversion");

  a_ramp_with_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_ramp_start || o_ramp_reset) |-> o_rd_col_en)
  else $error("gr_wilk: ramp active without a column");

  a_column_needs_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_column |-> i_evb_room)
  else $error("gr_wilk: column started without room in the event builder");

  a_tick_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_ramp |-> (tick_r <= TICK_W'(max_code_r) + TICK_W'(2)))
  else $error("gr_wilk: ramp ran past full scale");

  a_gray_one_bit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) (in_ramp && $past(
      in_ramp
  )) |-> ($countones(
      gray_r ^ $past(gray_r)
  ) <= 1))
  else $error("gr_wilk: Gray counter changed more than one bit");

  a_drain_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      (issue && remaining_r != '0) |-> ((pick & (pick - 1'b1) & remaining_r) == '0))
  else $error("gr_wilk: drain skipped a channel");

  a_no_idle_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_IDLE) |-> (remaining_r == '0))
  else $error("gr_wilk: channels left undrained");

  a_count_in_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_cnt_timeout || o_cnt_stuck) |-> (state_r == ST_DRAIN && $past(
      state_r
  ) == ST_RAMP))
  else $error("gr_wilk: fault count outside the end of a time run");

  a_known_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_s_valid && o_s_ready && !i_abort) |-> (i_s_data.tag != ent_tag_e'(2'd3)))
  else $error("gr_wilk: unknown stream tag");

  // Interpolator mode
  a_charge_run_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) col_fine |-> !run_time_r)
  else $error("gr_wilk: time run of a column in interpolator mode");

  if (BUILD == BUILD_TRAIN) begin : g_train_checks
    a_no_stamp_reads :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_stamp_req_valid && !col_fine)
    else $error("gr_wilk: stamp read in the train build");
  end
`endif

endmodule
