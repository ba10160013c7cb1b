// Wilkinson conversion testbench

`timescale 1ps / 1ps

module tb_wilk #(
    parameter gr_pkg::build_e BUILD = gr_pkg::BUILD_CONT,
    parameter int CHANNELS = 64,
    parameter int COLUMNS = 32
);
  import gr_pkg::*;

  localparam int PERIOD = 2604;
  localparam int MODE_NORMAL = 0;
  localparam int MODE_NEVER = 1;
  localparam int MODE_STUCK = 2;
  localparam int WATCHDOG_CYCLES = 3_000_000;

  // Samples of a cell: the charge run's comparator (high gain in a dual run), the time run's
  // comparator and the low-gain comparator of a dual charge run
  localparam int SAMPLE_CHARGE = 0;
  localparam int SAMPLE_TIME = 1;
  localparam int SAMPLE_LOW = 2;
  localparam int SAMPLES = 3;
  localparam real RANDOM_DELAY = -1.0;

  // Gain mode choice of the runs
  localparam int GAIN_CHOICE_FIXED = 0;
  localparam int GAIN_CHOICE_RANDOM = 1;
  localparam int GAIN_CHOICE_DUAL = 2;

  // Worst-case cycles per column from the specification table, R = 8 to 12
  localparam int SPEC_CYCLES[5] = '{743, 1255, 2279, 4327, 8423};

  // Completion of a column's bunch in interpolator mode
  localparam int PLAN_EARLY = 0;
  localparam int PLAN_DURING = 1;
  localparam int PLAN_AFTER = 2;
  localparam int LONG_WAIT = 500;
  localparam int SHORT_RUN = 64;

  // Expected output entry
  typedef struct {
    core_tag_e tag;
    logic [PAYLOAD_W-1:0] payload;
    int channel;
    logic hit;
    logic gain;
    real charge_value;
    real time_value;
    int charge_mode;
    int time_mode;
    int resolution;
    bit fine;
    fine_stamp_t time_expected;
    int no_stamps;
    int gain_mode;
    code_t gain_switch;
    real low_value;
    int low_mode;
    int charge_exact;
    int low_exact;
    int gain_lows;
  } expect_t;

  // Column waiting for conversion
  typedef struct {
    int column;
    int resolution;
    int reset_cycles;
    int settle_cycles;
    chmask_t enable;
    real latest[2];
    bit all_fire[2];
    time_src_e time_src;
    int done_plan;
    int done_delay;
    bit dual;
  } conversion_t;

  logic clk;
  logic rst_n;
  logic s_valid;
  logic s_ready;
  stream_t s_data;
  logic [CH_MAX-1:0] cmp;
  logic [CH_MAX-1:0] cmp_low;
  logic rd_col_en;
  col_t rd_col;
  logic rd_time;
  logic ramp_reset;
  logic ramp_start;
  res_t ramp_range;
  logic abort;
  logic evb_room;
  logic drain_ready;
  logic c_valid;
  logic c_ready;
  core_ent_t c_data;
  logic cnt_timeout;
  logic cnt_stuck;
  logic rd_dual;
  logic cnt_gain_low;
  colmask_t fine_done;
  logic stamp_req_valid;
  fine_rd_req_t stamp_req;
  logic stamp_req_ready;
  logic stamp_rsp_valid;
  fine_rd_rsp_t stamp_rsp;
  logic cnt_no_stamp;

  // Loop bounds kept in variables, so that Verilator does not unroll the stimulus loops
  int channel_count = CHANNELS;
  int column_count = COLUMNS;
  int mask_width = CH_MAX;
  int run_count = 2;
  int column_slots = COL_MAX;
  int channel_slots = CH_MAX;

  // Knobs
  int ready_percent;
  int drain_percent;
  int room_percent;
  int valid_percent;
  bit source_enable;

  // Fine side knobs
  int grant_percent;
  bit grant_fair;
  bit grant_alternate;
  int early_percent;
  int during_percent;
  int after_min;
  int after_max;
  int long_percent;
  int invalid_percent;
  int fine_early_kind;
  bit force_hits;

  // Model state
  stream_t source_queue[$];
  expect_t expect_queue[$];
  conversion_t conversion_queue[$];
  real stored_value[COLUMNS][SAMPLES][CHANNELS];
  int stored_mode[COLUMNS][SAMPLES][CHANNELS];
  real stored_delay[COLUMNS][SAMPLES][CHANNELS];
  chmask_t model_mask;
  int model_resolution;
  int model_reset;
  int model_settle;
  time_src_e model_time_src;
  gain_mode_e model_gain_mode;
  code_t model_switch;
  int next_column;
  int outstanding_columns;

  int errors;
  int checked_channels;
  int checked_entries;
  longint cycle;
  real worst_error;
  int fire_token;
  longint column_accept_cycle[$];

  // Column fault counts seen and expected
  int timeout_columns;
  int stuck_columns;
  int timeout_expected;
  int stuck_expected;

  // Gain selection settings and the low-gain counts seen and expected
  int gain_choice;
  gain_mode_e config_mode;
  code_t config_switch;
  int gain_low_seen;
  int gain_low_expected;

  // Fine side model
  fine_rd_rsp_t stamp_table[COL_MAX][CH_MAX];
  bit column_busy[COL_MAX];
  longint done_cycle[COL_MAX];
  fine_rd_req_t request_queue[$];
  int no_stamp_seen;
  int no_stamp_expected;
  int interp_columns;
  int stamp_reads;

  // Cover counts
  int cover_done_before_column;
  int cover_done_during_charge;
  int cover_done_after_charge;
  int cover_done_long_after;
  int cover_short_run_wait;
  int cover_read_during_charge;
  int cover_lost_turn;
  int cover_stamp_sent;
  int cover_no_stamp;
  int cover_stamp_without_hit;
  int cover_stamp_min;
  int cover_stamp_max;
  int cover_stamp_negative;
  int cover_switch_to_fine;
  int cover_switch_to_wilk;
  int cover_abort_reads_in_flight;
  int cover_soft_reset_reads_in_flight;
  int cover_gain_columns[4];
  int cover_gain_auto_low;
  int cover_gain_auto_high;
  int cover_gain_at_switch;
  int cover_gain_below_switch;
  int cover_gain_high_timeout_low;
  int cover_gain_both_timeout;
  int cover_gain_stuck_high;
  int cover_gain_stuck_low;
  int cover_gain_interp_dual;
  int cover_gain_dual_abort;
  int cover_gain_dual_idle;

  // ---------------------------------------------------------------------------
  // Clock, watchdog and device

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
      $display("FAIL: tb_wilk watchdog");
      $finish;
    end
  end

  gr_wilk #(
      .BUILD   (BUILD),
      .CHANNELS(CHANNELS),
      .COLUMNS (COLUMNS)
  ) dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_s_valid        (s_valid),
      .o_s_ready        (s_ready),
      .i_s_data         (s_data),
      .i_cmp            (cmp),
      .i_cmp_low        (cmp_low),
      .o_rd_col_en      (rd_col_en),
      .o_rd_col         (rd_col),
      .o_rd_time        (rd_time),
      .o_ramp_reset     (ramp_reset),
      .o_ramp_start     (ramp_start),
      .o_ramp_range     (ramp_range),
      .o_rd_dual        (rd_dual),
      .i_abort          (abort),
      .i_evb_room       (evb_room),
      .i_drain_ready    (drain_ready),
      .o_c_valid        (c_valid),
      .i_c_ready        (c_ready),
      .o_c_data         (c_data),
      .o_cnt_timeout    (cnt_timeout),
      .o_cnt_stuck      (cnt_stuck),
      .o_cnt_gain_low   (cnt_gain_low),
      .i_fine_done      (fine_done),
      .o_stamp_req_valid(stamp_req_valid),
      .o_stamp_req      (stamp_req),
      .i_stamp_req_ready(stamp_req_ready),
      .i_stamp_rsp_valid(stamp_rsp_valid),
      .i_stamp_rsp      (stamp_rsp),
      .o_cnt_no_stamp   (cnt_no_stamp)
  );

  // ---------------------------------------------------------------------------
  // Random start

  // The random start names gr_wilk alone, so check before the first edge that it reached the
  // registers of the run control, both capture banks with their synchronizers and the drain
  initial begin
    int unknown;
    if ($test$plusargs("random_start_check")) begin
      #1;
      unknown = 0;
      unknown += $isunknown({dut.u_run.state_r, dut.u_run.run_time_r, dut.u_run.phase_count_r, dut.u_run.tick_r});
      unknown += $isunknown({dut.u_run.gray_r, dut.u_run.gray_d1_r, dut.u_run.gray_d2_r, dut.u_run.rd_col_en_r});
      unknown += $isunknown({dut.u_run.rd_time_r, dut.u_run.rd_dual_r, dut.u_run.ramp_reset_r, dut.u_run.ramp_start_r});
      unknown += $isunknown({dut.u_run.remaining_r, dut.u_run.d0_valid_r, dut.u_run.d0_end_r});
      unknown += $isunknown({dut.u_high.fired_r, dut.u_high.timeout_r, dut.u_high.stuck_r});
      unknown += $isunknown({dut.u_low.fired_r, dut.u_low.timeout_r, dut.u_low.stuck_r});
      unknown += $isunknown({dut.u_drain.hold_timeout_r, dut.u_drain.hold_stuck_r, dut.u_drain.under_switch_r});
      unknown += $isunknown({dut.u_drain.time_end_r, dut.u_drain.d0_ch_r, dut.u_drain.cnt_gain_low_r});
      for (int channel = 0; channel < CHANNELS; channel++) begin
        unknown += $isunknown({dut.u_high.code_r[channel], dut.u_low.code_r[channel], dut.u_drain.hold_code_r[channel]});
      end
      unknown += $isunknown({dut.u_high.g_sync[0].g_used.u_sync.stage_r, dut.u_low.g_sync[0].g_used.u_sync.stage_r});
      if (unknown != 0) begin
        $error("random start: %0d register groups of the submodules start unknown", unknown);
        errors++;
      end else begin
        $display("random start: the registers of the run control, both banks and the drain start known");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stream source

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      s_valid <= 1'b0;
    end else begin
      if (s_valid && s_ready) begin
        void'(source_queue.pop_front());
      end
      if (s_valid && !s_ready) begin
        s_valid <= 1'b1;
      end else if (source_enable && source_queue.size() > 0 && $urandom_range(
              99
          ) < valid_percent) begin
        s_valid <= 1'b1;
        s_data  <= source_queue[0];
      end else begin
        s_valid <= 1'b0;
      end
    end
  end

  // Record accepted columns and check the room condition
  always @(posedge clk) begin
    if (rst_n && !abort && s_valid && s_ready && s_data.tag == ENT_COLUMN) begin
      column_accept_cycle.push_back(cycle);
      if (!evb_room) begin
        $error("column accepted without event builder room");
        errors++;
      end
    end
  end

  // Judge the counter pulses and the ramp outputs from the second clock edge on. The unit resets
  // on the first, and a random start state holds its drawn values until then.
  bit clocked = 1'b0;
  always @(posedge clk) clocked <= 1'b1;

  // Count the column fault pulses, never during an abort or a reset
  always @(posedge clk) begin
    if ((cnt_timeout || cnt_stuck) && clocked) begin
      if (!rst_n || abort) begin
        $error("fault count during %s", abort ? "an abort" : "a reset");
        errors++;
      end
      timeout_columns += int'(cnt_timeout);
      stuck_columns += int'(cnt_stuck);
    end
  end

  // Count the low-gain picks, never made during an abort or a reset. Each pulse comes with a
  // low-gain channel entry in the cycle it enters the output register. A pulse is seen one edge
  // after the edge that made it, so it is checked against the abort and reset of that edge.
  logic output_held_q;
  logic quiet_q;

  always @(posedge clk) begin
    core_channel_t channel_word;
    channel_word = core_channel_t'(c_data.payload[$bits(core_channel_t)-1:0]);
    if (cnt_gain_low && clocked) begin
      if (quiet_q) begin
        $error("low-gain count made during an abort or a reset");
        errors++;
      end else if (!c_valid || output_held_q || c_data.tag != CORE_CHANNEL
                   || channel_word.gain != GAIN_LOW) begin
        $error("low-gain count off a new low-gain channel entry (valid %0d, held %0d, tag %0d)",
               c_valid, output_held_q, c_data.tag);
        errors++;
      end
      gain_low_seen++;
    end
    output_held_q <= rst_n && !abort && c_valid && !c_ready;
    quiet_q <= !rst_n || abort;
  end

  // Random flow control
  always @(posedge clk) begin
    c_ready <= ($urandom_range(99) < ready_percent);
    drain_ready <= ($urandom_range(99) < drain_percent);
    evb_room <= ($urandom_range(99) < room_percent);
  end

  // ---------------------------------------------------------------------------
  // Comparators: each rises (v + d) periods after the ramp starts and falls in the next ramp reset.
  // The ramp runs at the slope that o_ramp_range asks for, 2^(4 - r) times the 12-bit slope, so a
  // value stored at the column's resolution is crossed on time only when the pin gives that
  // resolution. While o_rd_dual is high, i_cmp_low compares the low-gain sample the same way.

  initial begin
    cmp = '0;
    cmp_low = '0;
    fire_token = 0;
    forever begin
      @(posedge ramp_reset or posedge ramp_start);
      if (ramp_reset) begin
        fire_token++;
        #(PERIOD / 5);
        cmp = '0;
        if (rd_dual) begin
          cmp_low = '0;
        end
        #(PERIOD / 5);
        for (int channel = 0; channel < channel_count; channel++) begin
          if (stored_mode[rd_col][rd_time][channel] == MODE_STUCK) begin
            cmp[channel] = 1'b1;
          end
          if (rd_dual && stored_mode[rd_col][SAMPLE_LOW][channel] == MODE_STUCK) begin
            cmp_low[channel] = 1'b1;
          end
        end
      end else begin
        fire_token++;
        for (int channel = 0; channel < channel_count; channel++) begin
          if (stored_mode[rd_col][rd_time][channel] == MODE_NORMAL) begin
            fire(channel, 1'b0, ramp_periods(stored_value[rd_col][rd_time][channel]),
                 stored_delay[rd_col][rd_time][channel], fire_token);
          end
          if (rd_dual && !rd_time && stored_mode[rd_col][SAMPLE_LOW][channel] == MODE_NORMAL) begin
            fire(channel, 1'b1, ramp_periods(stored_value[rd_col][SAMPLE_LOW][channel]),
                 stored_delay[rd_col][SAMPLE_LOW][channel], fire_token);
          end
        end
      end
    end
  end

  // Toggle the low-gain comparators at random while o_rd_dual is low, so that a capture of
  // i_cmp_low outside a dual charge run shows in the codes, the flags or the run length
  always @(negedge clk) begin
    if (rd_dual !== 1'b1) begin
      cmp_low = cmp_low ^ ({$urandom, $urandom} & {$urandom, $urandom});
    end
  end

  // Core periods the ramp takes to reach a value given in LSB at the column's resolution
  function automatic real ramp_periods(real value);
    real charge;
    real slope;
    int  steps;
    charge = value * real'(1 << (RES_MAX - current.resolution));
    steps  = RES_MAX - RES_MIN - int'(ramp_range);
    slope  = (steps >= 0) ? real'(1 << steps) : 1.0 / real'(1 << -steps);
    return charge / slope;
  endfunction

  // A negative delay draws the sub-cycle delay at random
  task automatic fire(int channel, bit low, real value, real delay_set, int token);
    real delay;
    longint offset;
    delay  = (delay_set < 0.0) ? real'($urandom) / 4294967296.0 : delay_set;
    offset = longint'((value + delay) * PERIOD);
    if (offset % PERIOD == 0) begin
      offset++;
    end
    fork
      begin
        #(offset);
        if (fire_token == token) begin
          if (low) begin
            cmp_low[channel] = 1'b1;
          end else begin
            cmp[channel] = 1'b1;
          end
        end
      end
    join_none
  endtask

  // ---------------------------------------------------------------------------
  // Conversion pin checks

  conversion_t current;
  logic ramp_reset_q;
  logic ramp_start_q;
  logic rd_col_en_q;
  logic rd_time_q;
  longint run_lengths[$];
  bit in_charge_run;
  bit between_columns;
  bit converted_any;
  time_src_e last_time_src;

  always @(posedge clk) begin
    static longint phase_start = 0;
    static int run_index = 0;
    if (!rst_n || abort) begin
      ramp_reset_q <= 1'b0;
      ramp_start_q <= 1'b0;
      rd_col_en_q  <= 1'b0;
      rd_time_q    <= 1'b0;
      in_charge_run = 1'b0;
      between_columns = 1'b0;
    end else begin
      ramp_reset_q <= ramp_reset;
      ramp_start_q <= ramp_start;
      rd_col_en_q  <= rd_col_en;
      rd_time_q    <= rd_time;
      if (rd_col_en && !rd_col_en_q) begin
        if (conversion_queue.size() == 0) begin
          $error("conversion started with no column pending");
          errors++;
        end else begin
          current   = conversion_queue.pop_front();
          run_index = 0;
          in_charge_run = 1'b1;
          between_columns = 1'b0;
          if (rd_col != col_t'(current.column)) begin
            $error("read column %0d, expected %0d", rd_col, current.column);
            errors++;
          end
          start_completion();
        end
      end
      if (!ramp_reset && ramp_reset_q) begin
        if (cycle - phase_start != longint'((current.reset_cycles == 0) ? 1 : current.reset_cycles))
        begin
          $error("ramp reset lasted %0d cycles, expected %0d", cycle - phase_start,
                 current.reset_cycles);
          errors++;
        end
        phase_start = cycle;
      end
      if (ramp_start && !ramp_start_q) begin
        if (cycle - phase_start != longint'(current.settle_cycles)) begin
          $error("ramp settle lasted %0d cycles, expected %0d", cycle - phase_start,
                 current.settle_cycles);
          errors++;
        end
        phase_start = cycle;
      end
      if (!ramp_start && ramp_start_q) begin
        run_lengths.push_back(cycle - phase_start);
        if (run_index == 0) begin
          end_charge_run(cycle - phase_start);
        end
        if (cycle - phase_start > longint'((1 << current.resolution) + 2)) begin
          $error("ramp ran %0d cycles at %0d bits", cycle - phase_start, current.resolution);
          errors++;
        end
        if (current.all_fire[run_index[0]]
            && real'(cycle - phase_start) > current.latest[run_index[0]] + 4.0) begin
          $error("run %0d lasted %0d cycles after the last comparator fired at %f", run_index,
                 cycle - phase_start, current.latest[run_index[0]]);
          errors++;
        end
        run_index++;
      end
      if (ramp_reset && !ramp_reset_q) begin
        phase_start = cycle;
        if (rd_time != run_index[0]) begin
          $error("read-time select %0d in run %0d", rd_time, run_index);
          errors++;
        end
        if (rd_dual !== (run_index == 0 && current.dual)) begin
          $error("o_rd_dual %0d in run %0d of column %0d, a %s column", rd_dual, run_index,
                 current.column, current.dual ? "dual" : "single-gain");
          errors++;
        end
      end
      if (ramp_start && ramp_reset) begin
        $error("ramp reset and start together");
        errors++;
      end
      if ((ramp_reset || ramp_start) && ramp_range != res_t'(current.resolution - RES_MIN)) begin
        $error("ramp range %0d while converting at %0d bits", ramp_range, current.resolution);
        errors++;
      end

      // Check the number of runs when the column lets go of the ADC
      if (!rd_col_en && rd_col_en_q) begin
        if (run_index != ((current.time_src == TIME_SRC_FINE) ? 1 : 2)) begin
          $error("column %0d released after %0d runs in %s mode", current.column, run_index,
                 current.time_src == TIME_SRC_FINE ? "interpolator" : "Wilkinson");
          errors++;
        end
        between_columns = 1'b1;
      end

      // Check the idle pins between columns
      if (!rd_col_en && (ramp_reset || ramp_start)) begin
        $error("ramp output high while no column is connected");
        errors++;
      end
      if (!rd_col_en && rd_col != '0) begin
        $error("o_rd_col reads %0d while o_rd_col_en is low", rd_col);
        errors++;
      end
      if (between_columns && !rd_time) begin
        $error("o_rd_time low between columns");
        errors++;
      end
    end
    check_ramp_range();
    check_dual();
  end

  // Plan the completion of the column that has just connected
  task automatic start_completion();
    if (converted_any && current.time_src != last_time_src) begin
      if (current.time_src == TIME_SRC_FINE) begin
        cover_switch_to_fine++;
      end else begin
        cover_switch_to_wilk++;
      end
    end
    converted_any = 1'b1;
    last_time_src = current.time_src;
    if (current.time_src == TIME_SRC_FINE && current.done_plan == PLAN_DURING) begin
      done_cycle[current.column] = cycle + longint'($urandom_range(
          current.reset_cycles + current.settle_cycles + int'(current.latest[0])));
    end
  endtask

  // End the charge run. In interpolator mode it is the last run, so the column lets go of the
  // ADC and o_rd_time rises at the same edge.
  task automatic end_charge_run(longint length);
    in_charge_run = 1'b0;
    if (current.time_src != TIME_SRC_FINE) begin
      return;
    end
    if (rd_col_en || !rd_col_en_q || !rd_time || rd_time_q) begin
      $error("charge run of column %0d ended with o_rd_col_en %0d (was %0d), o_rd_time %0d (was %0d)",
             current.column, rd_col_en, rd_col_en_q, rd_time, rd_time_q);
      errors++;
    end
    if (current.done_plan == PLAN_AFTER) begin
      done_cycle[current.column] = cycle + longint'(current.done_delay);
    end
    if (done_cycle[current.column] < 0 || done_cycle[current.column] > cycle) begin
      cover_done_after_charge++;
      if (length < SHORT_RUN) begin
        cover_short_run_wait++;
      end
      if (done_cycle[current.column] >= cycle + LONG_WAIT) begin
        cover_done_long_after++;
      end
    end else if (current.done_plan == PLAN_EARLY) begin
      cover_done_before_column++;
    end else begin
      cover_done_during_charge++;
    end
  endtask

  // The ramp range reads 12 bits after a reset without an abort (i_rst_n), and changes only
  // while o_ramp_reset is high, also through an abort and a core soft reset
  logic hard_reset_q;
  res_t ramp_range_q;
  int   ramp_range_changes;

  task automatic check_ramp_range();
    if (clocked && hard_reset_q && ramp_range != res_t'(RES_MAX - RES_MIN)) begin
      $error("ramp range %0d in reset, expected %0d", ramp_range, RES_MAX - RES_MIN);
      errors++;
    end
    if (clocked && !hard_reset_q && ramp_range != ramp_range_q) begin
      ramp_range_changes++;
      if (!ramp_reset) begin
        $error("ramp range changed from %0d to %0d with o_ramp_reset low", ramp_range_q,
               ramp_range);
        errors++;
      end
    end
    hard_reset_q <= !rst_n && !abort;
    ramp_range_q <= ramp_range;
  endtask

  // o_rd_dual reads 0 after a reset without an abort (i_rst_n), and changes only on the edge where
  // o_ramp_reset rises, also through an abort and a core soft reset
  logic dual_hard_reset_q;
  logic rd_dual_q;
  logic ramp_reset_seen_q;

  task automatic check_dual();
    if (clocked && dual_hard_reset_q && rd_dual !== 1'b0) begin
      $error("o_rd_dual %0d in reset, expected 0", rd_dual);
      errors++;
    end
    if (clocked && !dual_hard_reset_q && rd_dual !== rd_dual_q && !(ramp_reset && !ramp_reset_seen_q)) begin
      $error("o_rd_dual changed from %0d to %0d off the rising edge of o_ramp_reset%s", rd_dual_q,
             rd_dual, abort ? " during an abort" : "");
      errors++;
    end
    if (rd_dual === 1'b1 && !rd_col_en && !abort) begin
      cover_gain_dual_idle++;
    end
    dual_hard_reset_q <= !rst_n && !abort;
    rd_dual_q <= rd_dual;
    ramp_reset_seen_q <= ramp_reset;
  endtask

  // ---------------------------------------------------------------------------
  // Fine side

  logic grant_allow;
  logic answer_valid;
  fine_rd_rsp_t answer;
  bit read_lost_last;
  logic request_waiting;
  fine_rd_req_t request_q;

  assign stamp_req_ready = grant_allow;

  // Drive the completion bits. A column outside conversion toggles at random, so that a read
  // gated by the wrong bit shows.
  always @(posedge clk) begin
    for (int column = 0; column < column_slots; column++) begin
      if (!rst_n) begin
        fine_done[column] <= 1'b1;
      end else if (column_busy[column]) begin
        fine_done[column] <= (done_cycle[column] >= 0 && cycle >= done_cycle[column]);
      end else if ($urandom_range(7) == 0) begin
        fine_done[column] <= ~fine_done[column];
      end
    end
  end

  // Grant the port and answer two cycles after each grant. In alternate mode every request
  // competes with a write and the loser of the last contested cycle wins, as in the store.
  always @(posedge clk) begin
    if (!rst_n) begin
      answer_valid <= 1'b0;
      stamp_rsp_valid <= 1'b0;
      stamp_rsp <= '0;
      grant_allow <= 1'b1;
      read_lost_last = 1'b1;
    end else begin
      stamp_rsp_valid <= answer_valid;
      stamp_rsp <= answer_valid ? answer : {1'($urandom), 12'($urandom)};
      answer_valid <= stamp_req_valid && stamp_req_ready;
      if (stamp_req_valid) begin
        answer <= stamp_table[stamp_req.col][stamp_req.ch];
        read_lost_last = !stamp_req_ready;
      end
      if (grant_alternate) begin
        grant_allow <= read_lost_last;
      end else begin
        grant_allow <= (grant_fair && read_lost_last) || ($urandom_range(99) < grant_percent);
      end
    end
  end

  // Check every stamp read against completion, the drain order and the hold rule
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      request_waiting <= 1'b0;
    end else begin
      if (request_waiting && (!stamp_req_valid || stamp_req != request_q)) begin
        $error("stamp read of column %0d channel %0d withdrawn or changed before its grant",
               request_q.col, request_q.ch);
        errors++;
      end
      if (stamp_req_valid) begin
        if (!fine_done[stamp_req.col]) begin
          $error("stamp read of column %0d channel %0d before the column's bunch is complete",
                 stamp_req.col, stamp_req.ch);
          errors++;
        end
        if (stamp_req_ready) begin
          check_read();
        end else begin
          cover_lost_turn++;
        end
      end
      request_waiting <= stamp_req_valid && !stamp_req_ready;
      request_q <= stamp_req;
    end
  end

  task automatic check_read();
    fine_rd_req_t expected;
    stamp_reads++;
    if (in_charge_run && int'(stamp_req.col) == current.column) begin
      cover_read_during_charge++;
    end
    if (request_queue.size() == 0) begin
      $error("unexpected stamp read of column %0d channel %0d", stamp_req.col, stamp_req.ch);
      errors++;
      return;
    end
    expected = request_queue.pop_front();
    if (stamp_req != expected) begin
      $error("stamp read of column %0d channel %0d, expected column %0d channel %0d",
             stamp_req.col, stamp_req.ch, expected.col, expected.ch);
      errors++;
    end
  endtask

  // Count the no-stamp pulses, never during an abort or a reset
  always @(posedge clk) begin
    if (cnt_no_stamp && clocked) begin
      if (!rst_n || abort) begin
        $error("no-stamp count during %s", abort ? "an abort" : "a reset");
        errors++;
      end
      no_stamp_seen++;
    end
  end

  // ---------------------------------------------------------------------------
  // Output checker

  function automatic real code_error(code_t code, int resolution, real value);
    real scaled;
    scaled = real'(code) / real'(1 << (RES_MAX - resolution));
    return (scaled > value) ? scaled - value : value - scaled;
  endfunction

  // An exact code (not negative) is the count in force when the comparator rose
  task automatic check_code(string name, int channel, code_t code, int mode, real value,
                            int resolution, int exact = -1);
    int  full_scale;
    real difference;
    full_scale = ((1 << resolution) - 1) << (RES_MAX - resolution);
    if (code % (1 << (RES_MAX - resolution)) != 0) begin
      $error("channel %0d %s code %0d is not at 12-bit weight for %0d bits", channel, name, code,
             resolution);
      errors++;
    end
    if (mode == MODE_NORMAL && exact >= 0 && int'(code) != exact) begin
      $error("channel %0d %s: code %0d at %0d bits, expected exactly %0d", channel, name, code,
             resolution, exact);
      errors++;
      return;
    end
    case (mode)
      MODE_NEVER: begin
        if (int'(code) != full_scale) begin
          $error("channel %0d %s: never-firing code %0d, expected %0d", channel, name, code,
                 full_scale);
          errors++;
        end
      end
      MODE_STUCK: begin
        if (code != 0) begin
          $error("channel %0d %s: stuck code %0d, expected 0", channel, name, code);
          errors++;
        end
      end
      default: begin
        difference = code_error(code, resolution, value);
        if (difference > worst_error) begin
          worst_error = difference;
        end
        if (difference > 1.0) begin
          $error("channel %0d %s: code %0d at %0d bits is %f LSB from %f", channel, name, code,
                 resolution, difference, value);
          errors++;
        end
      end
    endcase
  endtask

  task automatic check_stamp(expect_t expected, code_t time_code);
    if (time_code != expected.time_expected) begin
      $error("channel %0d time field %h, expected %h (hit %0d)", expected.channel, time_code,
             expected.time_expected, expected.hit);
      errors++;
    end
    if (expected.time_expected != FINE_NO_STAMP) begin
      cover_stamp_sent++;
      cover_stamp_min += int'(expected.time_expected == fine_stamp_t'(FINE_STAMP_MIN));
      cover_stamp_max += int'(expected.time_expected == fine_stamp_t'(FINE_STAMP_MAX));
      cover_stamp_negative += int'(expected.time_expected[FINE_STAMP_W-1]);
    end else if (expected.hit) begin
      cover_no_stamp++;
    end
  endtask

  // Check the reads and no-stamp count at a column end
  task automatic check_column_end(expect_t expected);
    int column;
    column = int'(expected.payload[COL_W-1:0]);
    column_busy[column] = 1'b0;
    if (request_queue.size() > 0 && int'(request_queue[0].col) == column) begin
      $error("column %0d ended before its stamp read of channel %0d", column,
             request_queue[0].ch);
      errors++;
      while (request_queue.size() > 0 && int'(request_queue[0].col) == column) begin
        void'(request_queue.pop_front());
      end
    end
    no_stamp_expected += expected.no_stamps;
    check_column_count("no-stamp", column, no_stamp_seen, no_stamp_expected);
  endtask

  // Compare a count at a column end, and follow the design after a miss
  function automatic void check_column_count(string name, int column, int seen, inout int expected);
    if (seen != expected) begin
      $error("column %0d ended after %0d %s counts, expected %0d", column, seen, name, expected);
      errors++;
      expected = seen;
    end
  endfunction

  function automatic string mode_name(int mode);
    return gain_mode_e'(mode) == GAIN_MODE_AUTO ? "AUTO" : gain_mode_e'(mode) == GAIN_MODE_HIGH ?
        "HIGH" : gain_mode_e'(mode) == GAIN_MODE_LOW ? "LOW" : "EXTERNAL";
  endfunction

  // Check a drained channel: in a dual mode the picked gain's code is the charge and the other
  // gain's code the other code, and the AUTO pick follows the high-gain code that came out
  task automatic check_channel(expect_t expected, core_channel_t channel_word);
    bit dual;
    logic rule_gain;
    code_t high_code;
    code_t low_code;
    int picked_mode;
    bit timeout;
    bit stuck;
    dual = (expected.gain_mode != int'(GAIN_MODE_EXTERNAL));
    if (int'(channel_word.ch) != expected.channel || channel_word.hit != expected.hit
        || channel_word.gain != expected.gain || channel_word.ped_stale) begin
      $error(
          "channel word ch %0d hit %0d gain %0d stale %0d, expected ch %0d hit %0d gain %0d (%s)",
          channel_word.ch, channel_word.hit, channel_word.gain, channel_word.ped_stale,
          expected.channel, expected.hit, expected.gain, mode_name(expected.gain_mode));
      errors++;
    end
    if (dual) begin
      high_code = channel_word.gain ? channel_word.charge : channel_word.other_code;
      low_code  = channel_word.gain ? channel_word.other_code : channel_word.charge;
      check_code("high-gain charge", expected.channel, high_code, expected.charge_mode,
                 expected.charge_value, expected.resolution, expected.charge_exact);
      check_code("low-gain charge", expected.channel, low_code, expected.low_mode,
                 expected.low_value, expected.resolution, expected.low_exact);
      if (expected.gain_mode == int'(GAIN_MODE_AUTO)) begin
        rule_gain = (expected.charge_mode == MODE_NEVER || high_code >= expected.gain_switch) ?
            GAIN_LOW : GAIN_HIGH;
        if (channel_word.gain != rule_gain) begin
          $error("channel %0d picked gain %0d with high-gain code %0d, switch %0d, timeout %0d",
                 expected.channel, channel_word.gain, high_code, expected.gain_switch,
                 expected.charge_mode == MODE_NEVER);
          errors++;
        end
      end
      picked_mode = (expected.gain == GAIN_HIGH) ? expected.charge_mode : expected.low_mode;
      stuck = (expected.charge_mode == MODE_STUCK || expected.low_mode == MODE_STUCK);
    end else begin
      check_code("charge", expected.channel, channel_word.charge, expected.charge_mode,
                 expected.charge_value, expected.resolution, expected.charge_exact);
      if (channel_word.other_code != '0) begin
        $error("channel %0d other code %0d in EXTERNAL, expected 0", expected.channel,
               channel_word.other_code);
        errors++;
      end
      picked_mode = expected.charge_mode;
      stuck = (expected.charge_mode == MODE_STUCK);
    end
    timeout = (picked_mode == MODE_NEVER || expected.time_mode == MODE_NEVER);
    stuck |= (expected.time_mode == MODE_STUCK);
    if (channel_word.timeout != timeout) begin
      $error("channel %0d timeout flag %0d, expected %0d (%s)", expected.channel,
             channel_word.timeout, timeout, mode_name(expected.gain_mode));
      errors++;
    end
    if (channel_word.stuck != stuck) begin
      $error("channel %0d stuck flag %0d, expected %0d (%s)", expected.channel, channel_word.stuck,
             stuck, mode_name(expected.gain_mode));
      errors++;
    end
    if (expected.fine) begin
      check_stamp(expected, channel_word.time_code);
    end else begin
      check_code("time", expected.channel, channel_word.time_code, expected.time_mode,
                 expected.time_value, expected.resolution);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && !abort && c_valid && c_ready) begin
      expect_t expected;
      core_channel_t channel_word;
      if (expect_queue.size() == 0) begin
        $error("unexpected output entry, tag %0d", c_data.tag);
        errors++;
      end else begin
        expected = expect_queue.pop_front();
        checked_entries++;
        if (c_data.tag != expected.tag) begin
          $error("output tag %0d, expected %0d", c_data.tag, expected.tag);
          errors++;
        end else if (expected.tag == CORE_CHANNEL) begin
          channel_word = core_channel_t'(c_data.payload[$bits(core_channel_t)-1:0]);
          checked_channels++;
          if (c_data.payload[PAYLOAD_W-1:$bits(core_channel_t)] != '0) begin
            $error("channel entry has bits set above the channel word");
            errors++;
          end
          check_channel(expected, channel_word);
        end else if (c_data.payload != expected.payload) begin
          $error("output entry tag %0d payload %h, expected %h", c_data.tag, c_data.payload,
                 expected.payload);
          errors++;
        end
        if (expected.tag == CORE_COL_END) begin
          check_column_end(expected);
          gain_low_expected += expected.gain_lows;
          check_column_count("low-gain", int'(c_data.payload[COL_W-1:0]), gain_low_seen, gain_low_expected);
          outstanding_columns--;
          timeout_expected += int'(expected.payload[COL_END_TIMEOUT]);
          stuck_expected += int'(expected.payload[COL_END_STUCK]);
          if (timeout_columns != timeout_expected || stuck_columns != stuck_expected) begin
            $error("column %0d ended after %0d timeout and %0d stuck counts, expected %0d and %0d",
                   c_data.payload[COL_W-1:0], timeout_columns, stuck_columns, timeout_expected,
                   stuck_expected);
            errors++;
            timeout_expected = timeout_columns;
            stuck_expected   = stuck_columns;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus

  task automatic push_config(int resolution, int reset_cycles, int settle_cycles, chmask_t mask,
                             time_src_e time_src = TIME_SRC_WILK);
    ent_config_t config_entry;
    stream_t entry;
    expect_t expected;
    config_entry = '0;
    config_entry.cfg.ch_mask = mask;
    config_entry.cfg.res_code = res_t'(resolution - RES_MIN);
    config_entry.cfg.ramp_reset = 8'(reset_cycles);
    config_entry.cfg.ramp_settle = 8'(settle_cycles);
    config_entry.cfg.ped_sub_en = 2'($urandom);
    config_entry.cfg.ped_sup_en = 2'($urandom);
    config_entry.cfg.trunc_limit = wcnt_t'($urandom);
    config_entry.cfg.derand_high_water = wcnt_t'($urandom);
    config_entry.cfg.time_src = time_src;
    choose_gain();
    config_entry.cfg.gain_mode = config_mode;
    config_entry.cfg.gain_switch = config_switch;
    entry.tag = ENT_CONFIG;
    entry.payload = PAYLOAD_W'(config_entry);
    source_queue.push_back(entry);
    expected = '{tag: CORE_CONFIG, payload: entry.payload, default: 0};
    expect_queue.push_back(expected);
    model_mask = mask;
    model_resolution = resolution;
    model_reset = reset_cycles;
    model_settle = settle_cycles;
    model_time_src = time_src;
    model_gain_mode = config_mode;
    model_switch = config_switch;
  endtask

  // Draw the mode and switch level of the next CONFIG entry in the random gain runs
  task automatic choose_gain();
    int pick;
    if (gain_choice == GAIN_CHOICE_FIXED) begin
      return;
    end
    if (gain_choice == GAIN_CHOICE_DUAL) begin
      config_mode = gain_mode_e'($urandom_range(3, 1));
    end else begin
      config_mode = gain_mode_e'($urandom_range(3));
    end
    pick = $urandom_range(9);
    case (pick)
      0: config_switch = '0;
      1: config_switch = GAIN_SWITCH_RESET;
      2: config_switch = '1;
      3: config_switch = code_t'(16 * $urandom_range(255));
      default: config_switch = code_t'($urandom_range(4095));
    endcase
  endtask

  task automatic push_event();
    ent_event_t event_entry;
    stream_t entry;
    expect_t expected;
    event_entry = '0;
    event_entry.ncol = ncol_t'($urandom_range(4));
    event_entry.evnum = evnum_t'($urandom);
    event_entry.bcid = bcid_t'($urandom);
    event_entry.flags = flags_t'($urandom);
    entry.tag = ENT_EVENT;
    entry.payload = PAYLOAD_W'(event_entry);
    source_queue.push_back(entry);
    expected = '{tag: CORE_EVENT, payload: entry.payload, default: 0};
    expect_queue.push_back(expected);
  endtask

  // Push a column; kind 0 spreads values over the range, 1 keeps them low, 2 never fires,
  // 3 fires early at any resolution. The low-gain sample is drawn in a dual mode only.
  task automatic push_column(int kind, int never_percent, int stuck_percent);
    int column;
    int top;
    int samples;
    column = next_column;
    top = (1 << model_resolution) - 2;
    samples = (model_gain_mode == GAIN_MODE_EXTERNAL) ? 2 : SAMPLES;
    for (int sample_index = 0; sample_index < SAMPLES; sample_index++) begin
      for (int channel = 0; channel < channel_count; channel++) begin
        real value;
        int  pick;
        stored_mode[column][sample_index][channel]  = MODE_NEVER;
        stored_value[column][sample_index][channel] = 0.0;
        stored_delay[column][sample_index][channel] = RANDOM_DELAY;
        if (sample_index >= samples) begin
          continue;
        end
        pick = $urandom_range(999);
        case (kind)
          1: value = real'($urandom_range(40 * 1000)) / 1000.0;
          3: value = real'($urandom_range(fine_early_kind * 1000)) / 1000.0;
          default: value = real'($urandom_range(top * 1000)) / 1000.0;
        endcase
        if (kind == 3) begin
          pick = 999;
        end
        if (pick < 20) begin
          value = 0.0;
        end else if (pick < 40) begin
          value = real'(top);
        end
        stored_value[column][sample_index][channel] = value;
        stored_mode[column][sample_index][channel]  = MODE_NORMAL;
        if (kind == 2 || $urandom_range(99) < never_percent) begin
          stored_mode[column][sample_index][channel] = MODE_NEVER;
        end else if ($urandom_range(99) < stuck_percent) begin
          stored_mode[column][sample_index][channel] = MODE_STUCK;
        end
      end
    end
    queue_column();
  endtask

  // Store a sample whose code is exact: v + d lies half a count above the code
  task automatic set_exact(int column, int sample_index, int channel, int code);
    stored_mode[column][sample_index][channel]  = MODE_NORMAL;
    stored_value[column][sample_index][channel] = real'(code) + 0.3;
    stored_delay[column][sample_index][channel] = 0.2;
  endtask

  task automatic set_sample(int column, int sample_index, int channel, int mode);
    stored_mode[column][sample_index][channel]  = mode;
    stored_value[column][sample_index][channel] = 0.0;
    stored_delay[column][sample_index][channel] = RANDOM_DELAY;
  endtask

  // Code of a sample given in the model, or -1 where only the tolerance applies
  function automatic int exact_code(int column, int sample_index, int channel);
    real rise;
    int  count;
    if (stored_mode[column][sample_index][channel] != MODE_NORMAL
        || stored_delay[column][sample_index][channel] < 0.0) begin
      return -1;
    end
    rise = stored_value[column][sample_index][channel];
    rise += stored_delay[column][sample_index][channel];
    count = int'($floor(rise));
    return count << (RES_MAX - model_resolution);
  endfunction

  // Make a high-gain sample within two counts of SWITCH exact, so that the AUTO pick is known
  task automatic settle_switch(int column, int channel);
    int  step;
    real scaled;
    int  code;
    step   = 1 << (RES_MAX - model_resolution);
    scaled = stored_value[column][SAMPLE_CHARGE][channel] * real'(step);
    if (stored_mode[column][SAMPLE_CHARGE][channel] != MODE_NORMAL
        || stored_delay[column][SAMPLE_CHARGE][channel] >= 0.0
        || scaled < real'(model_switch) - 2.0 * real'(step)
        || scaled > real'(model_switch) + 2.0 * real'(step)) begin
      return;
    end
    code = int'($floor(stored_value[column][SAMPLE_CHARGE][channel]));
    if (code > (1 << model_resolution) - 2) begin
      code = (1 << model_resolution) - 2;
    end
    set_exact(column, SAMPLE_CHARGE, channel, code);
  endtask

  // Queue the next column from its stored samples with every expected output entry
  task automatic queue_column();
    ent_column_t column_entry;
    stream_t entry;
    expect_t expected;
    conversion_t conversion;
    chmask_t enable;
    int column;
    logic any_timeout;
    logic any_stuck;
    bit fine;
    bit dual;
    int no_stamps;
    int gain_lows;
    real value;
    fine = (model_time_src == TIME_SRC_FINE);
    dual = (model_gain_mode != GAIN_MODE_EXTERNAL);
    column = next_column;
    next_column = (next_column + 1) % COLUMNS;
    enable = ~model_mask & chmask_t'((65'd1 << CHANNELS) - 65'd1);
    column_entry.col = col_t'(column);
    column_entry.bcid = bcid_t'($urandom);
    column_entry.wrap = wrap_t'($urandom);
    column_entry.offset = offset_t'($urandom);
    column_entry.last = 1'($urandom);
    column_entry.hit = force_hits ? '1 : {$urandom, $urandom};
    column_entry.gain = {$urandom, $urandom};
    entry.tag = ENT_COLUMN;
    entry.payload = PAYLOAD_W'(column_entry);
    source_queue.push_back(entry);
    expected = '{tag: CORE_COLUMN, payload: entry.payload, default: 0};
    expect_queue.push_back(expected);
    if (fine) begin
      fill_stamps(column, enable);
    end
    cover_gain_columns[int'(model_gain_mode)]++;
    if (dual && fine) begin
      cover_gain_interp_dual++;
    end
    any_timeout = 1'b0;
    any_stuck   = 1'b0;
    no_stamps   = 0;
    gain_lows   = 0;
    for (int channel = 0; channel < channel_count; channel++) begin
      if (model_gain_mode == GAIN_MODE_AUTO) begin
        settle_switch(column, channel);
      end
      if (enable[channel]) begin
        expected = '{
            tag: CORE_CHANNEL,
            payload: '0,
            channel: channel,
            hit: column_entry.hit[channel],
            gain: column_entry.gain[channel],
            charge_value: stored_value[column][SAMPLE_CHARGE][channel],
            time_value: stored_value[column][SAMPLE_TIME][channel],
            charge_mode: stored_mode[column][SAMPLE_CHARGE][channel],
            time_mode: fine ? MODE_NORMAL : stored_mode[column][SAMPLE_TIME][channel],
            resolution: model_resolution,
            fine: fine,
            time_expected: FINE_NO_STAMP,
            no_stamps: 0,
            gain_mode: int'(model_gain_mode),
            gain_switch: model_switch,
            low_value: stored_value[column][SAMPLE_LOW][channel],
            low_mode: stored_mode[column][SAMPLE_LOW][channel],
            charge_exact: exact_code(column, SAMPLE_CHARGE, channel),
            low_exact: exact_code(column, SAMPLE_LOW, channel),
            gain_lows: 0
        };
        if (dual) begin
          expected.gain = model_pick(expected);
          gain_lows += int'(model_gain_mode == GAIN_MODE_AUTO && expected.gain == GAIN_LOW);
        end
        if (fine && column_entry.hit[channel]) begin
          if (stamp_table[column][channel].valid) begin
            expected.time_expected = stamp_table[column][channel].stamp;
          end else begin
            no_stamps++;
          end
        end
        if (fine && !column_entry.hit[channel] && stamp_table[column][channel].valid) begin
          cover_stamp_without_hit++;
        end
        expect_queue.push_back(expected);
        any_timeout |= expected_timeout(expected);
        any_stuck |= (expected.charge_mode == MODE_STUCK || expected.time_mode == MODE_STUCK
                      || (dual && expected.low_mode == MODE_STUCK));
      end
    end
    expected = '{tag: CORE_COL_END, payload: '0, default: 0};
    expected.payload[COL_W-1:0] = col_t'(column);
    expected.payload[COL_END_TIMEOUT] = any_timeout;
    expected.payload[COL_END_STUCK] = any_stuck;
    expected.payload[COL_END_NO_STAMP] = (no_stamps > 0);
    expected.no_stamps = no_stamps;
    expected.gain_lows = gain_lows;
    expect_queue.push_back(expected);
    conversion.column = column;
    conversion.resolution = model_resolution;
    conversion.reset_cycles = model_reset;
    conversion.settle_cycles = model_settle;
    conversion.enable = enable;
    conversion.time_src = model_time_src;
    conversion.dual = dual;
    plan_completion(conversion);

    // A dual charge run waits for both comparators of every enabled channel
    for (int run = 0; run < run_count; run++) begin
      conversion.latest[run]   = 0.0;
      conversion.all_fire[run] = 1'b1;
      for (int channel = 0; channel < channel_count; channel++) begin
        for (int sample_index = run; sample_index < SAMPLES; sample_index += 2) begin
          if (!enable[channel] || (sample_index == SAMPLE_LOW && !dual)) begin
            continue;
          end
          value = stored_value[column][sample_index][channel] + 1.0;
          if (stored_mode[column][sample_index][channel] == MODE_NEVER) begin
            conversion.all_fire[run] = 1'b0;
          end else if (stored_mode[column][sample_index][channel] == MODE_NORMAL
                       && value > conversion.latest[run]) begin
            conversion.latest[run] = value;
          end
        end
      end
    end
    conversion_queue.push_back(conversion);
    outstanding_columns++;
  endtask

  // Gain of a dual-mode channel from the specification's rule, on the model's high-gain code
  function automatic logic model_pick(expect_t expected);
    int step;
    int code;
    if (expected.gain_mode == int'(GAIN_MODE_HIGH)) begin
      return GAIN_HIGH;
    end
    if (expected.gain_mode == int'(GAIN_MODE_LOW)) begin
      return GAIN_LOW;
    end
    step = 1 << (RES_MAX - expected.resolution);
    case (expected.charge_mode)
      MODE_NEVER: begin
        cover_gain_high_timeout_low++;
        if (expected.low_mode == MODE_NEVER) begin
          cover_gain_both_timeout++;
        end
        return GAIN_LOW;
      end
      MODE_STUCK: begin
        cover_gain_stuck_high++;
        code = 0;
      end
      default: begin
        code = (expected.charge_exact >= 0) ? expected.charge_exact :
            int'(expected.charge_value) * step;
      end
    endcase
    if (expected.low_mode == MODE_STUCK) begin
      cover_gain_stuck_low++;
    end
    if (code == int'(expected.gain_switch)) begin
      cover_gain_at_switch++;
    end else if (code < int'(expected.gain_switch) && code + step > int'(expected.gain_switch))
    begin
      cover_gain_below_switch++;
    end
    if (code >= int'(expected.gain_switch)) begin
      cover_gain_auto_low++;
      return GAIN_LOW;
    end
    cover_gain_auto_high++;
    return GAIN_HIGH;
  endfunction

  function automatic bit expected_timeout(expect_t expected);
    int picked_mode;
    picked_mode = expected.charge_mode;
    if (expected.gain_mode != int'(GAIN_MODE_EXTERNAL) && expected.gain == GAIN_LOW) begin
      picked_mode = expected.low_mode;
    end
    return picked_mode == MODE_NEVER || expected.time_mode == MODE_NEVER;
  endfunction

  // Fill the stamps of a column
  task automatic fill_stamps(int column, chmask_t enable);
    for (int channel = 0; channel < channel_slots; channel++) begin
      int pick;
      int stamp;
      pick  = $urandom_range(99);
      stamp = $urandom_range(FINE_STAMP_MAX - FINE_STAMP_MIN) + FINE_STAMP_MIN;
      if (pick < 4) begin
        stamp = FINE_STAMP_MIN;
      end else if (pick < 8) begin
        stamp = FINE_STAMP_MAX;
      end else if (pick < 11) begin
        stamp = $urandom_range(1) - 1;
      end
      stamp_table[column][channel].valid = ($urandom_range(99) >= invalid_percent);
      stamp_table[column][channel].stamp = stamp_table[column][channel].valid ?
          fine_stamp_t'(stamp) : FINE_NO_STAMP;
      if (enable[channel]) begin
        request_queue.push_back(fine_rd_req_t'{col: col_t'(column), ch: ch_t'(channel)});
      end
    end
  endtask

  // Plan the completion of a column
  task automatic plan_completion(ref conversion_t conversion);
    int pick;
    column_busy[conversion.column] = (conversion.time_src == TIME_SRC_FINE);
    done_cycle[conversion.column] = -1;
    conversion.done_plan = PLAN_AFTER;
    conversion.done_delay = 0;
    if (conversion.time_src != TIME_SRC_FINE) begin
      return;
    end
    interp_columns++;
    pick = $urandom_range(99);
    if (pick < early_percent) begin
      conversion.done_plan = PLAN_EARLY;
      done_cycle[conversion.column] = cycle;
    end else if (pick < early_percent + during_percent) begin
      conversion.done_plan = PLAN_DURING;
    end else if ($urandom_range(99) < long_percent) begin
      conversion.done_delay = $urandom_range(3000, LONG_WAIT);
    end else begin
      conversion.done_delay = $urandom_range(after_max, after_min);
    end
  endtask

  // Wait until fewer than the given number of columns are outstanding
  task automatic wait_outstanding(int limit);
    while (outstanding_columns > limit) begin
      @(posedge clk);
    end
  endtask

  // Take away every random stall of the stream and the outputs
  task automatic full_flow();
    ready_percent = 100;
    drain_percent = 100;
    room_percent  = 100;
    valid_percent = 100;
  endtask

  task automatic wait_drained();
    wait_outstanding(0);
    while (expect_queue.size() != 0 || source_queue.size() != 0) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
  endtask

  function automatic chmask_t random_mask(int percent);
    chmask_t mask;
    mask = '0;
    for (int channel = 0; channel < mask_width; channel++) begin
      mask[channel] = ($urandom_range(99) < percent);
    end
    return mask;
  endfunction

  // Drop every pending entry, as the crossing does in a soft-reset handshake. A core soft reset
  // holds the unit in reset inside the abort.
  task automatic do_abort(int cycles, bit soft_reset);
    @(negedge clk);
    if (stamp_req_valid || answer_valid || stamp_rsp_valid) begin
      if (soft_reset) begin
        cover_soft_reset_reads_in_flight++;
      end else begin
        cover_abort_reads_in_flight++;
      end
    end
    abort = 1'b1;
    source_queue.delete();
    expect_queue.delete();
    conversion_queue.delete();
    request_queue.delete();
    outstanding_columns = 0;
    for (int column = 0; column < column_slots; column++) begin
      column_busy[column] = 1'b0;
    end

    // A core soft reset also clears the store, so every entry is invalid after it
    if (soft_reset) begin
      @(negedge clk);
      rst_n = 1'b0;
      for (int column = 0; column < column_slots; column++) begin
        for (int channel = 0; channel < channel_slots; channel++) begin
          stamp_table[column][channel] = '{valid: 1'b0, stamp: FINE_NO_STAMP};
        end
      end
      repeat (cycles) @(negedge clk);
      rst_n = 1'b1;
    end
    repeat (cycles) @(posedge clk);
    #1;
    if (rd_col_en || ramp_reset || ramp_start || c_valid || stamp_req_valid) begin
      $error("outputs not idle after abort");
      errors++;
    end
    timeout_expected = timeout_columns;
    stuck_expected = stuck_columns;
    no_stamp_expected = no_stamp_seen;
    gain_low_expected = gain_low_seen;
    abort = 1'b0;
  endtask

  // Reset without an abort, as i_rst_n does
  task automatic do_hard_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    source_queue.delete();
    expect_queue.delete();
    conversion_queue.delete();
    request_queue.delete();
    outstanding_columns = 0;
    for (int column = 0; column < column_slots; column++) begin
      column_busy[column] = 1'b0;
    end
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    #1;
    if (rd_dual !== 1'b0 || rd_col_en || c_valid) begin
      $error("o_rd_dual %0d, o_rd_col_en %0d, o_c_valid %0d after a reset", rd_dual, rd_col_en,
             c_valid);
      errors++;
    end
    timeout_expected = timeout_columns;
    stuck_expected = stuck_columns;
    no_stamp_expected = no_stamp_seen;
    gain_low_expected = gain_low_seen;
  endtask

  // ---------------------------------------------------------------------------
  // Tests

  // Push a column of a random run, sometimes after an event
  task automatic push_random_column(int index);
    if ($urandom_range(2) == 0) begin
      push_event();
    end
    push_column((model_resolution >= 11 && index % 3 != 0) ? 1 : 0, 3, 3);
    wait_outstanding(3);
    if (index % 5 == 4) begin
      $display("  %0d columns queued, %0d channels checked, %0d stamp reads", index + 1,
               checked_channels, stamp_reads);
    end
  endtask

  task automatic test_random(int columns);
    $display("random conversion: %0d columns, resolutions 8 to 12, backpressure", columns);
    for (int index = 0; index < columns; index++) begin
      if (index % 6 == 0) begin
        int resolution;
        resolution = RES_MIN + (index / 6) % 5;
        if (index >= 30) begin
          resolution = $urandom_range(RES_MAX, RES_MIN);
        end
        push_config(resolution, $urandom_range(12), $urandom_range(6),
                    (index % 12 == 6) ? random_mask(30) : '0);
        $display("  config: %0d bits, mask %h", model_resolution, model_mask);
      end
      push_random_column(index);
    end
    wait_drained();
  endtask

  task automatic test_special();
    $display("special cases: every comparator never fires, stuck, one channel enabled");
    push_config(8, 1, 0, '0);
    push_column(2, 0, 0);
    push_column(0, 0, 100);
    push_column(0, 30, 30);
    push_config(9, 0, 0, ~chmask_t'(64'h1 << 5));
    push_column(0, 0, 0);
    push_column(2, 0, 0);
    push_config(10, 3, 2, '1);
    push_column(0, 0, 0);
    push_event();
    push_config(8, 2, 1, 64'h8000_0000_0000_0001);
    push_column(1, 0, 0);
    wait_drained();
  endtask

  task automatic test_abort();
    $display("abort in the middle of a run");
    for (int trial = 0; trial < 6; trial++) begin
      int wait_cycles;
      push_config(RES_MIN + trial % 5, $urandom_range(8), $urandom_range(4), '0);
      push_event();
      push_column(0, 5, 5);
      push_column(0, 5, 5);
      wait_cycles = $urandom_range(20 + (1 << (RES_MIN + trial % 5)) * 3);
      repeat (wait_cycles) @(posedge clk);
      $display("  abort%s after %0d cycles (rd_col_en %0d ramp %0d range %0d)",
               trial % 2 ? " with core soft reset" : "", wait_cycles, rd_col_en, ramp_start,
               ramp_range);
      do_abort($urandom_range(12, 2), trial % 2 == 1);
      repeat ($urandom_range(5)) @(posedge clk);
      push_config(RES_MIN + (trial + 2) % 5, $urandom_range(8), $urandom_range(4), '0);
      push_column(0, 0, 0);
      push_column(1, 0, 0);
      wait_drained();
    end
  endtask

  // Back-to-back columns with every comparator at full scale and default ramp counts
  task automatic test_measure();
    int per_column[5];
    int run_overhead;
    int failures;
    longint train_total;
    full_flow();
    failures = 0;
    $display("conversion time, default ramp counts (40, 40), every comparator at full scale");
    for (int resolution = RES_MIN; resolution <= RES_MAX; resolution++) begin
      push_config(resolution, 40, 40, '0);
      wait_drained();
      column_accept_cycle.delete();
      run_lengths.delete();
      for (int index = 0; index < 4; index++) begin
        push_column(2, 0, 0);
      end
      wait_drained();
      per_column[resolution-RES_MIN] = int'(column_accept_cycle[3] - column_accept_cycle[2]);
      run_overhead = 40 + 40 + int'(run_lengths[0]) - (1 << resolution);
      if (int'(column_accept_cycle[2] - column_accept_cycle[1]) != per_column[resolution-RES_MIN])
      begin
        $error("column period not steady at %0d bits", resolution);
        errors++;
      end
      if (run_overhead > 120) begin
        $error("reset, settle and tail take %0d cycles per run, above 120", run_overhead);
        errors++;
      end
    end
    $display("");
    $display("  %0d channels", CHANNELS);
    $display("   R   cycles/column   spec   time/column   single-column rate   fixed cycles");
    for (int resolution = RES_MIN; resolution <= RES_MAX; resolution++) begin
      int  cycles;
      real micro;
      cycles = per_column[resolution-RES_MIN];
      micro  = real'(cycles) * PERIOD / 1.0e6;
      $display("  %2d   %13d   %4d   %8.2f us   %14.1f kHz   %12d", resolution, cycles,
               SPEC_CYCLES[resolution-RES_MIN], micro, 1.0e3 / micro,
               cycles - 2 * (1 << resolution) - CHANNELS);
      if (cycles > SPEC_CYCLES[resolution-RES_MIN]) begin
        $error("%0d cycles per column at %0d bits, specification allows %0d", cycles, resolution,
               SPEC_CYCLES[resolution-RES_MIN]);
        failures++;
      end
    end
    $display("  reset, settle and tail: %0d cycles per run (at most 120)", run_overhead);
    if (BUILD == BUILD_TRAIN) begin
      train_total = longint'(per_column[4]) * COLUMNS;
      $display(
          "  %0d columns at 12 bits: %0d cycles (at most 137,800 before ADC settling and handshake)",
          COLUMNS, train_total);
      if (train_total > 137_800) begin
        $error("train conversion %0d cycles over budget", train_total);
        failures++;
      end
    end
    errors += failures;
    $display("");
  endtask

  // Port and completion settings of the interpolator runs
  task automatic set_port(int mode);
    grant_alternate = (mode == 0);
    grant_fair = (mode == 1);
    grant_percent = (mode == 3) ? 100 : $urandom_range(90, 20);
  endtask

  task automatic set_completion(int early, int during, int minimum, int maximum, int long_wait);
    early_percent  = early;
    during_percent = during;
    after_min      = minimum;
    after_max      = maximum;
    long_percent   = long_wait;
  endtask

  task automatic require_interpolator();
    if (BUILD != BUILD_CONT) begin
      $error("interpolator runs need the continuous build");
      errors++;
      $finish;
    end
  endtask

  task automatic test_interp_random(int columns);
    $display("interpolator mode: %0d columns, resolutions 8 to 12, random completion and port",
             columns);
    for (int index = 0; index < columns; index++) begin
      if (index % 5 == 0) begin
        int resolution;
        resolution = (index % 25 == 20) ? $urandom_range(RES_MAX, 11) : $urandom_range(10, RES_MIN);
        set_port($urandom_range(3));
        set_completion(25, 25, 0, 200, 25);
        invalid_percent = $urandom_range(60);
        force_hits = ($urandom_range(3) == 0);
        push_config(resolution, $urandom_range(12), $urandom_range(6),
                    (index % 10 == 5) ? random_mask(30) : '0,
                    ($urandom_range(4) == 0) ? TIME_SRC_WILK : TIME_SRC_FINE);
        $display("  config: %0d bits, mask %h, time source %0d, port %s, %0d %% invalid",
                 model_resolution, model_mask, model_time_src,
                 grant_alternate ? "alternate" : grant_fair ? "fair" : "random", invalid_percent);
      end
      push_random_column(index);
    end
    wait_drained();
  endtask

  // Short charge runs back to back with late completion
  task automatic test_interp_dr44(int columns);
    $display("DR-44: %0d columns at 8 bits, every comparator below 24, completion late", columns);
    full_flow();
    fine_early_kind = 24;
    force_hits = 1'b1;
    invalid_percent = 10;
    for (int index = 0; index < columns; index++) begin
      if (index % 8 == 0) begin
        set_port(index / 8 % 4);
        set_completion((index >= 32) ? 10 : 0, 0, (index / 8 % 2) * 40, 40 + (index / 8) * 40, 0);
        push_config(RES_MIN, $urandom_range(3), $urandom_range(2), '0, TIME_SRC_FINE);
        $display("  config: reset %0d settle %0d, completion %0d to %0d cycles after the run",
                 model_reset, model_settle, after_min, after_max);
      end
      push_column(3, 0, 0);
      wait_outstanding(4);
    end
    wait_drained();
  endtask

  // Time source switched between queued columns
  task automatic test_interp_switch(int columns);
    time_src_e source;
    $display("time source switched between queued columns: %0d columns", columns);
    source = TIME_SRC_FINE;
    set_completion(30, 30, 0, 100, 15);
    invalid_percent = 20;
    for (int index = 0; index < columns;) begin
      int group;
      group = $urandom_range(3, 1);
      set_port($urandom_range(3));
      push_config($urandom_range(10, RES_MIN), $urandom_range(6), $urandom_range(3),
                  ($urandom_range(3) == 0) ? random_mask(20) : '0, source);
      $display("  config: %0d bits, time source %0d, %0d columns", model_resolution,
               model_time_src, group);
      for (int member = 0; member < group; member++) begin
        if ($urandom_range(3) == 0) begin
          push_event();
        end
        push_column(($urandom_range(1) == 0) ? 3 : 0, 2, 2);
        wait_outstanding(4);
        index++;
      end
      if ($urandom_range(4) != 0) begin
        source = (source == TIME_SRC_FINE) ? TIME_SRC_WILK : TIME_SRC_FINE;
      end
    end
    wait_drained();
  endtask

  // Abort with stamp reads in flight
  task automatic test_interp_abort(int trials);
    $display("abort and core soft reset with stamp reads in flight: %0d trials", trials);
    for (int trial = 0; trial < trials; trial++) begin
      int reads;
      int limit;
      set_port(trial % 4);
      set_completion(60, 40, 0, 20, 0);
      invalid_percent = 25;
      push_config(RES_MIN + trial % 3, $urandom_range(6), $urandom_range(3), '0, TIME_SRC_FINE);
      push_event();
      push_column(3, 5, 5);
      push_column(3, 5, 5);

      // Wait for a random number of reads and then for one in flight
      reads = stamp_reads + $urandom_range(70);
      limit = 0;
      while ((stamp_reads < reads || !(stamp_req_valid || answer_valid)) && limit < 20000) begin
        @(posedge clk);
        limit++;
      end
      $display("  %s after %0d stamp reads (request %0d, answer due %0d)",
               trial % 2 ? "core soft reset" : "abort", stamp_reads, stamp_req_valid,
               answer_valid);
      do_abort($urandom_range(12, 2), trial % 2 == 1);
      repeat ($urandom_range(3)) @(posedge clk);
      set_completion(30, 30, 0, 60, 0);
      push_config(RES_MIN + (trial + 1) % 3, $urandom_range(6), $urandom_range(3), '0,
                  (trial % 3 == 2) ? TIME_SRC_WILK : TIME_SRC_FINE);
      push_column(3, 0, 0);
      push_column(0, 0, 0);
      push_config(RES_MIN, $urandom_range(6), $urandom_range(3), '0, TIME_SRC_FINE);
      push_column(3, 0, 0);
      wait_drained();
    end
  endtask

  // Measure interpolator columns back to back
  task automatic test_interp_measure();
    int per_column[5];
    int bound[5];
    full_flow();
    set_port(0);
    invalid_percent = 20;
    $display("interpolator conversion time, default ramp counts (40, 40), every comparator at");
    $display("full scale, completion before the column, the drain losing every second turn");
    set_completion(100, 0, 0, 0, 0);
    for (int resolution = RES_MIN; resolution <= RES_MAX; resolution++) begin
      measure_columns(resolution, per_column[resolution-RES_MIN]);
      bound[resolution-RES_MIN] = 40 + 40 + (1 << resolution) + 2 + 2 * CHANNELS + 3;
    end
    $display("");
    $display("   R   cycles/column   bound   time/column");
    for (int resolution = RES_MIN; resolution <= RES_MAX; resolution++) begin
      int cycles;
      cycles = per_column[resolution-RES_MIN];
      $display("  %2d   %13d   %5d   %8.2f us", resolution, cycles, bound[resolution-RES_MIN],
               real'(cycles) * PERIOD / 1.0e6);
    end
    for (int resolution = RES_MIN; resolution <= RES_MAX; resolution++) begin
      $display("figure interp_cycles_R%0d: %0d", resolution, per_column[resolution-RES_MIN]);
      if (per_column[resolution-RES_MIN] > bound[resolution-RES_MIN]) begin
        $error("%0d cycles per column at %0d bits in interpolator mode, at most %0d allowed",
               per_column[resolution-RES_MIN], resolution, bound[resolution-RES_MIN]);
        errors++;
      end
    end
    $display("");
  endtask

  // The completion bit rises 200 cycles after the edge where each charge run ends, so the
  // bound grows by those cycles and by the three of the first stamp read
  task automatic test_interp_measure_wait();
    int cycles;
    int bound;
    full_flow();
    set_port(0);
    invalid_percent = 20;
    set_completion(0, 0, 199, 199, 0);
    $display("interpolator conversion time at 8 bits with completion 200 cycles after the run");
    measure_columns(RES_MIN, cycles);
    bound = 40 + 40 + (1 << RES_MIN) + 2 + 2 * CHANNELS + 3 + 200 + 3;
    $display("figure interp_cycles_R8_wait200: %0d", cycles);
    if (cycles > bound) begin
      $error("%0d cycles per column at 8 bits with completion 200 cycles late, at most %0d",
             cycles, bound);
      errors++;
    end
  endtask

  task automatic measure_columns(int resolution, output int cycles);
    push_config(resolution, 40, 40, '0, TIME_SRC_FINE);
    wait_drained();
    column_accept_cycle.delete();
    for (int index = 0; index < 4; index++) begin
      push_column(2, 0, 0);
    end
    wait_drained();
    if (column_accept_cycle[3] - column_accept_cycle[2]
        != column_accept_cycle[2] - column_accept_cycle[1]) begin
      $error("column period not steady at %0d bits in interpolator mode", resolution);
      errors++;
    end
    cycles = int'(column_accept_cycle[3] - column_accept_cycle[2]);
  endtask

  // ---------------------------------------------------------------------------
  // Gain selection tests

  // AUTO picks at the switch level: the high-gain codes just below, at and just above SWITCH at
  // every resolution, with SWITCH on the 8-bit step, on finer steps only and at the ends
  task automatic test_gain_switch();
    code_t levels[7];
    levels = '{12'h800, 12'h7F9, 12'h3C4, 12'h000, GAIN_SWITCH_RESET, 12'hFF8, 12'h00A};
    $display("AUTO pick at the switch level, resolutions 8 to 12");
    for (int level = 0; level < 7; level++) begin
      for (int resolution = RES_MIN; resolution <= RES_MAX; resolution++) begin
        chmask_t mask;
        mask = (level == 2) ? random_mask(20) : '0;
        config_mode = GAIN_MODE_AUTO;
        config_switch = levels[level];
        push_config(resolution, $urandom_range(6), $urandom_range(3), mask);
        if ($urandom_range(1) == 0) begin
          push_event();
        end
        push_switch_column();
        wait_outstanding(2);
      end
      $display("  switch %03h: %0d columns queued, %0d channels checked", levels[level],
               (level + 1) * 5, checked_channels);
    end
    wait_drained();
  endtask

  // Column of high-gain codes around SWITCH, with the timeout and stuck cases of each gain
  task automatic push_switch_column();
    int column;
    int step;
    int top;
    int below;
    int above;
    int codes  [$];
    int count;
    column = next_column;
    step = 1 << (RES_MAX - model_resolution);
    top = (1 << model_resolution) - 2;
    below = int'(model_switch) / step;
    above = (int'(model_switch) + step - 1) / step;
    for (int code = below - 1; code <= above + 1; code++) begin
      if (code >= 0 && code <= top) begin
        codes.push_back(code);
      end
    end
    count = codes.size();
    for (int channel = 0; channel < channel_count; channel++) begin
      set_exact(column, SAMPLE_LOW, channel, $urandom_range(top));
      set_exact(column, SAMPLE_TIME, channel, $urandom_range(top));
      case (channel % 16)
        10: begin
          set_sample(column, SAMPLE_CHARGE, channel, MODE_NEVER);
        end
        11: begin
          set_sample(column, SAMPLE_CHARGE, channel, MODE_NEVER);
          set_sample(column, SAMPLE_LOW, channel, MODE_NEVER);
        end
        12: set_sample(column, SAMPLE_CHARGE, channel, MODE_STUCK);
        13: begin
          set_exact(column, SAMPLE_CHARGE, channel, codes[0]);
          set_sample(column, SAMPLE_LOW, channel, MODE_STUCK);
        end
        14: begin
          set_exact(column, SAMPLE_CHARGE, channel, codes[count-1]);
          set_sample(column, SAMPLE_LOW, channel, MODE_NEVER);
        end
        default: set_exact(column, SAMPLE_CHARGE, channel, codes[channel%16%count]);
      endcase
    end
    queue_column();
  endtask

  // Timeouts and stuck comparators of each gain in every mode
  task automatic test_gain_flags();
    gain_mode_e modes[4];
    modes = '{GAIN_MODE_EXTERNAL, GAIN_MODE_AUTO, GAIN_MODE_HIGH, GAIN_MODE_LOW};
    $display("timeout and stuck comparators of each gain in every mode");
    for (int round = 0; round < 3; round++) begin
      for (int index = 0; index < 4; index++) begin
        config_mode   = modes[index];
        config_switch = (round == 0) ? GAIN_SWITCH_RESET : code_t'($urandom_range(4095));
        push_config(RES_MIN + (round * 4 + index) % 4, $urandom_range(6), $urandom_range(3),
                    (round == 2) ? random_mask(25) : '0);
        push_flag_column();
        push_column(0, 20, 20);
        wait_outstanding(3);
        $display("  %s at %0d bits, switch %03h: %0d channels checked", mode_name(config_mode),
                 model_resolution, model_switch, checked_channels);
      end
    end
    wait_drained();
  endtask

  task automatic push_flag_column();
    int column;
    int top;
    column = next_column;
    top = (1 << model_resolution) - 2;
    for (int channel = 0; channel < channel_count; channel++) begin
      set_exact(column, SAMPLE_CHARGE, channel, $urandom_range(top));
      set_exact(column, SAMPLE_LOW, channel, $urandom_range(top));
      set_exact(column, SAMPLE_TIME, channel, $urandom_range(top));
      case (channel % 7)
        1: set_sample(column, SAMPLE_CHARGE, channel, MODE_NEVER);
        2: set_sample(column, SAMPLE_LOW, channel, MODE_NEVER);
        3: begin
          set_sample(column, SAMPLE_CHARGE, channel, MODE_NEVER);
          set_sample(column, SAMPLE_LOW, channel, MODE_NEVER);
        end
        4: set_sample(column, SAMPLE_CHARGE, channel, MODE_STUCK);
        5: set_sample(column, SAMPLE_LOW, channel, MODE_STUCK);
        6: begin
          set_sample(column, SAMPLE_CHARGE, channel, MODE_STUCK);
          set_sample(column, SAMPLE_LOW, channel, MODE_STUCK);
        end
        default: ;
      endcase
      if (channel % 11 == 3) begin
        set_sample(column, SAMPLE_TIME, channel, MODE_NEVER);
      end else if (channel % 13 == 5) begin
        set_sample(column, SAMPLE_TIME, channel, MODE_STUCK);
      end
    end
    queue_column();
  endtask

  // Abort and core soft reset in dual runs, then i_rst_n in a dual charge run
  task automatic test_gain_abort(int trials);
    $display("abort and core soft reset in dual runs: %0d trials", trials);
    for (int trial = 0; trial < trials; trial++) begin
      int wait_cycles;
      int resolution;
      resolution = RES_MIN + trial % 5;
      config_mode = gain_mode_e'(1 + trial % 3);
      config_switch = code_t'($urandom_range(4095));
      push_config(resolution, $urandom_range(8), $urandom_range(4), '0);
      push_event();
      push_column(0, 5, 5);
      push_column(0, 5, 5);
      wait_cycles = $urandom_range(20 + (1 << resolution) * 3);
      repeat (wait_cycles) @(posedge clk);
      if (rd_dual && ramp_start) begin
        cover_gain_dual_abort++;
      end
      $display("  %s%s after %0d cycles at %0d bits (o_rd_dual %0d, o_rd_time %0d, ramp %0d)",
               mode_name(config_mode), trial % 2 ? ", core soft reset" : ", abort", wait_cycles,
               resolution, rd_dual, rd_time, ramp_start);
      do_abort($urandom_range(12, 2), trial % 2 == 1);
      repeat ($urandom_range(5)) @(posedge clk);
      config_mode = (trial % 3 == 0) ? GAIN_MODE_EXTERNAL : gain_mode_e'(1 + (trial + 1) % 3);
      push_config(RES_MIN + (trial + 2) % 5, $urandom_range(8), $urandom_range(4), '0);
      push_column(0, 0, 0);
      push_column(1, 0, 0);
      wait_drained();
    end

    $display("  reset by i_rst_n in a dual charge run");
    config_mode = GAIN_MODE_HIGH;
    push_config(10, 4, 2, '0);
    push_column(2, 0, 0);
    while (!(rd_dual && ramp_start)) begin
      @(posedge clk);
    end
    repeat ($urandom_range(200, 20)) @(posedge clk);
    do_hard_reset($urandom_range(8, 2));
    config_mode = GAIN_MODE_LOW;
    push_config(9, 2, 1, '0);
    push_column(0, 5, 5);
    wait_drained();
  endtask

  task automatic report_covers();
    $display("cover interp_columns: %0d", interp_columns);
    $display("cover interp_done_before_column: %0d", cover_done_before_column);
    $display("cover interp_done_during_charge: %0d", cover_done_during_charge);
    $display("cover interp_done_after_charge: %0d", cover_done_after_charge);
    $display("cover interp_done_long_after: %0d", cover_done_long_after);
    $display("cover interp_short_run_wait: %0d", cover_short_run_wait);
    $display("cover interp_read_during_charge: %0d", cover_read_during_charge);
    $display("cover interp_lost_turn: %0d", cover_lost_turn);
    $display("cover interp_stamp_sent: %0d", cover_stamp_sent);
    $display("cover interp_no_stamp: %0d", cover_no_stamp);
    $display("cover interp_stamp_without_hit: %0d", cover_stamp_without_hit);
    $display("cover interp_stamp_min: %0d", cover_stamp_min);
    $display("cover interp_stamp_max: %0d", cover_stamp_max);
    $display("cover interp_stamp_negative: %0d", cover_stamp_negative);
    $display("cover interp_switch_to_fine: %0d", cover_switch_to_fine);
    $display("cover interp_switch_to_wilk: %0d", cover_switch_to_wilk);
    $display("cover interp_abort_reads_in_flight: %0d", cover_abort_reads_in_flight);
    $display("cover interp_soft_reset_reads_in_flight: %0d", cover_soft_reset_reads_in_flight);
    for (int mode = 0; mode < 4; mode++) begin
      $display("cover gain_columns_%s: %0d", mode_name(mode), cover_gain_columns[mode]);
    end
    $display("cover gain_auto_low: %0d", cover_gain_auto_low);
    $display("cover gain_auto_high: %0d", cover_gain_auto_high);
    $display("cover gain_at_switch: %0d", cover_gain_at_switch);
    $display("cover gain_below_switch: %0d", cover_gain_below_switch);
    $display("cover gain_high_timeout_low: %0d", cover_gain_high_timeout_low);
    $display("cover gain_both_timeout: %0d", cover_gain_both_timeout);
    $display("cover gain_stuck_high: %0d", cover_gain_stuck_high);
    $display("cover gain_stuck_low: %0d", cover_gain_stuck_low);
    $display("cover gain_interp_dual: %0d", cover_gain_interp_dual);
    $display("cover gain_dual_abort: %0d", cover_gain_dual_abort);
    $display("cover gain_dual_idle: %0d", cover_gain_dual_idle);
  endtask

  // ---------------------------------------------------------------------------
  // Main

  initial begin
    bit measure;
    bit abort_test;
    string interp;
    string gain;
    string gain_test;
    errors = 0;
    checked_channels = 0;
    checked_entries = 0;
    cycle = 0;
    worst_error = 0.0;
    next_column = 0;
    outstanding_columns = 0;
    timeout_columns = 0;
    stuck_columns = 0;
    timeout_expected = 0;
    stuck_expected = 0;
    abort = 1'b0;
    rst_n = 1'b0;
    source_enable = 1'b1;
    ready_percent = 70;
    drain_percent = 80;
    room_percent = 60;
    valid_percent = 70;
    model_time_src = TIME_SRC_WILK;
    set_port(1);
    set_completion(30, 30, 0, 100, 0);
    invalid_percent = 30;
    fine_early_kind = 24;
    force_hits = 1'b0;
    no_stamp_seen = 0;
    no_stamp_expected = 0;
    interp_columns = 0;
    stamp_reads = 0;
    gain_low_seen = 0;
    gain_low_expected = 0;
    gain_choice = GAIN_CHOICE_FIXED;
    config_mode = GAIN_MODE_EXTERNAL;
    config_switch = GAIN_SWITCH_RESET;
    model_gain_mode = GAIN_MODE_EXTERNAL;
    model_switch = GAIN_SWITCH_RESET;
    for (int column = 0; column < column_slots; column++) begin
      column_busy[column] = 1'b0;
      done_cycle[column] = -1;
      for (int channel = 0; channel < channel_slots; channel++) begin
        stamp_table[column][channel] = '{valid: 1'b0, stamp: FINE_NO_STAMP};
      end
    end
    for (int column = 0; column < column_count; column++) begin
      for (int sample_index = 0; sample_index < SAMPLES; sample_index++) begin
        for (int channel = 0; channel < channel_count; channel++) begin
          stored_mode[column][sample_index][channel]  = MODE_NEVER;
          stored_value[column][sample_index][channel] = 0.0;
          stored_delay[column][sample_index][channel] = RANDOM_DELAY;
        end
      end
    end
    measure = $test$plusargs("measure");
    abort_test = $test$plusargs("abort");
    if (!$value$plusargs("interp=%s", interp)) begin
      interp = "";
    end
    if (!$value$plusargs("gain_test=%s", gain_test)) begin
      gain_test = "";
    end

    // Take the gain mode of every CONFIG entry from the run's choice
    if (!$value$plusargs("gain=%s", gain)) begin
      gain = "external";
    end
    case (gain)
      "external": config_mode = GAIN_MODE_EXTERNAL;
      "auto": config_mode = GAIN_MODE_AUTO;
      "high": config_mode = GAIN_MODE_HIGH;
      "low": config_mode = GAIN_MODE_LOW;
      "random": gain_choice = GAIN_CHOICE_RANDOM;
      "dual": gain_choice = GAIN_CHOICE_DUAL;
      default: begin
        $error("unknown gain choice %s", gain);
        errors++;
      end
    endcase
    $display("tb_wilk: %0d channels, %0d columns, gain %s%s%s", CHANNELS, COLUMNS, gain,
             (gain_test != "") ? ", gain test " : "", gain_test);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    if (interp != "") begin
      require_interpolator();
    end
    if (gain_test == "switch") begin
      test_gain_switch();
    end else if (gain_test == "flags") begin
      test_gain_flags();
    end else if (gain_test == "abort") begin
      test_gain_abort(10);
    end else if (gain_test != "") begin
      $error("unknown gain test %s", gain_test);
      errors++;
    end else if (interp == "random") begin
      test_interp_random(60);
      test_special();
    end else if (interp == "dr44") begin
      test_interp_dr44(48);
    end else if (interp == "switch") begin
      test_interp_switch(50);
    end else if (interp == "abort") begin
      test_interp_abort(10);
    end else if (interp == "measure") begin
      test_interp_measure();
    end else if (interp == "measure_wait") begin
      test_interp_measure_wait();
    end else if (interp != "") begin
      $error("unknown interpolator test %s", interp);
      errors++;
    end else if (measure) begin
      test_measure();
    end else if (abort_test) begin
      test_abort();
      test_special();
    end else begin
      test_special();
      test_random(36);
    end

    $display("checked %0d entries, %0d channel words, worst code error %0.3f LSB", checked_entries,
             checked_channels, worst_error);
    $display("ramp range changed %0d times, each in ramp reset", ramp_range_changes);
    $display("fault counts: %0d columns with a timeout, %0d with a stuck comparator",
             timeout_columns, stuck_columns);
    $display("interpolator mode: %0d columns, %0d stamp reads, %0d no-stamp counts",
             interp_columns, stamp_reads, no_stamp_seen);
    $display("gain selection: %0d low-gain counts", gain_low_seen);
    report_covers();
    if (errors == 0 && checked_entries > 0) begin
      $display("PASS: tb_wilk");
    end else begin
      $display("FAIL: tb_wilk, %0d errors", errors);
      $error("tb_wilk failed");
    end
    $finish;
  end

endmodule
