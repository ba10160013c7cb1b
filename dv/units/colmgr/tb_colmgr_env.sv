// Column manager testbench

`timescale 1ns / 1ps

module tb_colmgr_env
  import gr_pkg::*;
  import colmgr_model_pkg::*;
#(
    parameter build_e BUILD = BUILD_CONT,
    parameter int CHANNELS = CONT_CHANNELS,
    parameter int COLUMNS = CONT_COLUMNS
);

  localparam real HALF = 12.5;
  localparam int WATCHDOG_NS = 50_000_000;

  // Knobs, set per run
  string test_name;
  int cycles;
  int hit_pct;
  int veto_pct;
  int release_pct;
  int sent_pct;
  int return_pct;
  int event_end_pct;
  int depth_lo;
  int depth_hi;
  int depth_change_pct;
  int sreset_gap;
  int run_toggle_pct;
  int burst_pct;
  bit train_mode;
  int acq_lo;
  int acq_hi;

  // DUT ports
  bit clk;
  bit rst_n;
  chmask_t hit;
  chmask_t gain;
  bit hit_any;
  bit noise_veto;
  ts_t ts;
  bcid_t bcid;
  wrap_t wrap;
  bit running;
  ncol_t depth;
  colmask_t release_mask;
  bit sent_valid;
  col_t sent_col;
  bit ret_valid;
  logic ret_ready;
  ret_t ret_data;
  bit quiesce;
  bit free_core_cols;
  col_t rd_col;
  bcid_t rd_bcid;
  wrap_t rd_wrap;
  chmask_t rd_hit;
  chmask_t rd_gain;
  logic col_sel_en;
  col_t col_sel;
  colmask_t col_erase;
  logic chip_sat;
  logic commit_valid;
  col_t commit_col;
  logic blind_hit;
  logic cnt_blind;
  logic cnt_dropped;
  logic cnt_veto;
  logic event_end;
  ncol_t free_count;
  logic fmsg_valid;
  fine_msg_t fmsg;

  gr_colmgr #(
      .BUILD   (BUILD),
      .CHANNELS(CHANNELS),
      .COLUMNS (COLUMNS)
  ) u_dut (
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
      .o_fmsg_valid    (fmsg_valid),
      .o_fmsg          (fmsg),
      .i_fmsg_ready    (1'b1),
      .i_fmsg_stop     (1'b0)
  );

  colmgr_model model;
  bit veto_sample;
  bit checking;
  int errors;
  int cycle;
  bit stored[COL_MAX];

  // Control levels taken over at the next drive
  bit rst_n_set;
  bit quiesce_set;
  bit free_core_set;
  bit hit_set;

  // Coverage of the cases each run must reach
  int n_commit;
  int n_reject;
  int n_reselect;
  int n_veto_new_hit;
  int n_blind;
  int n_sat;
  int n_release;
  int n_return;
  int n_free_core;
  int n_depth_drop_held;
  int n_sreset;
  int n_first_cycle;
  int n_trains;
  int n_sat_mid;
  int n_sat_veto_hit;
  int n_full;
  int n_dropped;
  int n_dropped_low_depth;
  int n_blind_not_full;

  // Train sequencer: acquisition, then streaming of the held columns, then a gap
  typedef enum int {
    TRAIN_ACQUIRE,
    TRAIN_STREAM,
    TRAIN_GAP
  } train_step_e;
  train_step_e train_step;
  int train_left;
  bit sat_seen;

  always #(HALF) clk = ~clk;

  // Sample the veto on the falling edge as the specification defines it
  always @(negedge clk) veto_sample <= rst_n ? noise_veto : 1'b0;

  // Change the veto after its sample, so that only the falling-edge value counts
  always @(negedge clk) begin
    #1;
    noise_veto = $urandom_range(1);
  end

  function automatic bit chance(int pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic chmask_t random_channels();
    chmask_t mask = '0;
    int count = $urandom_range(3, 1);
    for (int i = 0; i < count; i++) mask[$urandom_range(CHANNELS-1)] = 1'b1;
    return mask;
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("  ERROR cycle %0d: %s", cycle, what);
  endtask

  // Compare the DUT with the model just before the edge
  task automatic check();
    if (ret_ready !== 1'b1) fail("o_ret_ready low");
    if (col_sel_en !== model.sel_en)
      fail($sformatf("o_col_sel_en %b, expected %b", col_sel_en, model.sel_en));
    if (model.sel_en && col_sel !== col_t'(model.sel))
      fail($sformatf("o_col_sel %0d, expected %0d", col_sel, model.sel));
    if (col_erase !== model.erase)
      fail($sformatf("o_col_erase %h, expected %h", col_erase, model.erase));
    if (chip_sat !== model.chip_sat)
      fail($sformatf("o_chip_sat %b, expected %b", chip_sat, model.chip_sat));
    if (cnt_blind !== model.cnt_blind) fail("o_cnt_blind differs");
    if (cnt_dropped !== model.cnt_dropped)
      fail($sformatf("o_cnt_dropped %b, expected %b", cnt_dropped, model.cnt_dropped));
    if (cnt_veto !== model.cnt_veto) fail("o_cnt_veto differs");
    if (event_end !== model.event_end) fail("o_event_end differs");
    if (!rst_n) return;
    if (free_count !== ncol_t'(model.count_free(depth)))
      fail($sformatf("o_free_count %0d, expected %0d", free_count, model.count_free(depth)));
    model.decide(hit_any, veto_sample, depth);
    if (commit_valid !== model.commit_valid)
      fail($sformatf("o_commit_valid %b, expected %b", commit_valid, model.commit_valid));
    if (model.commit_valid && commit_col !== col_t'(model.commit_col)) fail("o_commit_col differs");
    if (blind_hit !== model.blind_hit)
      fail($sformatf("o_blind_hit %b, expected %b", blind_hit, model.blind_hit));
    if (stored[rd_col]) begin
      if (rd_bcid !== model.bcid[rd_col]) fail("o_rd_bcid differs");
      if (rd_wrap !== model.wrap[rd_col]) fail("o_rd_wrap differs");
      if (rd_hit !== model.hit[rd_col]) fail("o_rd_hit differs");
      if (rd_gain !== model.gain[rd_col]) fail("o_rd_gain differs");
    end
  endtask

  // Count the cases reached by this edge
  task automatic cover_edge();
    int w = model.waiting();
    if (!rst_n) return;
    if (model.commit_valid) n_commit++;
    if (running && model.all_committed(depth)) n_full++;
    if (chip_sat && running && w >= 0 && veto_sample && hit_any) n_sat_veto_hit++;
    if (model.blind_hit && model.memory_full) begin
      n_dropped++;
      if (model.active_depth(depth) < COLUMNS) n_dropped_low_depth++;
    end
    if (BUILD == BUILD_TRAIN && model.blind_hit && !model.memory_full) n_blind_not_full++;
    if (train_mode && chip_sat && running && !sat_seen) begin
      sat_seen = 1;
      if (train_left > 1) n_sat_mid++;
    end
    if (w >= 0 && !model.commit_valid) n_reject++;
    if (w >= 0 && veto_sample && hit_any) n_veto_new_hit++;
    if (model.blind_hit) n_blind++;
    if (chip_sat) n_sat++;
    if (release_mask != '0) n_release++;
    if (ret_valid && ret_data.kind == RET_COLUMN) n_return++;
    if (free_core_cols) foreach (model.state[c]) if (model.state[c] == COL_CORE) n_free_core++;
    if (col_sel_en && col_erase[col_sel]) n_reselect++;
    for (int c = model.active_depth(depth); c < COLUMNS; c++)
      if (model.state[c] == COL_HELD) n_depth_drop_held++;
  endtask

  // Advance the model over the edge
  task automatic step_model();
    colmgr_in_t in;
    in.hit = hit;
    in.gain = gain;
    in.hit_any = hit_any;
    in.veto = veto_sample;
    in.bcid = bcid;
    in.wrap = wrap;
    in.running = running;
    in.depth = depth;
    in.release_mask = release_mask;
    in.sent_valid = sent_valid;
    in.sent_col = sent_col;
    in.ret_valid = ret_valid && ret_ready;
    in.ret_data = ret_data;
    in.quiesce = quiesce;
    in.free_core_cols = free_core_cols;
    if (!rst_n) begin
      // A column's contents are defined only from its commit on
      foreach (stored[c]) stored[c] = 1'b0;
      model.reset();
    end else begin
      if (model.commit_valid) stored[model.commit_col] = 1'b1;
      model.step(in);
    end
  endtask

  // Step the train sequencer, as the train phases drive the column manager
  task automatic drive_train(int busy_columns);
    case (train_step)
      TRAIN_ACQUIRE: begin
        train_left--;
        if (train_left <= 0) begin
          running = 0;
          train_step = TRAIN_STREAM;
          train_left = 3;
        end
      end
      TRAIN_STREAM: begin
        if (train_left > 0) train_left--;
        else if (busy_columns == 0) begin
          train_step = TRAIN_GAP;
          train_left = $urandom_range(6, 2);
        end
      end
      default: begin
        train_left--;
        if (train_left <= 0) begin
          n_trains++;
          train_step = TRAIN_ACQUIRE;
          train_left = $urandom_range(acq_hi, acq_lo);
          running = 1;
          sat_seen = 0;
          {wrap, bcid} = '0;
          depth = ncol_t'($urandom_range(depth_hi, depth_lo));
        end
      end
    endcase
  endtask

  // Drive the next bunch from the model state
  task automatic drive();
    int held [$];
    int core [$];
    int pick;
    bit streaming;

    rst_n = rst_n_set;
    quiesce = quiesce_set;
    free_core_cols = free_core_set;
    ts = ts + 1'b1;
    {wrap, bcid} = {wrap, bcid} + 1'b1;
    if (BUILD != BUILD_TRAIN) wrap = '0;
    if ($isunknown({wrap, bcid, ts})) fail("counter unknown");

    foreach (model.state[c]) begin
      if (model.state[c] == COL_HELD) held.push_back(c);
      if (model.state[c] == COL_CORE) core.push_back(c);
    end

    if (hit_set || chance(burst_pct)) hit = random_channels();
    else hit = chance(hit_pct) ? random_channels() : '0;
    gain = {$urandom, $urandom};
    hit_any = hit != '0;
    noise_veto = chance(veto_pct);
    if (train_mode) begin
      drive_train(held.size() + core.size());
    end else begin
      if (chance(run_toggle_pct)) running = !running;
      if (chance(depth_change_pct)) depth = ncol_t'($urandom_range(depth_hi, depth_lo));
    end

    // Hand held columns to the core, and in a train only after acquisition
    streaming = !train_mode || (train_step == TRAIN_STREAM && train_left == 0);
    release_mask = '0;
    sent_valid = 0;
    sent_col = '0;
    if (streaming && !quiesce && held.size() != 0 && chance(sent_pct)) begin
      pick = train_mode ? 0 : $urandom_range(held.size() - 1);
      sent_valid = 1;
      sent_col = col_t'(held[pick]);
      held.delete(pick);
    end
    if (!train_mode) foreach (held[i]) if (chance(release_pct)) release_mask[held[i]] = 1'b1;

    ret_valid = 0;
    ret_data  = '{kind: RET_COLUMN, col: '0};
    if (core.size() != 0 && chance(return_pct)) begin
      ret_valid = 1;
      ret_data.col = col_t'(core[$urandom_range(core.size()-1)]);
    end else if (train_mode ? (train_step == TRAIN_GAP && train_left == 1) : chance(event_end_pct)) begin
      ret_valid = 1;
      ret_data  = '{kind: RET_EVENT_END, col: '0};
    end

    rd_col = col_t'($urandom_range(COLUMNS - 1));
  endtask

  // One bunch: drive after the edge, check before the next
  task automatic bunch();
    @(posedge clk);
    #1;
    drive();
    #(2 * HALF - 2);
    cycle++;
    if (checking) begin
      check();
      cover_edge();
    end
    step_model();
    if (!rst_n) checking = 1;
  endtask

  // Run a soft-reset handshake as the crossing unit does
  task automatic soft_reset(bit bunch_target);
    int request = $urandom_range(6, 2);
    int release_cycles = $urandom_range(5, 2);
    n_sreset++;
    quiesce_set = 1;
    repeat (request) bunch();
    free_core_set = 1;
    if (bunch_target) rst_n_set = 0;
    bunch();
    free_core_set = 0;
    repeat (release_cycles) bunch();
    quiesce_set = 0;
    rst_n_set   = 1;
    first_bunch();
  endtask

  // Make the first bunch after a reset a hit
  task automatic first_bunch();
    hit_set = 1;
    bunch();
    hit_set = 0;
    n_first_cycle++;
  endtask

  // Set the knobs of a run
  task automatic configure();
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    cycles = 20000;
    hit_pct = 30;
    veto_pct = 5;
    release_pct = 4;
    sent_pct = 20;
    return_pct = 25;
    event_end_pct = 2;
    depth_lo = COLUMNS;
    depth_hi = COLUMNS;
    depth_change_pct = 0;
    sreset_gap = 0;
    run_toggle_pct = 0;
    burst_pct = 0;
    train_mode = 0;
    acq_lo = 40;
    acq_hi = 200;
    case (test_name)
      "basic": ;
      "veto": begin
        hit_pct  = 60;
        veto_pct = 40;
      end
      "blind": begin
        depth_lo = 4;
        depth_hi = 4;
        hit_pct = 90;
        release_pct = 1;
        return_pct = 5;
      end
      "depth": begin
        depth_lo = 0;
        depth_hi = 40;
        depth_change_pct = 2;
        hit_pct = 50;
      end
      "sreset": begin
        sreset_gap = 300;
        run_toggle_pct = 1;
      end
      "busy": begin
        hit_pct = 100;
        veto_pct = 10;
        release_pct = 2;
        return_pct = 10;
        sreset_gap = 2000;
      end
      "train_sat": begin
        train_mode = 1;
        hit_pct = 60;
        veto_pct = 30;
        return_pct = 40;
        acq_lo = 20;
        acq_hi = 60;
      end
      "train_full": begin
        train_mode = 1;
        hit_pct = 80;
        veto_pct = 3;
        return_pct = 30;
        acq_lo = 30;
        acq_hi = 120;
      end
      "train_depth": begin
        train_mode = 1;
        depth_lo = 0;
        depth_hi = COLUMNS - 1;
        hit_pct = 50;
        veto_pct = 10;
        return_pct = 30;
        acq_lo = 20;
        acq_hi = 80;
      end
      default: begin
        $display("FAIL: unknown test %s", test_name);
        $finish;
      end
    endcase
    void'($value$plusargs("cycles=%d", cycles));
  endtask

  // Fail a run that did not reach what it is meant to cover
  task automatic require(string what, int count);
    $display("  cover %s: %0d", what, count);
    if (count == 0) fail($sformatf("%s never reached", what));
  endtask

  initial begin
    configure();
    $display("tb_colmgr: test %s, build %s, %0d channels, %0d columns", test_name,
             BUILD == BUILD_TRAIN ? "train" : "cont", CHANNELS, COLUMNS);
    model = new(COLUMNS, CHANNELS, BUILD == BUILD_TRAIN);
    if (train_mode && BUILD != BUILD_TRAIN) begin
      $display("FAIL: test %s needs the train build", test_name);
      $fatal(1, "tb_colmgr: train test in the continuous build");
    end
    depth = ncol_t'(COLUMNS);
    train_step = TRAIN_ACQUIRE;
    train_left = $urandom_range(acq_hi, acq_lo);
    bcid = bcid_t'($urandom_range(4095));
    wrap = wrap_t'($urandom_range(15));
    ts = '0;
    rst_n_set = 0;
    running = 1;
    repeat (5) bunch();
    rst_n_set = 1;
    first_bunch();

    while (cycle < cycles) begin
      if (sreset_gap != 0 && cycle % sreset_gap == sreset_gap / 2) begin
        soft_reset($urandom_range(1));
      end else if (sreset_gap != 0 && cycle % (sreset_gap * 7) == 11) begin
        rst_n_set = 0;
        repeat (4) bunch();
        rst_n_set = 1;
        first_bunch();
      end else begin
        bunch();
      end
      if (cycle % 5000 == 0)
        $display("  cycle %0d: %0d commits, %0d errors", cycle, n_commit, errors);
    end

    require("commits", n_commit);
    require("erased decisions", n_reject);
    require("reselect at the erase", n_reselect);
    if (!train_mode) require("releases", n_release);
    require("returns", n_return);
    if (train_mode) begin
      require("trains", n_trains);
      require("memory full while acquiring", n_full);
      require("dropped hits", n_dropped);
      require("blind bunches with a free column left", n_blind_not_full);
    end
    if (test_name == "train_sat") begin
      require("saturation mid-train", n_sat_mid);
      require("veto with a new hit while saturated", n_sat_veto_hit);
    end
    if (test_name == "train_depth") require("dropped hits below the physical depth", n_dropped_low_depth);
    require("first cycle after reset", n_first_cycle);
    if (veto_pct != 0) require("veto with a new hit", n_veto_new_hit);
    if (test_name == "blind" || test_name == "busy") begin
      require("blind bunches", n_blind);
      require("chip saturated", n_sat);
    end
    if (test_name == "depth") require("held above the depth", n_depth_drop_held);
    if (sreset_gap != 0) begin
      require("soft resets", n_sreset);
      require("core columns freed", n_free_core);
    end
    if (model.protocol_errors != 0) fail("stimulus broke the column protocol");

    if (errors == 0) begin
      $display("PASS: tb_colmgr %s (%0d cycles)", test_name, cycle);
      $finish;
    end else begin
      $display("FAIL: tb_colmgr %s (%0d errors)", test_name, errors);
      $fatal(1, "tb_colmgr: %0d errors", errors);
    end
  end

  initial begin
    #(WATCHDOG_NS);
    $display("FAIL: tb_colmgr watchdog after %0d cycles", cycle);
    $fatal(1, "tb_colmgr: watchdog");
  end

endmodule
