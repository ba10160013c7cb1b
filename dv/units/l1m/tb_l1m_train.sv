// Accept matching testbench, train build

`timescale 1ns / 1ps

module tb_l1m_train;

  tb_l1m_env #(
      .BUILD   (gr_pkg::BUILD_TRAIN),
      .CHANNELS(gr_pkg::TRAIN_CHANNELS),
      .COLUMNS (gr_pkg::TRAIN_COLUMNS)
  ) u_env ();

endmodule

// Train map lost to a soft reset before the conversion start
module tb_l1m_train_lost;

  import gr_pkg::*;
  import colmgr_model_pkg::*;

  localparam real HALF = 100.0;
  localparam int WATCHDOG_NS = 20_000_000;
  localparam int CHANNELS = TRAIN_CHANNELS;
  localparam int COLUMNS = TRAIN_COLUMNS;
  localparam int DEPTH = TRAIN_COLUMNS;
  localparam int ADC_SETTLE = 2000;
  localparam int LOST_BUNCHES = 20;
  localparam int LOST_HITS = 9;
  localparam int NEXT_BUNCHES = 12;
  localparam int NEXT_HITS = 4;
  localparam int NEXT_SETTLE = 5;
  localparam int RETURN_DELAY = 6;

  // Run
  string test_name;
  bit reset_bunch;
  bit reset_core;
  bit at_fall;

  // Clock, reset and the handshake levels
  bit clk;
  bit rst_n;
  bit quiesce;
  bit free_core_cols;
  bit sreset_done;

  // Train sequencer outputs
  train_phase_e phase;
  ts_t ts;
  bcid_t bcid;
  wrap_t wrap;
  evnum_t train_number;
  bit running;
  bit boundary;
  bit conv_start;
  bit map_lost;

  // Hits and settings
  chmask_t hit;
  chmask_t gain;
  bit hit_any;
  bit cfg_load;
  core_cfg_t core_cfg;

  // Crossings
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

  // Column manager outputs
  logic col_sel_en;
  col_t col_sel;
  colmask_t col_erase;
  logic chip_sat;
  ncol_t free_count;

  gr_colmgr #(
      .BUILD   (BUILD_TRAIN),
      .CHANNELS(CHANNELS),
      .COLUMNS (COLUMNS)
  ) u_colmgr (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_hit           (hit),
      .i_gain          (gain),
      .i_hit_any       (hit_any),
      .i_noise_veto    (1'b0),
      .i_ts            (ts),
      .i_bcid          (bcid),
      .i_wrap          (wrap),
      .i_running       (running),
      .i_depth         (ncol_t'(DEPTH)),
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
      .o_cnt_blind     (),
      .o_cnt_dropped   (),
      .o_cnt_veto      (),
      .o_event_end     (),
      .o_free_count    (free_count),
      .o_fmsg_valid    (),
      .o_fmsg          (),
      .i_fmsg_ready    (1'b1),
      .i_fmsg_stop     (1'b0)
  );

  gr_l1m #(
      .BUILD   (BUILD_TRAIN),
      .CHANNELS(CHANNELS),
      .COLUMNS (COLUMNS)
  ) u_l1m (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_hard_rst_n    (rst_n),
      .i_ts            (ts),
      .i_bcid          (bcid),
      .i_dec           ('0),
      .i_evnum         (train_number),
      .i_running       (running),
      .i_boundary      (boundary),
      .i_jump_valid    (1'b0),
      .i_jump_ts       ('0),
      .i_jump_prev_bcid('0),
      .i_cmd_error     (1'b0),
      .i_commit_valid  (commit_valid),
      .i_commit_col    (commit_col),
      .i_blind_hit     (blind_hit),
      .o_rd_col        (rd_col),
      .i_rd_bcid       (rd_bcid),
      .i_rd_wrap       (rd_wrap),
      .i_rd_hit        (rd_hit),
      .i_rd_gain       (rd_gain),
      .i_latency       (8'd1),
      .i_window        (2'd0),
      .i_aq_high_water (5'd12),
      .i_cfg_load      (cfg_load),
      .i_core_cfg      (core_cfg),
      .i_quiesce       (quiesce),
      .i_sreset_done   (sreset_done),
      .i_conv_start    (conv_start),
      .i_train_sat     (1'b0),
      .i_map_lost      (map_lost),
      .o_s_valid       (s_valid),
      .i_s_ready       (1'b1),
      .o_s_data        (s_data),
      .o_release       (release_mask),
      .o_sent_valid    (sent_valid),
      .o_sent_col      (sent_col),
      .o_aq_busy       (),
      .o_cnt_overflow  (),
      .o_aq_level      ()
  );

  colmgr_model cm;
  int errors;
  int cycle;

  // Hits by decision cycle
  bit hit_due[int];

  // Columns the current train commits, in capture order
  int train_cols[$];
  bcid_t train_bcids[$];

  // Columns of the lost train held after its handshake, and their erases
  colmask_t lost_mask;
  int lost_erases[COLUMNS];
  bit lost_watch;
  int free_check_at;

  // Stream seen by the core, and the core's returns
  typedef struct {
    int col;
    int due;
    bit last;
  } conversion_t;
  conversion_t converting[$];
  ret_t returns[$];
  int events_seen;
  ent_event_t event_seen;
  int stream_cols[$];
  bcid_t stream_bcids[$];
  bit stream_last[$];
  bit event_done;

  always #(HALF) clk = ~clk;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("  ERROR cycle %0d: %s", cycle, what);
  endtask

  // Set the defaults of the next bunch and follow the sequencer over the edge
  task automatic next_bunch();
    cycle++;

    // Lose the map when a handshake ends in CONVERSION or CONVERTED
    if (sreset_done && (phase == PHASE_CONVERSION || phase == PHASE_CONVERTED)) begin
      phase = PHASE_CONVERTED;
      map_lost = 1;
    end

    ts = ts + 1'b1;
    {wrap, bcid} = {wrap, bcid} + 1'b1;
    boundary = 0;
    cfg_load = 0;
    conv_start = 0;
    sreset_done = 0;
    free_core_cols = 0;
    hit = hit_due.exists(cycle) ? chmask_t'(64'h1 << (cycle % CHANNELS)) : '0;
    gain = {$urandom, $urandom};
    hit_any = hit != '0;

    // Return converted columns, and the end of the event after its last one
    if (ret_valid && ret_ready && returns[0].kind == RET_EVENT_END) event_done = 1;
    if (ret_valid && ret_ready) void'(returns.pop_front());
    if (converting.size() != 0 && converting[0].due <= cycle) begin
      returns.push_back('{kind: RET_COLUMN, col: col_t'(converting[0].col)});
      if (converting[0].last) returns.push_back('{kind: RET_EVENT_END, col: '0});
      void'(converting.pop_front());
    end
    ret_valid = returns.size() != 0;
    ret_data  = ret_valid ? returns[0] : '{kind: RET_COLUMN, col: '0};
  endtask

  // Take the entries the stream writes; the core is always ready
  task automatic take_entry();
    ent_event_t event_entry;
    ent_column_t column_entry;

    if (s_data.tag == ENT_EVENT) begin
      event_entry = s_data.payload;
      events_seen++;
      event_seen = event_entry;
      if (event_entry.ncol == '0) returns.push_back('{kind: RET_EVENT_END, col: '0});
    end else if (s_data.tag == ENT_COLUMN) begin
      column_entry = s_data.payload;
      stream_cols.push_back(int'(column_entry.col));
      stream_bcids.push_back(column_entry.bcid);
      stream_last.push_back(column_entry.last);
      converting.push_back('{col: int'(column_entry.col), due: cycle + RETURN_DELAY,
                             last: column_entry.last});
    end
  endtask

  // Compare the column manager with its model and step both over the edge
  task automatic check_and_step();
    colmgr_in_t cin;

    if (!rst_n) begin
      cm.reset();
      return;
    end

    // Registered outputs
    if (col_sel_en !== cm.sel_en) fail($sformatf("o_col_sel_en %b, expected %b", col_sel_en, cm.sel_en));
    if (cm.sel_en && col_sel !== col_t'(cm.sel)) fail($sformatf("o_col_sel %0d, expected %0d", col_sel, cm.sel));
    if (col_erase !== cm.erase) fail($sformatf("o_col_erase %h, expected %h", col_erase, cm.erase));
    if (chip_sat !== cm.chip_sat) fail("o_chip_sat differs");
    if (free_count !== ncol_t'(cm.count_free(DEPTH)))
      fail($sformatf("o_free_count %0d, expected %0d", free_count, cm.count_free(DEPTH)));

    // Decision of the waiting column
    cm.decide(hit_any, 1'b0, DEPTH);
    if (commit_valid !== cm.commit_valid)
      fail($sformatf("o_commit_valid %b, expected %b", commit_valid, cm.commit_valid));
    if (cm.commit_valid && commit_col !== col_t'(cm.commit_col)) fail("o_commit_col differs");
    if (cm.commit_valid) begin
      train_cols.push_back(cm.commit_col);
      train_bcids.push_back(bcid);
      if (lost_watch) lost_mask[cm.commit_col] = 1'b1;
    end

    // Erases of the lost train's columns
    if (lost_watch) begin
      for (int column = 0; column < COLUMNS; column++) begin
        if (lost_mask[column] && col_erase[column]) lost_erases[column]++;
      end
    end

    if (cycle == free_check_at && free_count !== ncol_t'(DEPTH))
      fail($sformatf("FREE_COLUMNS %0d after the lost train, expected %0d", free_count, DEPTH));

    if (s_valid) take_entry();

    cin.hit = hit;
    cin.gain = gain;
    cin.hit_any = hit_any;
    cin.veto = 1'b0;
    cin.bcid = bcid;
    cin.wrap = wrap;
    cin.running = running;
    cin.depth = DEPTH;
    cin.release_mask = release_mask;
    cin.sent_valid = sent_valid;
    cin.sent_col = sent_col;
    cin.ret_valid = ret_valid && ret_ready;
    cin.ret_data = ret_data;
    cin.quiesce = quiesce;
    cin.free_core_cols = free_core_cols;
    cm.step(cin);
  endtask

  // One bunch: the inputs are set, check before the edge
  task automatic bunch();
    #(2 * HALF - 2);
    check_and_step();
    @(posedge clk);
    #1;
    next_bunch();
  endtask

  task automatic bunches(int count);
    repeat (count) bunch();
  endtask

  // Start a train at the rise of start-acquisition
  task automatic rise();
    phase = PHASE_ACQUISITION;
    boundary = 1;
    map_lost = 0;
    running = 1;
    {wrap, bcid} = '0;
    train_cols.delete();
    train_bcids.delete();
    bunch();
    cfg_load = 1;
    core_cfg = {$urandom, $urandom, $urandom, $urandom};
  endtask

  // Run a soft-reset handshake as the crossing unit does. The fall of both
  // handshake lines can be placed in the bunch clock in which it ends, so
  // that the core part of a handshake with both bits ends in CONVERSION.
  task automatic soft_reset(bit fall_at_end);
    $display("  soft reset (bunch %0b, core %0b) in phase %s", reset_bunch, reset_core, phase.name());
    quiesce = 1;
    bunches(4);
    free_core_cols = 1;
    converting.delete();
    returns.delete();
    if (reset_bunch) rst_n = 0;
    bunch();
    bunches(1);
    quiesce = 0;
    rst_n = 1;
    sreset_done = 1;
    bunch();
    if (fall_at_end) begin
      running = 0;
      phase = PHASE_CONVERSION;
    end
    if (reset_bunch && reset_core) begin
      sreset_done = 1;
      bunch();
    end
  endtask

  // Acquire the train that the handshake loses, with a hit in every other bunch
  task automatic lose_train();
    int start;
    int done_at;
    int last_decision;

    rise();
    start = cycle - 1;
    for (int index = 0; index < LOST_HITS; index++) hit_due[start + 3 + 2 * index] = 1'b1;

    if (at_fall) begin
      // Handshake ends with the last acquired bunch; its column is decided in CONVERTED
      hit_due[start + LOST_BUNCHES + 1] = 1'b1;
      bunches(LOST_BUNCHES - 8);
      soft_reset(1'b1);
      last_decision = start + LOST_BUNCHES + 1;
    end else begin
      // Handshake during the ADC_SETTLE wait
      bunches(LOST_BUNCHES - 1);
      running = 0;
      phase = PHASE_CONVERSION;
      bunches(ADC_SETTLE / 20);
      soft_reset(1'b0);
      last_decision = start + LOST_BUNCHES + 1;
    end
    done_at = cycle - 1;

    // Watch the columns held after the handshake
    lost_watch = 1;
    lost_mask = '0;
    foreach (cm.state[column]) if (cm.state[column] == COL_HELD) lost_mask[column] = 1'b1;
    $display("  handshake over at bunch %0d, %0d columns committed, %0d held: %h", done_at,
             train_cols.size(), $countones(lost_mask), lost_mask);
    if (phase != PHASE_CONVERTED || !map_lost) fail("map not lost by the handshake");

    // FREE_COLUMNS reads DEPTH two bunches after the handshake and the last decision
    free_check_at = (done_at > last_decision) ? done_at + 2 : last_decision + 2;

    // The conversion never starts; token, readout and a gap
    while (cycle < start + LOST_BUNCHES + ADC_SETTLE + 20) bunch();
    phase = PHASE_READOUT;
    bunches(10);
    phase = PHASE_DONE;
    bunches(10);
    lost_watch = 0;

    if (events_seen != 0) fail("train event sent for the lost train");
    for (int column = 0; column < COLUMNS; column++) begin
      if (lost_mask[column] && lost_erases[column] != 1)
        fail($sformatf("column %0d of the lost train erased %0d times, expected once", column,
                       lost_erases[column]));
    end
    if (free_count !== ncol_t'(DEPTH))
      fail($sformatf("FREE_COLUMNS %0d before the next train, expected %0d", free_count, DEPTH));
  endtask

  // Acquire and convert the next train, which must hold only its own columns
  task automatic next_train();
    int start;

    rise();
    start = cycle - 1;
    for (int index = 0; index < NEXT_HITS; index++) hit_due[start + 4 + 3 * index] = 1'b1;
    bunches(NEXT_BUNCHES - 1);
    running = 0;
    phase = PHASE_CONVERSION;
    train_number = train_number + 1'b1;
    bunches(2 + NEXT_SETTLE);
    conv_start = 1;
    bunch();

    // Stream and convert until the core ends the event
    while (!event_done && cycle < start + 500) bunch();
    phase = PHASE_CONVERTED;
    bunches(4);

    if (!event_done) fail("no end of the train event");
    $display("  next train: %0d columns committed, %0d streamed", train_cols.size(), stream_cols.size());
    if (events_seen != 1) fail($sformatf("%0d train events, expected 1", events_seen));
    if (event_seen.ncol !== ncol_t'(train_cols.size()))
      fail($sformatf("EVENT ncol %0d, expected %0d", event_seen.ncol, train_cols.size()));
    if (event_seen.evnum !== train_number)
      fail($sformatf("EVENT number %0d, expected %0d", event_seen.evnum, train_number));
    if (!event_seen.flags.soft_reset) fail("EVENT without the soft-reset flag");
    if (event_seen.flags.data_lost) fail("EVENT with data_lost");
    if (stream_cols.size() != train_cols.size()) fail("column count differs");
    for (int index = 0; index < stream_cols.size() && index < train_cols.size(); index++) begin
      if (stream_cols[index] != train_cols[index])
        fail($sformatf("COLUMN %0d is column %0d, expected %0d", index, stream_cols[index], train_cols[index]));
      if (stream_bcids[index] !== train_bcids[index])
        fail($sformatf("COLUMN %0d BCID %0d, expected %0d", index, stream_bcids[index], train_bcids[index]));
      if (stream_last[index] != (index == train_cols.size() - 1)) fail($sformatf("COLUMN %0d last bit", index));
    end
    if (free_count !== ncol_t'(DEPTH))
      fail($sformatf("FREE_COLUMNS %0d after the next train, expected %0d", free_count, DEPTH));
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "train_lost_core";
    case (test_name)
      "train_lost_core": reset_core = 1;
      "train_lost_bunch": reset_bunch = 1;
      "train_lost_both": begin
        reset_bunch = 1;
        reset_core = 1;
      end
      "train_lost_fall": begin
        reset_bunch = 1;
        reset_core = 1;
        at_fall = 1;
      end
      default: begin
        $display("FAIL: unknown test %s", test_name);
        $fatal(1, "tb_l1m_train_lost: unknown test");
      end
    endcase
    $display("tb_l1m_train_lost: test %s, %0d columns, depth %0d", test_name, COLUMNS, DEPTH);
    cm = new(COLUMNS, CHANNELS, 1'b1);
    free_check_at = -1;
    phase = PHASE_IDLE;
    core_cfg = CORE_CFG_RESET;
    ts = '0;
    {wrap, bcid} = '0;
    train_number = '0;

    @(posedge clk);
    #1;
    rst_n = 0;
    bunches(4);
    rst_n = 1;
    bunches(5);

    $display("  lost train");
    lose_train();
    $display("  next train");
    next_train();
    if (cm.protocol_errors != 0) fail($sformatf("%0d column protocol errors", cm.protocol_errors));

    if (errors == 0) begin
      $display("PASS: tb_l1m_train_lost %s (%0d cycles)", test_name, cycle);
      $finish;
    end else begin
      $display("FAIL: tb_l1m_train_lost %s (%0d errors)", test_name, errors);
      $fatal(1, "tb_l1m_train_lost: %0d errors", errors);
    end
  end

  initial begin
    #(WATCHDOG_NS);
    $display("FAIL: tb_l1m_train_lost watchdog after %0d cycles", cycle);
    $fatal(1, "tb_l1m_train_lost: watchdog");
  end

endmodule
