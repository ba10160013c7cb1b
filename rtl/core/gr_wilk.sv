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
    input  logic [CH_MAX-1:0] i_cmp_low,
    output logic              o_rd_col_en,
    output col_t              o_rd_col,
    output logic              o_rd_time,
    output logic              o_rd_dual,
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

    // Column fault and gain counts
    output logic o_cnt_timeout,
    output logic o_cnt_stuck,
    output logic o_cnt_gain_low,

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

  // Settings of the last CONFIG entry
  chmask_t cfg_mask_r;
  res_t cfg_res_r;
  logic [7:0] cfg_reset_r;
  logic [7:0] cfg_settle_r;
  gain_mode_e cfg_mode_r;
  code_t cfg_switch_r;
  chmask_t cfg_enable;
  res_t res_clamped;
  logic [2:0] column_shift;
  logic [TICK_W-1:0] switch_tick;

  // Column under conversion
  col_t col_r;
  chmask_t hit_r;
  chmask_t gain_r;
  chmask_t enable_r;
  code_t max_code_r;
  logic [2:0] shift_r;
  gain_mode_e mode_r;
  logic [TICK_W-1:0] switch_tick_r;
  res_t ramp_range_r;

  // Stream entries
  logic take;
  logic start_column;
  logic from_input;
  ent_config_t in_config;
  ent_column_t in_column;
  core_ent_t input_entry;

  // Run timing
  logic run_idle;
  logic rd_col_en;
  logic clear_high;
  logic clear_low;
  logic stuck_check;
  logic window;
  logic last_tick;
  code_t gray_delayed;
  logic copy_bank;
  logic switch_mark;
  logic runs_end;

  // Capture banks, high gain on i_cmp and low gain on i_cmp_low
  code_t high_code[CHANNELS];
  chmask_t high_fired;
  chmask_t high_timeout;
  chmask_t high_stuck;
  code_t low_code[CHANNELS];
  chmask_t low_fired;
  chmask_t low_timeout;
  chmask_t low_stuck;

  // Drain and output register
  logic d0_valid;
  logic d0_end;
  logic d0_move;
  logic issue;
  ch_t pick_ch;
  logic col_fine;
  fine_rd_rsp_t d0_stamp;
  logic col_no_stamp;
  core_ent_t drain_entry;
  logic out_valid_r;
  core_ent_t out_data_r;
  logic out_load;

  // ---------------------------------------------------------------------------
  // Input and output handshakes

  assign out_load = !out_valid_r || i_c_ready;

  always_comb begin
    o_s_ready = 1'b0;
    if (!i_rst_n) begin
      o_s_ready = 1'b0;
    end else if (i_abort) begin
      o_s_ready = 1'b1;
    end else if (run_idle && !d0_valid && out_load) begin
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

  // ---------------------------------------------------------------------------
  // Settings and column

  // Clamp the resolution code to 12 bits
  always_comb begin
    res_clamped = cfg_res_r;
    if (cfg_res_r > res_t'(RES_MAX - RES_MIN)) begin
      res_clamped = res_t'(RES_MAX - RES_MIN);
    end
  end

  assign column_shift = 3'(RES_MAX - RES_MIN) - 3'(res_clamped);

  // Find the ramp tick whose delayed count is the lowest code at or above the
  // switch level. A level of 0 takes the tick of the stuck check, so that a
  // stuck high-gain comparator is above it as well.
  always_comb begin
    logic [TICK_W-1:0] rounded;
    logic [TICK_W-1:0] switch_code;
    rounded = TICK_W'(cfg_switch_r) + ((TICK_W'(1) << column_shift) - TICK_W'(1));
    switch_code = rounded >> column_shift;
    switch_tick = switch_code + TICK_W'(2);
    if (cfg_switch_r == '0) begin
      switch_tick = TICK_W'(1);
    end
  end

  // Latch the settings and the column
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_mask_r <= CORE_CFG_RESET.ch_mask;
      cfg_res_r <= CORE_CFG_RESET.res_code;
      cfg_reset_r <= CORE_CFG_RESET.ramp_reset;
      cfg_settle_r <= CORE_CFG_RESET.ramp_settle;
      cfg_mode_r <= CORE_CFG_RESET.gain_mode;
      cfg_switch_r <= CORE_CFG_RESET.gain_switch;
      col_r <= '0;
      hit_r <= '0;
      gain_r <= '0;
      enable_r <= '0;
      max_code_r <= '1;
      shift_r <= '0;
      mode_r <= GAIN_MODE_EXTERNAL;
      switch_tick_r <= '0;
    end else if (take) begin
      if (i_s_data.tag == ENT_CONFIG) begin
        cfg_mask_r <= in_config.cfg.ch_mask;
        cfg_res_r <= in_config.cfg.res_code;
        cfg_reset_r <= in_config.cfg.ramp_reset;
        cfg_settle_r <= in_config.cfg.ramp_settle;
        cfg_mode_r <= in_config.cfg.gain_mode;
        cfg_switch_r <= in_config.cfg.gain_switch;
      end
      if (i_s_data.tag == ENT_COLUMN) begin
        col_r <= in_column.col;
        hit_r <= in_column.hit & VALID_CH;
        gain_r <= in_column.gain & VALID_CH;
        enable_r <= cfg_enable;
        max_code_r <= code_t'((13'd1 << (RES_MIN + int'(res_clamped))) - 13'd1);
        shift_r <= column_shift;
        mode_r <= cfg_mode_r;
        switch_tick_r <= switch_tick;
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
  // Runs, drain order and stamp reads

  gr_wilk_run #(
      .BUILD(BUILD)
  ) u_run (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_abort          (i_abort),
      .i_cfg_load       (take && i_s_data.tag == ENT_CONFIG),
      .i_cfg_time_src   (in_config.cfg.time_src),
      .i_cfg_enable     (cfg_enable),
      .i_cfg_reset      (cfg_reset_r),
      .i_cfg_settle     (cfg_settle_r),
      .i_cfg_dual       (cfg_mode_r != GAIN_MODE_EXTERNAL),
      .i_start_column   (start_column),
      .i_col            (col_r),
      .i_hit            (hit_r),
      .i_enable         (enable_r),
      .i_max_code       (max_code_r),
      .i_switch_tick    (switch_tick_r),
      .i_high_fired     (high_fired),
      .i_low_fired      (low_fired),
      .o_clear_high     (clear_high),
      .o_clear_low      (clear_low),
      .o_stuck_check    (stuck_check),
      .o_window         (window),
      .o_last_tick      (last_tick),
      .o_gray           (gray_delayed),
      .o_copy           (copy_bank),
      .o_switch_mark    (switch_mark),
      .o_runs_end       (runs_end),
      .i_out_load       (out_load),
      .i_drain_ready    (i_drain_ready),
      .o_idle           (run_idle),
      .o_d0_valid       (d0_valid),
      .o_d0_end         (d0_end),
      .o_d0_move        (d0_move),
      .o_issue          (issue),
      .o_pick_ch        (pick_ch),
      .o_fine           (col_fine),
      .o_stamp          (d0_stamp),
      .o_col_no_stamp   (col_no_stamp),
      .o_rd_col_en      (rd_col_en),
      .o_rd_time        (o_rd_time),
      .o_rd_dual        (o_rd_dual),
      .o_ramp_reset     (o_ramp_reset),
      .o_ramp_start     (o_ramp_start),
      .i_fine_done      (i_fine_done),
      .o_stamp_req_valid(o_stamp_req_valid),
      .o_stamp_req      (o_stamp_req),
      .i_stamp_req_ready(i_stamp_req_ready),
      .i_stamp_rsp_valid(i_stamp_rsp_valid),
      .i_stamp_rsp      (i_stamp_rsp),
      .o_cnt_no_stamp   (o_cnt_no_stamp)
  );

  // ---------------------------------------------------------------------------
  // Capture banks

  // Arm the low-gain bank only in a dual charge run, so that i_cmp_low is
  // never captured while o_rd_dual is 0. The time run reuses the high-gain
  // bank and leaves the low-gain codes in place for the drain.
  gr_wilk_bank #(
      .CHANNELS(CHANNELS)
  ) u_high (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cmp        (i_cmp),
      .i_clear      (clear_high),
      .i_arm        (1'b1),
      .i_enable     (enable_r),
      .i_stuck_check(stuck_check),
      .i_window     (window),
      .i_last_tick  (last_tick),
      .i_gray       (gray_delayed),
      .o_code       (high_code),
      .o_fired      (high_fired),
      .o_timeout    (high_timeout),
      .o_stuck      (high_stuck)
  );

  gr_wilk_bank #(
      .CHANNELS(CHANNELS)
  ) u_low (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cmp        (i_cmp_low),
      .i_clear      (clear_low),
      .i_arm        (o_rd_dual),
      .i_enable     (enable_r),
      .i_stuck_check(stuck_check),
      .i_window     (window),
      .i_last_tick  (last_tick),
      .i_gray       (gray_delayed),
      .o_code       (low_code),
      .o_fired      (low_fired),
      .o_timeout    (low_timeout),
      .o_stuck      (low_stuck)
  );

  // ---------------------------------------------------------------------------
  // Gain pick and drained channel

  gr_wilk_drain #(
      .CHANNELS(CHANNELS)
  ) u_drain (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_abort       (i_abort),
      .i_col         (col_r),
      .i_enable      (enable_r),
      .i_hit         (hit_r),
      .i_gain        (gain_r),
      .i_shift       (shift_r),
      .i_mode        (mode_r),
      .i_fine        (col_fine),
      .i_high_code   (high_code),
      .i_high_fired  (high_fired),
      .i_high_timeout(high_timeout),
      .i_high_stuck  (high_stuck),
      .i_low_code    (low_code),
      .i_low_timeout (low_timeout),
      .i_low_stuck   (low_stuck),
      .i_copy        (copy_bank),
      .i_switch_clear(clear_low),
      .i_switch_mark (switch_mark),
      .i_runs_end    (runs_end),
      .i_issue       (issue),
      .i_pick_ch     (pick_ch),
      .i_end         (d0_end),
      .i_move        (d0_move),
      .i_stamp       (d0_stamp),
      .i_col_no_stamp(col_no_stamp),
      .o_entry       (drain_entry),
      .o_cnt_timeout (o_cnt_timeout),
      .o_cnt_stuck   (o_cnt_stuck),
      .o_cnt_gain_low(o_cnt_gain_low)
  );

  // ---------------------------------------------------------------------------
  // Output register

  // Map a stream entry to its core tag
  always_comb begin
    input_entry.payload = i_s_data.payload;
    case (i_s_data.tag)
      ENT_CONFIG: input_entry.tag = CORE_CONFIG;
      ENT_COLUMN: input_entry.tag = CORE_COLUMN;
      default: input_entry.tag = CORE_EVENT;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      out_valid_r <= 1'b0;
    end else if (out_load) begin
      out_valid_r <= d0_valid || from_input;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_load) begin
      if (d0_valid) begin
        out_data_r <= drain_entry;
      end else if (from_input) begin
        out_data_r <= input_entry;
      end
    end
  end

  assign o_c_valid = out_valid_r;
  assign o_c_data = out_data_r;
  assign o_rd_col_en = rd_col_en;
  assign o_rd_col = rd_col_en ? col_r : '0;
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

  a_column_needs_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_column |-> i_evb_room)
  else $error("gr_wilk: column started without room in the event builder");

  a_known_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_s_valid && o_s_ready && !i_abort) |-> (i_s_data.tag != ent_tag_e'(2'd3)))
  else $error("gr_wilk: unknown stream tag");

  // Dual conversion
  code_t check_switch_r;
  core_channel_t check_word;
  code_t check_high;

  always_ff @(posedge i_clk) begin
    if (start_column) begin
      check_switch_r <= cfg_switch_r;
    end
  end

  assign check_word = drain_entry.payload[$bits(core_channel_t)-1:0];
  assign check_high = (check_word.gain == GAIN_HIGH) ? check_word.charge : check_word.other_code;

  logic unused_check;
  assign unused_check = ^{check_word.ch, check_word.hit, check_word.time_code, check_word.timeout,
                          check_word.stuck, check_word.ped_stale};

  a_rd_dual_of_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_ramp_start && !o_rd_time) |-> (o_rd_dual == (mode_r != GAIN_MODE_EXTERNAL)))
  else $error("gr_wilk: dual-sample select apart from the column's gain mode");

  a_auto_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      (d0_move && !d0_end && mode_r == GAIN_MODE_AUTO)
      |-> ((check_word.gain == GAIN_HIGH) ? (check_high < check_switch_r) :
      (check_high >= check_switch_r || check_high == (max_code_r << shift_r))))
  else $error("gr_wilk: AUTO picked gain %0d for high-gain code %0d", check_word.gain, check_high);
`endif

endmodule
