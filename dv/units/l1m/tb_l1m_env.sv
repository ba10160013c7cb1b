// Column manager and accept matching testbench

`timescale 1ns / 1ps

module tb_l1m_env
  import gr_pkg::*;
  import colmgr_model_pkg::*;
  import l1m_model_pkg::*;
#(
    parameter build_e BUILD = BUILD_CONT,
    parameter int CHANNELS = CONT_CHANNELS,
    parameter int COLUMNS = CONT_COLUMNS
);

  localparam real HALF = 12.5;
  localparam int WATCHDOG_NS = 100_000_000;
  localparam int JUMP_SPAN = 256;
  localparam int JUMP_GAP = 260;
  localparam int STEER_EVERY = 4;
  localparam int STEER_MARGIN = 20;

  // Knobs, set per run
  string test_name;
  int cycles;
  int accept_pct;
  int hit_pct;
  int veto_pct;
  int ready_pct;
  int stall_pm;
  int stall_lo;
  int stall_hi;
  int return_lo;
  int return_hi;
  int resync_pct;
  int bc0_pct;
  int ecr_pct;
  int cmd_error_pct;
  int run_toggle_pct;
  int load_delay_max;
  int sreset_gap;
  int latency_choices[$];
  int window_choices[$];
  int depth_choices[$];
  int high_water_choices[$];
  int offset_choices[$];
  bit train_mode;
  int acq_lo;
  int acq_hi;
  int empty_pct;
  int hit_every;
  int accept_gap_lo;
  int accept_gap_hi;
  bit error_at_sreset;
  int again_pct;

  // Clock, reset and the handshake levels
  bit clk;
  bit hard_rst_n;
  bit rst_n;
  bit quiesce;
  bit free_core_cols;
  bit sreset_done;

  // Decision-cycle inputs, as the command decoder presents them
  ts_t ts;
  bcid_t bcid;
  wrap_t wrap;
  fcmd_dec_t dec;
  evnum_t evnum;
  bit running;
  bit boundary;
  bit jump_valid;
  ts_t jump_ts;
  bcid_t jump_prev_bcid;
  bit cmd_error;

  // Hits
  chmask_t hit;
  chmask_t gain;
  bit hit_any;
  bit noise_veto;

  // Shadows and the snapshot
  logic [7:0] latency;
  logic [1:0] window;
  ncol_t depth;
  logic [4:0] aq_high_water;
  bit cfg_load;
  core_cfg_t core_cfg;

  // Train sequencer outputs
  bit conv_start;
  bit train_sat;

  // Crossings
  bit s_ready;
  logic s_valid;
  stream_t s_data;
  bit ret_valid;
  logic ret_ready;
  ret_t ret_data;

  // Between the two units
  colmask_t release_mask;
  logic sent_valid;
  col_t sent_col;
  logic commit_valid;
  col_t commit_col;
  logic blind_hit;
  col_t rd_col;
  bcid_t rd_bcid;
  wrap_t rd_wrap;
  chmask_t rd_hit;
  chmask_t rd_gain;

  // Other outputs
  logic col_sel_en;
  col_t col_sel;
  colmask_t col_erase;
  logic chip_sat;
  logic cnt_blind;
  logic cnt_dropped;
  logic cnt_veto;
  logic event_end;
  ncol_t free_count;
  logic aq_busy;
  logic cnt_overflow;
  logic [4:0] aq_level;

  gr_colmgr #(
      .BUILD   (BUILD),
      .CHANNELS(CHANNELS),
      .COLUMNS (COLUMNS)
  ) u_colmgr (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_hit           (hit),
      .i_gain          (gain),
      .i_hit_any       (hit_any),
      .i_noise_veto    (noise_veto),
      .i_ts            (ts),
      .i_bcid          (bcid),
      .i_wrap          (wrap),
      .i_running       (running),
      .i_depth         (depth),
      .i_release       (release_mask),
      .i_sent_valid    (sent_valid),
      .i_sent_col      (sent_col),
      .i_ret_valid     (ret_valid),
      .o_ret_ready     (ret_ready),
      .i_ret_data      (ret_data),
      .i_quiesce       (quiesce),
      .i_free_core_cols(free_core_cols),
      .i_rd_col        (rd_col),
      .o_rd_bcid       (rd_bcid),
      .o_rd_wrap       (rd_wrap),
      .o_rd_hit        (rd_hit),
      .o_rd_gain       (rd_gain),
      .o_col_sel_en    (col_sel_en),
      .o_col_sel       (col_sel),
      .o_col_erase     (col_erase),
      .o_chip_sat      (chip_sat),
      .o_commit_valid  (commit_valid),
      .o_commit_col    (commit_col),
      .o_blind_hit     (blind_hit),
      .o_cnt_blind     (cnt_blind),
      .o_cnt_dropped   (cnt_dropped),
      .o_cnt_veto      (cnt_veto),
      .o_event_end     (event_end),
      .o_free_count    (free_count),
      .o_fmsg_valid    (),
      .o_fmsg          (),
      .i_fmsg_ready    (1'b1),
      .i_fmsg_stop     (1'b0)
  );

  gr_l1m #(
      .BUILD   (BUILD),
      .CHANNELS(CHANNELS),
      .COLUMNS (COLUMNS)
  ) u_l1m (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_hard_rst_n    (hard_rst_n),
      .i_ts            (ts),
      .i_bcid          (bcid),
      .i_dec           (dec),
      .i_evnum         (evnum),
      .i_running       (running),
      .i_boundary      (boundary),
      .i_jump_valid    (jump_valid),
      .i_jump_ts       (jump_ts),
      .i_jump_prev_bcid(jump_prev_bcid),
      .i_cmd_error     (cmd_error),
      .i_commit_valid  (commit_valid),
      .i_commit_col    (commit_col),
      .i_blind_hit     (blind_hit),
      .o_rd_col        (rd_col),
      .i_rd_bcid       (rd_bcid),
      .i_rd_wrap       (rd_wrap),
      .i_rd_hit        (rd_hit),
      .i_rd_gain       (rd_gain),
      .i_latency       (latency),
      .i_window        (window),
      .i_aq_high_water (aq_high_water),
      .i_cfg_load      (cfg_load),
      .i_core_cfg      (core_cfg),
      .i_quiesce       (quiesce),
      .i_sreset_done   (sreset_done),
      .i_conv_start    (conv_start),
      .i_train_sat     (train_sat),
      .i_map_lost      (1'b0),
      .o_s_valid       (s_valid),
      .i_s_ready       (s_ready),
      .o_s_data        (s_data),
      .o_release       (release_mask),
      .o_sent_valid    (sent_valid),
      .o_sent_col      (sent_col),
      .o_aq_busy       (aq_busy),
      .o_cnt_overflow  (cnt_overflow),
      .o_aq_level      (aq_level)
  );

  colmgr_model cm;
  l1m_model model;
  bit veto_sample;
  bit checking;
  int errors;
  int cycle;

  // Levels taken over at the next drive
  bit hard_rst_n_set;
  bit rst_n_set;
  bit error_set;
  bit quiesce_set;
  bit free_core_set;
  bit done_set;
  bit first_set;

  // Command decoder state
  evnum_t event_counter;
  int last_jump_cycle;
  bit last_jump_resync;
  bit running_prev;
  int load_at;
  bcid_t bc0_offset;
  int stall_left;
  int accept_wait;

  // Stream position seen at the crossing, and the soft-reset schedule
  int columns_left;
  bit in_unknown;
  int n_sreset_due;
  int steer_slot;
  int steer_until;
  bit steer_records;

  // Core: columns in conversion and the return FIFO
  typedef struct {
    int col;
    int due;
  } conversion_t;
  conversion_t converting[$];
  ret_t returns[$];

  // Coverage
  int n_events;
  int n_empty;
  int n_columns;
  int n_multi;
  int n_overlap;
  int n_data_lost;
  int n_overflow;
  int n_unknown;
  int n_change;
  int n_change_flag;
  int n_kept;
  int n_kept_taken;
  int n_sr_skip;
  int n_flag_moved;
  int n_train_lost;
  int n_train_head_drop;
  int n_flag_cleared;
  int n_flag_record;
  int n_deferred;
  int n_replace;
  int n_resend;
  int n_drop;
  int n_soft_flag;
  int n_stall;
  int n_bcid_wrap;
  int n_jump_inside;
  int n_resync_inside;
  int n_ts_wrap;
  int n_blind;
  int n_veto_new_hit;
  int n_first_accept;
  int n_sreset_core;
  int n_sreset_bunch;
  int n_hard_reset;
  int n_depth_change;
  int n_cmd_error;
  int n_error_before;
  int n_error_inside;
  int n_error_kept;
  bit error_held;
  int n_store_behind;
  int n_busy;
  int last_accept_ts;
  bit last_accept_valid;
  int n_trains;
  int n_train_events;
  int n_train_empty;
  int n_train_full;
  int n_train_wrap;
  int n_train_sat;
  int n_train_drop;
  int n_ignored_accepts;

  // Train sequencer: acquisition, settling, conversion start, streaming, gap
  typedef enum int {
    TRAIN_ACQUIRE,
    TRAIN_SETTLE,
    TRAIN_STREAM,
    TRAIN_GAP
  } train_step_e;
  train_step_e train_step;
  int train_left;
  bit train_empty;
  bit sat_seen;
  bit train_go;
  evnum_t train_number;
  wrap_t event_wraps[$];

  always #(HALF) clk = ~clk;

  always @(negedge clk) veto_sample <= rst_n ? noise_veto : 1'b0;

  // Change the veto after its sample, so that only the falling-edge value counts
  always @(negedge clk) begin
    #1;
    noise_veto = $urandom_range(1);
  end

  function automatic bit chance(int pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic int pick(int choices[$]);
    return choices[$urandom_range(choices.size()-1)];
  endfunction

  function automatic chmask_t random_channels();
    chmask_t mask = '0;
    int count = $urandom_range(3, 1);
    for (int i = 0; i < count; i++) mask[$urandom_range(CHANNELS-1)] = 1'b1;
    return mask;
  endfunction

  function automatic core_cfg_t random_cfg();
    core_cfg_t cfg;
    cfg = {$urandom, $urandom, $urandom, $urandom};
    return cfg;
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("  ERROR cycle %0d: %s", cycle, what);
  endtask

  // Step the train phases as the command decoder runs them
  task automatic drive_train();
    conv_start = 0;
    case (train_step)
      TRAIN_ACQUIRE: begin
        if (chip_sat) sat_seen = 1;
        train_left--;
        if (train_left <= 0) begin
          running = 0;
          train_step = TRAIN_SETTLE;
          train_left = $urandom_range(8, 3);
        end
      end
      TRAIN_SETTLE: begin
        train_left--;
        if (train_left <= 0) begin
          conv_start = 1;
          train_sat = sat_seen;
          train_step = TRAIN_STREAM;
          n_trains++;
        end
      end
      TRAIN_STREAM: begin
        if (model.queue.size() == 0 && converting.size() == 0 && returns.size() == 0) begin
          train_step = TRAIN_GAP;
          train_left = $urandom_range(10, 2);
        end
      end
      default: begin
        train_left--;
        if (train_left <= 0) begin
          train_step = TRAIN_ACQUIRE;
          train_left = $urandom_range(acq_hi, acq_lo);
          train_empty = chance(empty_pct);
          sat_seen = 0;
          running = 1;
          {wrap, bcid} = '0;
        end
      end
    endcase
  endtask

  // Present the command decoder outputs of the next bunch
  task automatic drive_commands();
    bit jump;
    bcid_t previous = bcid;

    dec = '0;
    cmd_error = 0;
    if (error_set) cmd_error = 1;
    else if (first_set && running) dec.accept = 1;
    else if (accept_gap_hi != 0) begin
      if (accept_wait > 0) accept_wait--;
      else begin
        dec.accept = 1;
        accept_wait = $urandom_range(accept_gap_hi, accept_gap_lo) - 1;
      end
    end else if (chance(accept_pct)) dec.accept = 1;
    jump = 0;
    if (!cmd_error && cycle - last_jump_cycle > JUMP_GAP) begin
      if (!dec.accept && chance(resync_pct)) dec.resync = 1;
      else if (chance(bc0_pct)) dec.bc0 = 1;
      jump = dec.resync || dec.bc0;
    end
    if (dec == '0 && !cmd_error && chance(ecr_pct)) dec.ecr = 1;
    if (dec == '0 && chance(cmd_error_pct)) cmd_error = 1;

    ts = ts + 1'b1;
    if (train_mode) begin
      {wrap, bcid} = {wrap, bcid} + 1'b1;
      jump = 0;
    end else begin
      bcid = jump ? bc0_offset : bcid + 1'b1;
    end
    if (jump) begin
      last_jump_cycle = cycle;
      last_jump_resync = dec.resync;
      jump_valid = 1;
      jump_ts = ts;
      jump_prev_bcid = previous + 1'b1;
      bc0_offset = bcid_t'(pick(offset_choices));
    end else if (ts_t'(ts - jump_ts) == ts_t'(JUMP_SPAN)) begin
      jump_valid = 0;
    end

    if (train_mode && train_go) drive_train();
    else if (chance(run_toggle_pct)) running = !running;
    if ($isunknown({ts, bcid, event_counter, jump_ts, jump_prev_bcid}))
      fail("decoder state unknown");

    // Number the accept, then step the counter. A train is numbered by its conversion.
    if (train_mode) begin
      evnum = train_number;
      if (conv_start) train_number = train_number + 1'b1;
      boundary = running && !running_prev;
    end else begin
      evnum = event_counter;
      if (dec.ecr) event_counter = '0;
      else if (dec.accept && running) event_counter = event_counter + 1'b1;
      boundary = dec.resync || (running && !running_prev);
    end
    running_prev = running;
  endtask

  // Load the shadows at a boundary, sometimes a few bunches late
  task automatic drive_load();
    cfg_load = 0;
    if (boundary && load_at < 0)
      load_at = cycle + 1 + (chance(50) ? 0 : $urandom_range(load_delay_max));
    if (load_at >= 0 && cycle >= load_at) begin
      load_at  = -1;
      cfg_load = 1;
      latency  = 8'(pick(latency_choices));
      window   = 2'(pick(window_choices));
      if (depth != ncol_t'(pick(depth_choices))) n_depth_change++;
      depth = ncol_t'(pick(depth_choices));
      aq_high_water = 5'(pick(high_water_choices));
      core_cfg = random_cfg();
    end
  endtask

  // Drive the stream backpressure and the core returns
  task automatic drive_core();
    if (stall_left > 0) stall_left--;
    else if ($urandom_range(999) < stall_pm) stall_left = $urandom_range(stall_hi, stall_lo);
    s_ready = (stall_left == 0) && chance(ready_pct);

    for (int i = 0; i < converting.size(); i++) begin
      if (converting[i].due <= cycle) begin
        returns.push_back('{kind: RET_COLUMN, col: col_t'(converting[i].col)});
        converting.delete(i);
        break;
      end
    end
    ret_valid = returns.size() != 0;
    ret_data  = ret_valid ? returns[0] : '{kind: RET_COLUMN, col: '0};
  endtask

  // Drive everything for the next bunch
  task automatic drive();
    hard_rst_n = hard_rst_n_set;
    rst_n = rst_n_set;
    quiesce = quiesce_set;
    free_core_cols = free_core_set;
    sreset_done = done_set;
    drive_commands();
    drive_load();
    if (train_mode && (train_empty || !running)) hit = '0;
    else if (train_mode && hit_every != 0) hit = (int'(bcid) % hit_every == 17) ? random_channels() : '0;
    else if (first_set || chance(hit_pct)) hit = random_channels();
    else hit = '0;
    gain = {$urandom, $urandom};
    hit_any = hit != '0;
    noise_veto = chance(veto_pct);
    drive_core();
  endtask

  // Compare both units with the models and advance them over the edge
  task automatic check_and_step();
    l1m_in_t in;
    colmgr_in_t cin;

    model.bcid_of_ts[ts] = bcid;
    if (!rst_n) begin
      cm.reset();
      model.hold(latency, window, !hard_rst_n, cmd_error);
      return;
    end

    // Registered outputs
    if (col_sel_en !== cm.sel_en)
      fail($sformatf("o_col_sel_en %b, expected %b", col_sel_en, cm.sel_en));
    if (cm.sel_en && col_sel !== col_t'(cm.sel))
      fail($sformatf("o_col_sel %0d, expected %0d", col_sel, cm.sel));
    if (col_erase !== cm.erase) fail($sformatf("o_col_erase %h, expected %h", col_erase, cm.erase));
    if (chip_sat !== cm.chip_sat) fail("o_chip_sat differs");
    if (cnt_blind !== cm.cnt_blind) fail("o_cnt_blind differs");
    if (cnt_dropped !== cm.cnt_dropped) fail("o_cnt_dropped differs");
    if (cnt_veto !== cm.cnt_veto) fail("o_cnt_veto differs");
    if (aq_level !== 5'(model.level()))
      fail($sformatf("o_aq_level %0d, expected %0d", aq_level, model.level()));
    if (aq_busy !== (model.level() >= aq_high_water)) fail("o_aq_busy differs");
    if (cnt_overflow !== model.cnt_overflow) fail("o_cnt_overflow differs");

    // Decision of the waiting column
    cm.decide(hit_any, veto_sample, depth);
    if (commit_valid !== cm.commit_valid)
      fail($sformatf("o_commit_valid %b, expected %b", commit_valid, cm.commit_valid));
    if (cm.commit_valid && commit_col !== col_t'(cm.commit_col)) fail("o_commit_col differs");
    if (blind_hit !== cm.blind_hit)
      fail($sformatf("o_blind_hit %b, expected %b", blind_hit, cm.blind_hit));

    // Matching and the stream
    in.ts = ts;
    in.bcid = bcid;
    in.dec = dec;
    in.evnum = evnum;
    in.running = running;
    in.cmd_error = cmd_error;
    in.commit_valid = cm.commit_valid;
    in.commit_col = cm.commit_col;
    in.blind_hit = cm.blind_hit;
    in.latency = latency;
    in.window = window;
    in.aq_high_water = aq_high_water;
    in.boundary = boundary;
    in.cfg_load = cfg_load;
    in.core_cfg = core_cfg;
    in.quiesce = quiesce;
    in.sreset_done = sreset_done;
    in.s_ready = s_ready;
    in.conv_start = conv_start;
    in.train_sat = train_sat;
    model.cycle(in, cm);
    if (release_mask !== model.release_mask)
      fail($sformatf("o_release %h, expected %h", release_mask, model.release_mask));
    if (s_valid !== model.s_valid)
      fail($sformatf("o_s_valid %b, expected %b", s_valid, model.s_valid));
    else if (s_valid && s_data !== model.s_data)
      fail($sformatf("o_s_data %h, expected %h", s_data, model.s_data));
    if (sent_valid !== model.sent_valid) fail("o_sent_valid differs");
    else if (sent_valid && sent_col !== col_t'(model.sent_col)) fail("o_sent_col differs");
    cover_cycle();

    // Column manager over the edge
    cin.hit = hit;
    cin.gain = gain;
    cin.hit_any = hit_any;
    cin.veto = veto_sample;
    cin.bcid = bcid;
    cin.wrap = wrap;
    cin.running = running;
    cin.depth = depth;
    cin.release_mask = model.release_mask;
    cin.sent_valid = model.sent_valid;
    cin.sent_col = model.sent_col;
    cin.ret_valid = ret_valid && ret_ready;
    cin.ret_data = ret_data;
    cin.quiesce = quiesce;
    cin.free_core_cols = free_core_cols;
    cm.step(cin);
  endtask

  // Take what the core received, and the return FIFO's pop
  task automatic core_edge();
    if (ret_valid && ret_ready) void'(returns.pop_front());
    track_stream();
    if (rst_n && s_valid && s_ready && s_data.tag == ENT_COLUMN) begin
      ent_column_t column = s_data.payload;
      converting.push_back('{col: int'(column.col),
                           due: cycle + $urandom_range(return_hi, return_lo)});
    end
  endtask

  // Follow the stream: columns still owed to the last EVENT, or a run of unknown records
  task automatic track_stream();
    if (!rst_n || quiesce) begin
      columns_left = 0;
      in_unknown = 0;
    end else if (s_valid && s_ready && s_data.tag == ENT_EVENT) begin
      ent_event_t e = s_data.payload;
      columns_left = int'(e.ncol);
      in_unknown = e.flags.overflow && e.flags.bcid_unknown;
    end else if (s_valid && s_ready) begin
      if (s_data.tag == ENT_COLUMN && columns_left > 0) columns_left--;
      in_unknown = 0;
    end
  endtask

  // Tell whether a held soft reset has reached its window
  function automatic bit steer_ready();
    bit window_open = steer_records ? in_unknown : columns_left > 0;
    return window_open || cycle >= steer_until;
  endfunction

  // Count the cases the run reaches
  task automatic cover_cycle();
    if (cm.blind_hit) n_blind++;
    if (cm.waiting() >= 0 && veto_sample && hit_any) n_veto_new_hit++;
    if (model.ev_overflow) n_overflow++;
    if (model.ev_unknown) n_unknown++;
    if (model.ev_store_behind) n_store_behind++;
    if (model.ev_taken && error_held) begin
      n_error_kept++;
      error_held = 0;
    end
    if (model.ev_change) n_change++;
    if (model.ev_kept) n_kept++;
    if (model.ev_kept && model.ev_taken_cols != 0) n_kept_taken++;
    if (model.ev_sr_skip) n_sr_skip++;
    if (model.ev_flag_moved) n_flag_moved++;
    if (model.ev_flag_cleared) n_flag_cleared++;
    if (model.ev_flag_record) n_flag_record++;
    if (model.ev_deferred) n_deferred++;
    if (model.ev_replace) n_replace++;
    if (model.ev_resend) n_resend++;
    if (model.ev_drop) n_drop++;
    if (model.ev_data_lost) n_data_lost++;
    if (cmd_error) n_cmd_error++;
    if (aq_busy) n_busy++;
    if (s_valid && !s_ready) n_stall++;
    if (model.ev_taken) begin
      int lat = (latency == 0) ? 1 : int'(latency);
      int target = (int'(ts) - lat) & (TS_COUNT - 1);
      if (first_set) n_first_accept++;
      if (model.ev_taken_cols > 1) n_multi++;
      if (last_accept_valid && ((int'(ts) - last_accept_ts) & (TS_COUNT - 1)) <= int'(window))
        n_overlap++;
      if (jump_valid && ts_t'(ts - jump_ts) < ts_t'(lat)) begin
        n_jump_inside++;
        if (last_jump_resync) n_resync_inside++;
      end else if (model.bcid_of_ts[target] > bcid) begin
        n_bcid_wrap++;
      end
      if (target + int'(window) >= TS_COUNT || target < int'(window)) n_ts_wrap++;
      last_accept_ts = ts;
      last_accept_valid = 1;
    end
    if (s_valid && s_ready && s_data.tag == ENT_EVENT) begin
      ent_event_t e = s_data.payload;
      n_events++;
      if (e.ncol == '0) n_empty++;
      if (e.flags.config_change) n_change_flag++;
      if (e.flags.soft_reset) n_soft_flag++;
    end
    if (s_valid && s_ready && s_data.tag == ENT_COLUMN) n_columns++;
    if (train_mode) cover_train();
  endtask

  // Count the train cases
  task automatic cover_train();
    if (dec.accept && running) n_ignored_accepts++;
    if (model.ev_drop) n_train_drop++;
    if (model.ev_train_lost) n_train_lost++;
    if (model.ev_train_head_drop) n_train_head_drop++;
    if (s_valid && s_ready && s_data.tag == ENT_EVENT) begin
      ent_event_t e = s_data.payload;
      n_train_events++;
      event_wraps.delete();
      if (e.ncol == '0) n_train_empty++;
      if (e.ncol == ncol_t'(COLUMNS)) n_train_full++;
      if (e.flags.data_lost) n_train_sat++;
    end
    if (s_valid && s_ready && s_data.tag == ENT_COLUMN) begin
      ent_column_t c = s_data.payload;
      event_wraps.push_back(c.wrap);
      if (c.last && event_wraps.size() > 1 && event_wraps[0] != c.wrap) n_train_wrap++;
    end
  endtask

  // One bunch: drive after the edge, check before the next
  task automatic bunch();
    @(posedge clk);
    #1;
    drive();
    #(2 * HALF - 2);
    cycle++;
    if (checking) check_and_step();
    else model.bcid_of_ts[ts] = bcid;
    core_edge();
    if (!rst_n) checking = 1;
  endtask

  // Drop the core's work when the crossings are cleared
  task automatic clear_core();
    converting.delete();
    returns.delete();
  endtask

  // Run a soft-reset handshake as the crossing unit does. A dropped command
  // can come just before it or while the unit is held in reset.
  task automatic soft_reset(bit bunch_target);
    if (bunch_target) n_sreset_bunch++;
    else n_sreset_core++;
    if (error_at_sreset && chance(60)) begin
      if (bunch_target) n_error_before++;
      error_set = 1;
      bunch();
      error_set = 0;
    end
    quiesce_set = 1;
    repeat ($urandom_range(6, 2)) bunch();
    free_core_set = 1;
    if (bunch_target) rst_n_set = 0;
    bunch();
    clear_core();
    free_core_set = 0;
    repeat ($urandom_range(5, 2)) begin
      error_set = error_at_sreset && chance(30);
      if (error_set && bunch_target) n_error_inside++;
      bunch();
    end
    error_set = 0;
    clear_core();
    error_held = bunch_target && model.cmd_error;
    quiesce_set = 0;
    rst_n_set = 1;
    done_set = 1;
    first_set = 1;
    bunch();
    done_set  = 0;
    first_set = 0;
  endtask

  task automatic hard_reset();
    n_hard_reset++;
    hard_rst_n_set = 0;
    rst_n_set = 0;
    repeat ($urandom_range(6, 4)) bunch();
    clear_core();
    hard_rst_n_set = 1;
    rst_n_set = 1;
    first_set = 1;
    bunch();
    first_set = 0;
  endtask

  // Set the knobs of a run
  task automatic configure();
    if (!$value$plusargs("test=%s", test_name)) test_name = "lat128";
    cycles = 30000;
    accept_pct = 3;
    hit_pct = 15;
    veto_pct = 3;
    ready_pct = 80;
    stall_pm = 0;
    stall_lo = 50;
    stall_hi = 200;
    return_lo = 5;
    return_hi = 60;
    resync_pct = 0;
    bc0_pct = 0;
    ecr_pct = 0;
    cmd_error_pct = 0;
    run_toggle_pct = 0;
    load_delay_max = 0;
    sreset_gap = 0;
    latency_choices = '{128};
    window_choices = '{0, 1, 2, 3};
    depth_choices = '{COLUMNS};
    high_water_choices = '{12};
    offset_choices = '{0};
    train_mode = BUILD == BUILD_TRAIN;
    acq_lo = 30;
    acq_hi = 150;
    empty_pct = 10;
    hit_every = 0;
    accept_gap_lo = 0;
    accept_gap_hi = 0;
    error_at_sreset = 0;
    again_pct = 0;
    case (test_name)
      "lat1": begin
        latency_choices = '{1};
        window_choices = '{0, 3};
        resync_pct = 1;
        accept_pct = 10;
        hit_pct = 30;
      end
      "lat128": begin
        resync_pct = 1;
        bc0_pct = 1;
        cmd_error_pct = 1;
      end
      "lat255": begin
        latency_choices = '{255};
        window_choices = '{3};
        resync_pct = 1;
        bc0_pct = 1;
        offset_choices = '{4000, 4090, 4095, 0, 100};
        accept_pct = 5;
      end
      "overlap": begin
        latency_choices = '{1, 7, 64, 200};
        window_choices = '{3};
        accept_pct = 35;
        hit_pct = 40;
        resync_pct = 1;
        ecr_pct = 1;
      end
      "overflow": begin
        accept_pct = 15;
        ready_pct = 90;
        stall_pm = 2;
        stall_lo = 200;
        stall_hi = 600;
        return_hi = 200;
        cmd_error_pct = 2;
        resync_pct = 1;
        high_water_choices = '{0, 8, 12, 15, 16};
      end
      "blind": begin
        depth_choices = '{4, 5};
        latency_choices = '{60, 128};
        hit_pct = 50;
        accept_pct = 5;
        resync_pct = 1;
      end
      "veto": begin
        veto_pct = 40;
        hit_pct = 70;
        accept_pct = 10;
        latency_choices = '{3, 20};
        resync_pct = 1;
      end
      "depth": begin
        depth_choices = '{0, 4, 9, COLUMNS - 1, COLUMNS, 63};
        hit_pct = 40;
        resync_pct = 2;
        load_delay_max = 3;
      end
      "config": begin
        latency_choices = '{1, 2, 50, 128, 255};
        depth_choices = '{4, COLUMNS};
        hit_pct = 40;
        resync_pct = 3;
        run_toggle_pct = 1;
        load_delay_max = 5;
        accept_pct = 8;
        ready_pct = 50;
        stall_pm = 5;
        stall_lo = 20;
        stall_hi = 300;
      end
      "kept_take": begin
        latency_choices = '{1, 2};
        window_choices = '{0};
        hit_pct = 60;
        accept_pct = 30;
        resync_pct = 10;
      end
      "sreset": begin
        sreset_gap = 400;
        accept_pct = 10;
        hit_pct = 30;
        latency_choices = '{4, 40, 128};
        resync_pct = 1;
        ready_pct = 60;
        return_hi = 100;
      end
      "overflow_drain": begin
        cycles = 6000;
        latency_choices = '{4};
        window_choices = '{0};
        accept_gap_lo = 4;
        accept_gap_hi = 20;
        hit_pct = 70;
        ready_pct = 12;
        stall_pm = 3;
        stall_lo = 20;
        stall_hi = 80;
      end
      "sreset_cmd_error": begin
        sreset_gap = 300;
        accept_pct = 5;
        hit_pct = 30;
        latency_choices = '{4, 40};
        cmd_error_pct = 1;
        error_at_sreset = 1;
        ready_pct = 70;
      end
      "sreset_overflow": begin
        sreset_gap = 500;
        again_pct = 1;
        accept_pct = 20;
        stall_pm = 4;
        stall_lo = 150;
        stall_hi = 500;
        cmd_error_pct = 2;
        return_hi = 150;
      end
      "mix": begin
        cycles = 60000;
        latency_choices = '{0, 1, 5, 128, 254, 255};
        depth_choices = '{4, 8, COLUMNS};
        accept_pct = 10;
        hit_pct = 25;
        veto_pct = 10;
        resync_pct = 1;
        bc0_pct = 1;
        ecr_pct = 1;
        cmd_error_pct = 1;
        run_toggle_pct = 1;
        load_delay_max = 4;
        stall_pm = 2;
        ready_pct = 70;
        sreset_gap = 3000;
        offset_choices = '{0, 4095, 3000};
        high_water_choices = '{4, 12};
      end
      "train_stream": begin
        hit_pct = 30;
        veto_pct = 10;
        accept_pct = 10;
        ready_pct = 60;
        stall_pm = 5;
        stall_lo = 5;
        stall_hi = 40;
        depth_choices = '{COLUMNS, 8};
      end
      "train_empty": begin
        empty_pct = 50;
        hit_pct = 5;
        acq_lo = 5;
        acq_hi = 40;
        accept_pct = 20;
      end
      "train_full": begin
        cycles = 17000;
        hit_every = 301;
        veto_pct = 0;
        empty_pct = 0;
        acq_lo = 5200;
        acq_hi = 5200;
      end
      "train_sreset": begin
        sreset_gap = 300;
        hit_pct = 40;
        ready_pct = 50;
        return_hi = 100;
        acq_lo = 20;
        acq_hi = 80;
      end
      default: begin
        $display("FAIL: unknown test %s", test_name);
        $fatal(1, "tb_l1m: unknown test");
      end
    endcase
    void'($value$plusargs("cycles=%d", cycles));
  endtask

  task automatic require(string what, int count);
    $display("  cover %s: %0d", what, count);
    if (count == 0) fail($sformatf("%s never reached", what));
  endtask

  initial begin
    configure();
    $display("tb_l1m: test %s, build %s, %0d channels, %0d columns", test_name,
             BUILD == BUILD_TRAIN ? "train" : "cont", CHANNELS, COLUMNS);
    cm = new(COLUMNS, CHANNELS, BUILD == BUILD_TRAIN);
    model = new(COLUMNS, train_mode);
    if (test_name.substr(0, 5) == "train_" && BUILD != BUILD_TRAIN) begin
      $display("FAIL: test %s needs the train build", test_name);
      $fatal(1, "tb_l1m: train test in the continuous build");
    end
    wrap = '0;
    train_step = TRAIN_GAP;
    train_left = 0;
    train_go = 0;
    latency = 8'(pick(latency_choices));
    window = 2'(pick(window_choices));
    depth = ncol_t'(pick(depth_choices));
    aq_high_water = 5'(pick(high_water_choices));
    core_cfg = random_cfg();
    bcid = bcid_t'($urandom_range(4095));
    bc0_offset = bcid_t'(pick(offset_choices));
    last_jump_cycle = -1000;
    event_counter = '0;
    train_number = '0;
    jump_ts = '0;
    jump_prev_bcid = '0;
    ts = '0;
    load_at = -1;

    // Fill the BCID history before the run starts
    hard_rst_n_set = 0;
    rst_n_set = 0;
    running = 0;
    repeat (600) bunch();
    running   = !train_mode;
    train_go  = 1;
    hard_rst_n_set = 1;
    rst_n_set = 1;
    first_set = 1;
    bunch();
    first_set = 0;

    // Hold every fourth soft reset until an EVENT entry is out and its COLUMN
    // entries are not, and, once overflow records beyond the FIFO have been
    // seen, hold another one for a core reset inside a run of them. A reset at
    // a random bunch can miss either window for a whole run.
    // Where asked, also run a core soft reset while a soft_reset flag is
    // queued, so that a second handshake can move it again, and one inside a
    // run of records beyond the FIFO, which are rare once the FIFO is reused.
    steer_until = -1;
    while (cycle < cycles) begin
      if (again_pct != 0 && steer_until < 0 && model.flag_queued && chance(again_pct)) begin
        soft_reset(1'b0);
      end else if (again_pct != 0 && steer_until < 0 && in_unknown && chance(again_pct * 10)) begin
        soft_reset(1'b0);
      end else if (steer_until >= 0 && steer_ready()) begin
        steer_until = -1;
        soft_reset(steer_records ? 1'b0 : 1'($urandom_range(1)));
      end else if (sreset_gap != 0 && cycle % sreset_gap == sreset_gap / 2) begin
        steer_slot = n_sreset_due % STEER_EVERY;
        n_sreset_due++;
        steer_records = steer_slot == STEER_EVERY / 2 && n_unknown != 0;
        if (steer_slot == 0 || steer_records) begin
          steer_until = cycle + sreset_gap / 2 - STEER_MARGIN;
          bunch();
        end else begin
          soft_reset($urandom_range(1));
        end
      end else if (sreset_gap != 0 && cycle % (sreset_gap * 5) == 7) hard_reset();
      else bunch();
      if (cycle % 10000 == 0)
        $display(
            "  cycle %0d: %0d events, %0d columns, %0d errors", cycle, n_events, n_columns, errors
        );
    end

    require("events", n_events);
    if (!train_mode || empty_pct != 0) require("empty records", n_empty);
    require("columns sent", n_columns);
    if (!train_mode) require("first accept after reset", n_first_accept);
    require("stream backpressure", n_stall);
    if (train_mode) begin
      require("trains", n_trains);
      require("train events", n_train_events);
      require("accepts ignored", n_ignored_accepts);
      case (test_name)
        "train_stream": begin
          require("saturated trains", n_train_sat);
          require("full trains", n_train_full);
        end
        "train_full": begin
          require("full trains", n_train_full);
          require("wrap change inside a train", n_train_wrap);
        end
        "train_sreset", "sreset", "sreset_overflow", "mix": begin
          require("soft_reset flags", n_soft_flag);
          require("train events cut", n_train_drop);
        end
        default: ;
      endcase
      if (test_name inside {"train_sreset", "sreset", "mix"})
        require("train starts lost in a handshake", n_train_lost);
      if (test_name inside {"sreset_overflow", "mix"})
        require("train events dropped before their EVENT entry", n_train_head_drop);
    end else case (test_name)
      "lat1":  require("several columns", n_multi);
      "lat128": begin
        require("several columns", n_multi);
        require("jump inside the latency", n_jump_inside);
        require("dropped commands", n_cmd_error);
      end
      "lat255": begin
        require("window across the BCID wrap", n_bcid_wrap);
        require("jump inside the latency", n_jump_inside);
        require("RESYNC inside the latency", n_resync_inside);
        require("window across the TS wrap", n_ts_wrap);
      end
      "overlap": begin
        require("overlapping windows", n_overlap);
        require("several columns", n_multi);
      end
      "overflow": begin
        require("overflow records", n_overflow);
        require("records beyond the FIFO", n_unknown);
        require("busy", n_busy);
      end
      "overflow_drain": begin
        require("overflow records", n_overflow);
        require("records beyond the FIFO", n_unknown);
        require("records stored while records beyond the FIFO wait", n_store_behind);
      end
      "sreset_cmd_error": begin
        require("bunch soft resets", n_sreset_bunch);
        require("dropped commands before a bunch soft reset", n_error_before);
        require("dropped commands inside a bunch soft reset", n_error_inside);
        require("cmd_error kept through a bunch soft reset", n_error_kept);
      end
      "blind": begin
        require("blind bunches", n_blind);
        require("data lost", n_data_lost);
      end
      "veto":  require("veto with a new hit", n_veto_new_hit);
      "depth": require("depth changes", n_depth_change);
      "config": begin
        require("latency or window changes", n_change);
        require("config_change flags", n_change_flag);
        require("CONFIG replaced", n_replace);
        require("column kept at a boundary", n_kept);
        require("deferred loads with a change", n_deferred);
      end
      "kept_take": begin
        require("column kept at a boundary", n_kept);
        require("kept column taken at the load", n_kept_taken);
      end
      "sreset": begin
        require("bunch soft resets", n_sreset_bunch);
        require("core soft resets", n_sreset_core);
        require("hard resets", n_hard_reset);
        require("soft_reset flags", n_soft_flag);
        require("flag moved to a later accept", n_flag_moved);
        require("CONFIG resent", n_resend);
        require("events cut", n_drop);
      end
      "sreset_overflow": begin
        require("records beyond the FIFO", n_unknown);
        require("soft_reset flags", n_soft_flag);
        require("soft_reset held past a record", n_sr_skip);
        require("flag moved to a later accept", n_flag_moved);
        require("queued flag moved again", n_flag_cleared);
        require("flag on a stored record", n_flag_record);
        require("events cut", n_drop);
      end
      default: ;
    endcase
    if (cm.protocol_errors != 0) fail("column protocol broken");

    if (errors == 0) begin
      $display("PASS: tb_l1m %s (%0d cycles, %0d events)", test_name, cycle, n_events);
      $finish;
    end else begin
      $display("FAIL: tb_l1m %s (%0d errors)", test_name, errors);
      $fatal(1, "tb_l1m: %0d errors", errors);
    end
  end

  initial begin
    #(WATCHDOG_NS);
    $display("FAIL: tb_l1m watchdog after %0d cycles", cycle);
    $fatal(1, "tb_l1m: watchdog");
  end

endmodule
