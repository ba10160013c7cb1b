// Table signature unit testbench

`timescale 1ps / 1ps

module tb_tabcrc #(
    parameter gr_pkg::build_e BUILD = gr_pkg::BUILD_CONT,
    parameter int CHANNELS = gr_pkg::CONT_CHANNELS
);
  import gr_pkg::*;

  localparam bit TRAIN = BUILD == BUILD_TRAIN;
  localparam int PERIOD = 2604;
  localparam int ENTRIES = GAINS * CHANNELS;
  localparam int TP_WORDS = TRAIN ? 0 : TP_SCAN_WORDS;
  localparam int IMAGE_BYTES = 8 * ENTRIES + 2 * TP_WORDS;
  localparam int PASS_LIMIT = TRAIN ? 620 : 1200;
  localparam longint WATCHDOG_CYCLES = 3_000_000;
  localparam int CHANNEL_W = $bits(core_channel_t);

  // Build under test: image size and the standard's check value
  initial begin
    if (IMAGE_BYTES != (TRAIN ? 576 : 1160)) $fatal(1, "FAIL: image of %0d bytes", IMAGE_BYTES);
  end

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic hard_rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;
  int checks = 0;
  string test_name = "init";

  always #(PERIOD / 2) clk = ~clk;

  // ---------------------------------------------------------------------------
  // Pedestal units: one with the scan, one without as the reference, on the same stimulus

  logic in_valid = 1'b0;
  core_ent_t in_data = '0;
  logic out_ready = 1'b1;
  logic abort = 1'b0;
  logic mreq_valid = 1'b0;
  ind_req_t mreq_data = '0;
  logic evt_built = 1'b0;
  logic evt_truncated = 1'b0;

  // Outputs of the unit with the scan [0] and of the reference [1]
  logic in_ready_of[2];
  logic out_valid_of[2];
  core_ent_t out_data_of[2];
  logic mrsp_valid_of[2];
  ind_rsp_t mrsp_data_of[2];
  logic cnt_stale_of[2];
  logic table_write_of[2];
  logic scan_valid_of[2];
  logic [PED_ENTRY_W-1:0] scan_data_of[2];

  logic scan_req;
  logic [PED_INDEX_W-1:0] scan_index;

  for (genvar unit = 0; unit < 2; unit++) begin : g_ped
    gr_ped #(
        .BUILD   (BUILD),
        .CHANNELS(CHANNELS)
    ) u_ped (
        .i_clk          (clk),
        .i_rst_n        (rst_n),
        .i_hard_rst_n   (hard_rst_n),
        .i_c_valid      (in_valid),
        .o_c_ready      (in_ready_of[unit]),
        .i_c_data       (in_data),
        .o_c_valid      (out_valid_of[unit]),
        .i_c_ready      (out_ready),
        .o_c_data       (out_data_of[unit]),
        .i_abort        (abort),
        .i_mreq_valid   (mreq_valid),
        .i_mreq_data    (mreq_data),
        .o_mrsp_valid   (mrsp_valid_of[unit]),
        .o_mrsp_data    (mrsp_data_of[unit]),
        .i_evt_built    (evt_built),
        .i_evt_truncated(evt_truncated),
        .o_cnt_stale    (cnt_stale_of[unit]),
        .i_scan_req     (unit == 0 ? scan_req : 1'b0),
        .i_scan_index   (unit == 0 ? scan_index : '0),
        .o_scan_valid   (scan_valid_of[unit]),
        .o_scan_data    (scan_data_of[unit]),
        .o_table_write  (table_write_of[unit])
    );
  end

  logic in_ready;
  logic mrsp_valid;
  ind_rsp_t mrsp_data;
  logic table_write;
  logic scan_valid;
  logic [PED_ENTRY_W-1:0] scan_data;

  assign in_ready = in_ready_of[0];
  assign mrsp_valid = mrsp_valid_of[0];
  assign mrsp_data = mrsp_data_of[0];
  assign table_write = table_write_of[0];
  assign scan_valid = scan_valid_of[0];
  assign scan_data = scan_data_of[0];

  // ---------------------------------------------------------------------------
  // Signature unit, with the settings scan of gr_tp and the crossing as models

  logic [TP_SCAN_INDEX_W-1:0] tp_index;
  logic [TP_SCAN_W-1:0] tp_scan_data = '0;
  logic tp_write = 1'b0;
  logic msg_valid;
  logic msg_ready = 1'b1;
  tab_msg_t msg;
  logic epoch = 1'b0;

  gr_tabcrc #(
      .BUILD   (BUILD),
      .CHANNELS(CHANNELS)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_hard_rst_n    (hard_rst_n),
      .o_ped_scan_req  (scan_req),
      .o_ped_scan_index(scan_index),
      .i_ped_scan_valid(scan_valid),
      .i_ped_scan_data (scan_data),
      .o_tp_scan_index (tp_index),
      .i_tp_scan_data  (tp_scan_data),
      .i_ped_write     (table_write),
      .i_tp_write      (tp_write),
      .o_msg_valid     (msg_valid),
      .i_msg_ready     (msg_ready),
      .o_msg           (msg),
      .i_epoch         (epoch)
  );

  // ---------------------------------------------------------------------------
  // Reporting

  function automatic void fail(string message);
    errors++;
    $error("[%0d] %s: %s", cycle, test_name, message);
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "FAIL: tb_tabcrc watchdog after %0d cycles", cycle);
  end

  // ---------------------------------------------------------------------------
  // Image model

  logic [63:0] model_table[ENTRIES];
  logic [15:0] model_tp[TP_SCAN_WORDS];
  typedef struct {
    int index;
    logic [63:0] data;
  } table_write_t;
  table_write_t writes_due[$];

  function automatic logic [31:0] crc_step(logic [31:0] state, logic [7:0] data);
    state ^= 32'(data);
    for (int step = 0; step < 8; step++) state = state[0] ? (state >> 1) ^ 32'hEDB8_8320 : state >> 1;
    return state;
  endfunction

  // zlib's CRC-32 over the image: the table entries in index order, then the
  // settings words, each least significant byte first
  function automatic logic [31:0] image_crc();
    logic [31:0] state;
    state = 32'hFFFF_FFFF;
    for (int index = 0; index < ENTRIES; index++) begin
      for (int part = 0; part < 8; part++) state = crc_step(state, model_table[index][8*part+:8]);
    end
    for (int word = 0; word < TP_WORDS; word++) begin
      state = crc_step(state, model_tp[word][7:0]);
      state = crc_step(state, model_tp[word][15:8]);
    end
    return ~state;
  endfunction

  function automatic logic [15:0] tp_reset_word(int word);
    return word < CONT_CHANNELS ? 16'((1 << 10) | ((word / 16) << 8)) : 16'h0000;
  endfunction

  // Settings word in the format of a target-3 read
  function automatic logic [15:0] tp_random_word(int word);
    return word < CONT_CHANNELS ? 16'($urandom) & 16'h07FF : 16'($urandom) & 16'h3FFF;
  endfunction

  logic [31:0] model_crc;
  bit model_changed = 1'b1;
  logic [31:0] standard_check;

  initial begin
    logic [31:0] state;
    automatic string text = "123456789";
    state = 32'hFFFF_FFFF;
    foreach (text[index]) state = crc_step(state, text[index]);
    standard_check = ~state;
  end

  // ---------------------------------------------------------------------------
  // Settings scan of gr_tp: registered, for the index of the previous cycle.
  // An index past the settings reads unknown, so that a signature that takes
  // it in fails.
  int tp_index_outside = 0;

  always @(posedge clk) begin
    if (TRAIN) tp_scan_data <= '0;
    else tp_scan_data <= int'(tp_index) < TP_SCAN_WORDS ? model_tp[tp_index] : 'x;
  end

  task automatic tp_setting_write();
    int word;
    logic [15:0] value;
    if (TRAIN) return;
    word  = $urandom_range(0, TP_SCAN_WORDS - 1);
    value = tp_random_word(word);
    @(posedge clk);
    model_tp[word] <= value;
    model_changed <= 1'b1;
    tp_write <= 1'b1;
    @(posedge clk);
    tp_write <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Crossing model: takes a message, then stays busy for a while

  bit ready_always = 1'b1;
  bit ready_blocked = 1'b0;
  int busy_left = 0;

  always @(posedge clk) begin
    if (msg_valid && msg_ready) busy_left = ready_always ? 0 : $urandom_range(8, 60);
    if (busy_left > 0) busy_left--;
    msg_ready <= !ready_blocked && busy_left == 0 && (ready_always || $urandom_range(0, 99) < 60);
  end

  // ---------------------------------------------------------------------------
  // Checks at every edge

  bit report_owed = 1'b0;
  longint last_restart = 0;
  longint last_handover = 0;
  longint offer_since = -1;
  longint finalize_from = -1;
  int finalize_left = 0;
  int results = 0;
  int reports = 0;
  int interval_max = 0;
  int interval_min = 1 << 30;
  bit measure = 1'b0;
  bit measure_load = 1'b0;
  int idle_passes = 0;
  int load_max = 0;
  int load_passes = 0;
  // An epoch change may take up to two cycles to restart the pass
  localparam int EPOCH_LATENCY = 2;
  logic [EPOCH_LATENCY-1:0] epoch_delay = '0;
  bit epoch_effective = 1'b0;
  bit msg_valid_before = 1'b0;
  bit msg_ready_before = 1'b0;
  tab_msg_t msg_before;
  bit scan_req_before = 1'b0;
  bit scan_valid_before = 1'b0;
  logic [PED_INDEX_W-1:0] scan_index_before;
  bit drop_before = 1'b0;
  logic [31:0] offer_crc;
  longint offer_restart = 0;
  bit offer_report_owed = 1'b0;
  bit offer_epoch = 1'b0;
  longint pass_floor = 0;
  longint restart_while_offered = -1;
  int old_epoch_taken = 0;
  bit rst_before = 1'b0;
  int restarts = 0;
  int dropped = 0;

  // ---------------------------------------------------------------------------
  // Cover points, each counted where its own checks ran

  typedef enum int {
    USER_STREAM,
    USER_STATS,
    USER_INDIRECT,
    USER_FILL,
    USERS
  } port_user_e;

  // The crossing model holds a taken message for at most this many cycles
  localparam int CROSSING_HOLD = 60;
  // A report offered covers the writes up to two cycles before it, and the
  // result that waited behind it follows within a few cycles
  localparam int REPORT_LAG = 2;
  localparam int REPORT_TO_RESULT = 4;

  int waits_behind[USERS];
  bit finalize_write = 1'b0;
  int fill_left = 0;
  bit indirect_open = 1'b0;
  bit channel_taken_before = 1'b0;
  longint scan_since = -1;
  logic [USERS-1:0] users_alone = '0;
  logic [USERS-1:0] users_last = '0;
  bit port_busy_seen = 1'b0;
  bit port_busy_last = 1'b0;
  int written_index = -1;
  logic [63:0] written_old;
  longint written_cycle = -1;
  int request_index = -1;
  longint zero_request_cycle = -1;
  longint write_restart_cycle = -1;
  longint epoch_restart_cycle = -1;
  bit first_request_due = 1'b0;
  int pass_entries = 0;
  bit soft_mid_pass = 1'b0;
  bit hard_mid_pass = 1'b0;
  bit hard_before = 1'b0;
  int sreset_mid_pass = 0;
  int reset_mid_pass = 0;
  longint last_result_taken = -1;
  bit last_taken_result = 1'b0;
  longint flight_restart = -1;
  bit flight_level = 1'b0;
  bit flight_offered = 1'b0;
  tab_msg_t flight_msg;
  int restart_in_flight = 0;
  int writes_unreported = 0;
  bit write_before = 1'b0;
  longint last_write_cycle = -1;
  longint last_report_offered = 0;
  int reports_merged = 0;
  int report_before_result = 0;

  function automatic void note_table_events(bit drop);
    logic [USERS-1:0] users_now;
    bit channel_taken;
    bit epoch_change;
    bit new_request;
    bit report_offered;
    bit taken;

    // Find the users of the table port from the ports of the pedestal unit
    channel_taken = in_valid && in_ready && in_data.tag == CORE_CHANNEL;
    users_now = '0;
    users_now[USER_STREAM] = channel_taken || channel_taken_before;
    users_now[USER_STATS] = finalize_write;
    users_now[USER_INDIRECT] = indirect_open;
    users_now[USER_FILL] = table_write && fill_left > 0;

    // Check a served entry against the table, allowing either value of a write that lands
    // now, and that the request waited only while another user had the port
    if (scan_valid && rst_n && scan_since >= 0) begin
      int index;
      bit right;
      index = int'(scan_index_before);
      right = scan_data == model_table[index];
      if (index == written_index && cycle - written_cycle <= 1 && scan_data == written_old) right = 1'b1;
      if (writes_due.size() > 0 && writes_due[0].index == index && scan_data == writes_due[0].data) right = 1'b1;
      check(right, $sformatf("scan of entry %0d gave 0x%016h, the table holds 0x%016h", index, scan_data,
                             model_table[index]));
      check(cycle - scan_since <= 1 || port_busy_seen,
            $sformatf("scan of entry %0d waited %0d cycles with the table port free", index, cycle - scan_since - 1));
      if (right && cycle - scan_since > 1) begin
        for (int user = 0; user < USERS; user++) if (users_alone[user]) waits_behind[user]++;
      end
      pass_entries++;
    end

    // Check that a pass asks for entry 0 after every restart, else for the next entry
    new_request = scan_req && rst_n && (!scan_req_before || scan_valid_before);
    if (!rst_n) begin
      scan_since = -1;
      first_request_due = 1'b1;
    end else if (new_request) begin
      int index;
      index = int'(scan_index);
      scan_since = cycle;
      users_alone = '0;
      users_last = $onehot(users_now) ? users_now : '0;
      port_busy_seen = 1'b0;
      port_busy_last = users_now != 0;
      check(index == 0 || index == request_index + 1,
            $sformatf("scan of entry %0d after entry %0d", index, request_index));
      if (first_request_due) check(index == 0, $sformatf("first scan after a reset at entry %0d", index));
      if (write_restart_cycle >= 0 && cycle > write_restart_cycle + 1) begin
        check(index == 0, $sformatf("scan of entry %0d after a covered write", index));
        write_restart_cycle = -1;
      end
      if (epoch_restart_cycle >= 0 && cycle > epoch_restart_cycle + 1) begin
        check(index == 0 || zero_request_cycle >= epoch_restart_cycle - EPOCH_LATENCY,
              $sformatf("scan of entry %0d after a restart request", index));
        epoch_restart_cycle = -1;
      end
      if (index == 0) zero_request_cycle = cycle;
      request_index = index;
      first_request_due = 1'b0;
    end else if (scan_req) begin
      users_alone |= users_last;
      users_last = $onehot(users_now) ? users_now : '0;
      port_busy_seen |= port_busy_last;
      port_busy_last = users_now != 0;
    end

    // Note resets in mid-pass, whose next result must come from a whole new pass
    if (!rst_n && rst_before && hard_rst_n && pass_entries > 0 && !(msg_valid && !msg.write)) soft_mid_pass = 1'b1;
    if (!hard_rst_n && hard_before && pass_entries > 0 && !(msg_valid && !msg.write)) hard_mid_pass = 1'b1;
    if (!hard_rst_n) begin
      soft_mid_pass = 1'b0;
      writes_unreported = 0;
      last_report_offered = cycle;
    end

    // Check that every write report follows a write
    taken = hard_rst_n && msg_valid && msg_ready;
    report_offered = hard_rst_n && msg_valid && msg.write &&
        (!msg_valid_before || msg_ready_before || msg != msg_before);
    if (report_offered) begin
      check(last_write_cycle >= last_report_offered - REPORT_LAG,
            $sformatf("write report with no write since the report offered %0d cycles before",
                      cycle - last_report_offered));
      if (writes_unreported > 1 && fill_left == 0) reports_merged++;
      writes_unreported = 0;
      last_report_offered = cycle;
    end
    if (taken && !msg.write) begin
      if (flight_restart >= 0 && !(flight_offered && msg == flight_msg)) begin
        check(offer_since > flight_restart && msg.epoch == flight_level,
              $sformatf("first result after a restart request with epoch %0d, offered %0d cycles after it",
                        msg.epoch, offer_since - flight_restart));
        restart_in_flight++;
        flight_restart = -1;
      end
      if (soft_mid_pass) sreset_mid_pass++;
      if (hard_mid_pass) reset_mid_pass++;
      soft_mid_pass = 1'b0;
      hard_mid_pass = 1'b0;
      last_result_taken = cycle;
    end
    if (taken) last_taken_result = !msg.write;

    // Note restart requests with a result offered or just taken by the crossing
    epoch_change = epoch_delay[EPOCH_LATENCY-1] != epoch_effective;
    if (epoch_change && rst_n) begin
      epoch_restart_cycle = cycle;
      if ((msg_valid && !msg.write && !taken) ||
          (last_taken_result && cycle - last_result_taken <= CROSSING_HOLD && !msg_ready)) begin
        flight_restart = cycle;
        flight_level = epoch_delay[EPOCH_LATENCY-1];
        flight_offered = msg_valid && !msg.write && !taken;
        flight_msg = msg;
      end else if (flight_restart >= 0) begin
        flight_level = epoch_delay[EPOCH_LATENCY-1];
      end
    end
    if (!rst_n) flight_restart = -1;

    // Keep writes, restarts and port users for the next edge
    writes_unreported += int'(write_before);
    write_before = (table_write || tp_write) && hard_rst_n;
    if (write_before) last_write_cycle = cycle;
    if ((table_write || tp_write) && rst_n) write_restart_cycle = cycle;
    if (drop || table_write || tp_write) pass_entries = 0;
    if (taken && !msg.write) pass_entries = 0;
    if (mreq_valid) indirect_open = 1'b1;
    if (mrsp_valid) indirect_open = 1'b0;
    if (table_write && fill_left > 0) fill_left--;
    channel_taken_before = channel_taken;
    hard_before = hard_rst_n;
  endfunction

  // Pass from its start, after the hand-over or the restart, to the result offered
  function automatic int pass_cycles();
    return int'(offer_since - (last_handover > offer_restart ? last_handover : offer_restart));
  endfunction

  always @(posedge clk) begin
    bit restart;
    bit drop;
    if (!hard_rst_n) report_owed = 1'b0;
    drop = epoch_delay[EPOCH_LATENCY-1] != epoch_effective || !rst_n;

    // Messages: no result offered while a report is pending, each result of
    // the image it was offered with, in the epoch of now. An offered result
    // stays until taken through later writes, and their report follows it.
    if (rst_n && msg_valid && (!msg_valid_before || msg != msg_before)) begin
      offer_since = cycle;
      offer_crc = model_crc;
      offer_restart = last_restart;
      offer_report_owed = report_owed;
      offer_epoch = epoch_effective;
    end
    // The crossing stays out of a core soft reset, so a report may pass during one
    if (hard_rst_n && msg_valid && msg_ready) begin
      if (msg.write) begin
        reports++;
        report_owed = 1'b0;
      end else begin
        results++;
        check(rst_n, "result sent during a core soft reset");
        check(!offer_report_owed, "result offered while a write report was pending");
        check(msg.signature == offer_crc,
              $sformatf("result 0x%08h, zlib CRC-32 of the image 0x%08h", msg.signature, offer_crc));
        // A result offered before an epoch change may still be taken, with the epoch of its pass
        check(msg.epoch == offer_epoch, $sformatf("result with epoch %0d, offered at level %0d", msg.epoch, offer_epoch));
        if (msg.epoch != epoch_effective) old_epoch_taken++;
        check(offer_since - offer_restart >= IMAGE_BYTES,
              $sformatf("result offered %0d cycles after a restart, the image is %0d bytes", offer_since - offer_restart,
                        IMAGE_BYTES));
        check(finalize_left == 0 || finalize_from < 0, "result inside a statistics finalization");
        check(last_handover == 0 || offer_since - pass_floor >= IMAGE_BYTES,
              $sformatf("result offered %0d cycles after the previous one was taken", offer_since - last_handover));
        if (measure) begin
          int interval;
          interval = pass_cycles();
          if (interval > interval_max) interval_max = interval;
          if (interval < interval_min) interval_min = interval;
          check(interval <= PASS_LIMIT, $sformatf("idle pass of %0d core cycles, limit %0d", interval, PASS_LIMIT));
          idle_passes++;
        end
        if (measure_load) begin
          if (pass_cycles() > load_max) load_max = pass_cycles();
          load_passes++;
        end
        last_handover = cycle;
        pass_floor = restart_while_offered >= 0 ? restart_while_offered : cycle;
        restart_while_offered = -1;
      end
    end

    // A held message stays until taken, unless an epoch change or a core soft reset drops it
    if (rst_n && msg_valid_before && !msg_ready_before && !drop && !drop_before) begin
      check(msg_valid && msg == msg_before, "message changed or withdrawn before it was taken");
    end
    if (msg_valid_before && !msg_ready_before && (drop || drop_before) && !(msg_valid && msg == msg_before)) dropped++;

    // Scan request held with its index until served, inside the table
    if (rst_n && scan_req_before && !scan_valid_before) begin
      check(scan_req && scan_index == scan_index_before, "scan request dropped or moved before it was served");
    end
    if (scan_req) check(int'(scan_index) < ENTRIES, $sformatf("scan index %0d", scan_index));
    if (!TRAIN && int'(tp_index) >= TP_SCAN_WORDS) tp_index_outside++;
    if (scan_valid) check(scan_req_before && rst_before, "scan answered without a request or in reset");

    // Covered writes and epoch changes restart the pass
    restart = (table_write || tp_write) && rst_n;
    if (table_write || tp_write) report_owed = hard_rst_n;
    finalize_write = table_write && finalize_left > 0;
    if (table_write) begin
      if (writes_due.size() == 0) begin
        fail("table write that the stimulus did not make");
      end else begin
        table_write_t write;
        write = writes_due.pop_front();
        written_index = write.index;
        written_old = model_table[write.index];
        written_cycle = cycle;
        model_table[write.index] = write.data;
        model_changed = 1'b1;
        if (finalize_left > 0) begin
          finalize_left--;
          if (finalize_from < 0) finalize_from = cycle;
        end
      end
    end
    if (drop) restart = 1'b1;

    // A restart while a result is offered may start the next pass before the hand-over
    if (drop && msg_valid && !msg.write && restart_while_offered < 0) restart_while_offered = cycle;
    if (restart) begin
      last_restart = cycle;
      restarts++;
    end
    if (model_changed) model_crc = image_crc();
    model_changed = 1'b0;
    note_table_events(drop);

    epoch_effective = epoch_delay[EPOCH_LATENCY-1];
    epoch_delay = {epoch_delay[EPOCH_LATENCY-2:0], epoch};
    msg_valid_before = msg_valid;
    msg_ready_before = msg_ready;
    msg_before = msg;
    scan_req_before = scan_req;
    scan_valid_before = scan_valid;
    scan_index_before = scan_index;
    drop_before = drop;
    rst_before = rst_n;
  end

  // The scan takes no cycle of the table port: both units answer alike
  always @(negedge clk) begin
    if (hard_rst_n) begin
      checks++;
      if (in_ready_of[0] !== in_ready_of[1] || out_valid_of[0] !== out_valid_of[1] ||
          (out_valid_of[0] && out_data_of[0] !== out_data_of[1]) || mrsp_valid_of[0] !== mrsp_valid_of[1] ||
          (mrsp_valid_of[0] && mrsp_data_of[0] !== mrsp_data_of[1]) || cnt_stale_of[0] !== cnt_stale_of[1] ||
          table_write_of[0] !== table_write_of[1]) begin
        fail($sformatf("pedestal unit with the scan differs from the one without: ready %b/%b valid %b/%b rsp %b/%b",
                       in_ready_of[0], in_ready_of[1], out_valid_of[0], out_valid_of[1], mrsp_valid_of[0],
                       mrsp_valid_of[1]));
      end
      if (scan_valid_of[1]) fail("scan answered without a request");
    end
  end

  // Scan data is the entry as the model holds it
  always @(posedge clk) begin
    if (scan_valid && writes_due.size() == 0 && !table_write) begin
      check(scan_data == model_table[scan_index_before],
            $sformatf("scan of entry %0d gave 0x%016h, expected 0x%016h", scan_index_before, scan_data,
                      model_table[scan_index_before]));
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus

  core_ent_t source[$];
  int ready_percent = 100;
  int valid_percent = 80;
  bit load_on = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      if (in_valid && in_ready) void'(source.pop_front());
      if (in_valid && !in_ready) begin
        in_valid <= 1'b1;
      end else if (source.size() > 0 && $urandom_range(0, 99) < valid_percent) begin
        in_valid <= 1'b1;
        in_data  <= source[0];
      end else begin
        in_valid <= 1'b0;
      end
    end
    out_ready <= $urandom_range(0, 99) < ready_percent;
    evt_built <= $urandom_range(0, 99) < 2;
    evt_truncated <= $urandom_range(0, 99) < 1;
  end

  task automatic push_config(int resolution);
    ent_config_t config_entry;
    core_ent_t entry;
    config_entry = ent_config_t'({5{$urandom}});
    config_entry.pad = '0;
    config_entry.cfg.res_code = res_t'(resolution - RES_MIN);
    config_entry.cfg.gain_mode = GAIN_MODE_EXTERNAL;
    entry.tag = CORE_CONFIG;
    entry.payload = PAYLOAD_W'(config_entry);
    source.push_back(entry);
  endtask

  // One column; a code of -1 draws one at random
  task automatic push_column(chmask_t present, int code);
    core_ent_t entry;
    ent_column_t column_entry;
    column_entry = ent_column_t'({5{$urandom}});
    column_entry.gain = '0;
    entry.tag = CORE_COLUMN;
    entry.payload = PAYLOAD_W'(column_entry);
    source.push_back(entry);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (present[channel]) begin
        core_channel_t channel_word;
        channel_word = '0;
        channel_word.ch = ch_t'(channel);
        channel_word.hit = 1'($urandom);
        channel_word.charge = code < 0 ? code_t'($urandom) : code_t'(code + 16 * channel);
        channel_word.time_code = code_t'($urandom);
        entry.tag = CORE_CHANNEL;
        entry.payload = PAYLOAD_W'(channel_word);
        source.push_back(entry);
      end
    end
    entry.tag = CORE_COL_END;
    entry.payload = '0;
    entry.payload[COL_W-1:0] = column_entry.col;
    source.push_back(entry);
  endtask

  function automatic chmask_t all_channels();
    return chmask_t'((65'd1 << CHANNELS) - 65'd1);
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_source();
    while (source.size() > 0 || in_valid) @(posedge clk);
    wait_cycles(20);
  endtask

  // Indirect access through the mailbox port
  task automatic access(bit write, ind_target_e target, int index, logic [63:0] data, output ind_rsp_t answer);
    ind_req_t request;
    request.write = write;
    request.target = target;
    request.index = 12'(index);
    request.data = data;
    @(posedge clk);
    mreq_valid <= 1'b1;
    mreq_data  <= request;
    @(posedge clk);
    mreq_valid <= 1'b0;
    while (!mrsp_valid) @(posedge clk);
    answer = mrsp_data;
  endtask

  task automatic table_write_access(int index, logic [63:0] data);
    ind_rsp_t answer;
    writes_due.push_back('{index: index, data: data});
    access(1'b1, IND_PED_TABLE, index, data, answer);
    check(!answer.error, $sformatf("table write at %0d answered with an error", index));
  endtask

  task automatic table_read_access(int index);
    ind_rsp_t answer;
    access(1'b0, IND_PED_TABLE, index, '0, answer);
    check(!answer.error && answer.data == model_table[index],
          $sformatf("table read at %0d gave 0x%016h, expected 0x%016h", index, answer.data, model_table[index]));
  endtask

  task automatic hard_reset();
    @(posedge clk);
    hard_rst_n <= 1'b0;
    rst_n <= 1'b0;
    wait_cycles(4);
    writes_due = {};
    for (int index = 0; index < ENTRIES; index++) writes_due.push_back('{index: index, data: 64'(PED_ENTRY_RESET)});
    for (int word = 0; word < TP_SCAN_WORDS; word++) model_tp[word] = tp_reset_word(word);
    fill_left = ENTRIES;
    model_changed = 1'b1;
    source = {};
    hard_rst_n <= 1'b1;
    rst_n <= 1'b1;
    wait_cycles(2 * ENTRIES + 8);
    check(writes_due.size() == 0, $sformatf("default fill left %0d entries unwritten", writes_due.size()));
  endtask

  task automatic soft_reset(int length);
    @(posedge clk);
    rst_n <= 1'b0;
    wait_cycles(length);
    source = {};
    rst_n <= 1'b1;
  endtask

  // Wait for a number of results, with a limit
  task automatic wait_results(int count);
    int target;
    longint limit;
    target = results + count;
    limit = cycle + longint'(count + 2) * 20 * PASS_LIMIT;
    while (results < target && cycle < limit) @(posedge clk);
    check(results >= target, $sformatf("%0d results missing", target - results));
  endtask

  // ---------------------------------------------------------------------------
  // Tests

  task automatic test_idle();
    test_name = "idle";
    $display("[%0d] idle: results of the reset image with the table port idle", cycle);
    ready_always = 1'b1;
    measure = 1'b1;
    wait_results(6);
    measure = 1'b0;
    $display("[%0d] idle: passes of %0d to %0d core cycles (limit %0d), image %0d bytes", cycle, interval_min,
             interval_max, PASS_LIMIT, IMAGE_BYTES);
    check(interval_min >= IMAGE_BYTES, "idle pass shorter than one cycle per byte");
  endtask

  task automatic test_writes();
    test_name = "writes";
    ready_always = 1'b0;
    for (int round = 0; round < 24; round++) begin
      int gap;
      gap = round % 3 == 0 ? $urandom_range(10, 200) : $urandom_range(PASS_LIMIT, 3 * PASS_LIMIT);
      wait_cycles(gap);
      if (!TRAIN && round % 4 == 1) begin
        $display("[%0d] writes: settings word written", cycle);
        tp_setting_write();
      end else begin
        int index;
        ped_entry_t entry;
        index = $urandom_range(0, ENTRIES - 1);
        entry = ped_entry_t'({$urandom, $urandom});
        if (round % 5 == 4) entry = ped_entry_t'(model_table[index]);
        $display("[%0d] writes: table entry %0d written%s", cycle, index, round % 5 == 4 ? " with its own value" : "");
        table_write_access(index, 64'(entry));
        if (round % 6 == 0) table_read_access(index);
      end
    end
    wait_results(2);

    $display("[%0d] writes: three writes while the crossing holds off an offered result", cycle);
    begin
      int reports_before;
      int results_before;
      ready_blocked = 1'b1;
      wait (msg_valid);
      for (int write = 0; write < 3; write++) begin
        wait_cycles($urandom_range(5, 100));
        table_write_access($urandom_range(0, ENTRIES - 1), {$urandom, $urandom});
      end
      wait_cycles(2 * PASS_LIMIT);
      reports_before = reports;
      results_before = results;
      ready_blocked = 1'b0;
      while (results < results_before + 2) @(posedge clk);
      check(reports - reports_before == 1, $sformatf("%0d write reports between the offered result and the next",
                                                     reports - reports_before));
    end
    $display("[%0d] writes: a write report held off until its pass has ended", cycle);
    begin
      int reports_before;
      int results_before;
      longint unblocked;
      longint report_taken;
      ready_always = 1'b1;
      wait_results(1);
      ready_blocked = 1'b1;
      table_write_access($urandom_range(0, ENTRIES - 1), {$urandom, $urandom});
      wait_cycles(PASS_LIMIT + 100);
      check(msg_valid && msg.write, "write report not offered while the crossing is held off");
      reports_before = reports;
      results_before = results;
      ready_blocked = 1'b0;
      unblocked = cycle;
      while (reports == reports_before && cycle < unblocked + 100) @(posedge clk);
      report_taken = cycle;
      while (results == results_before && cycle < report_taken + 100) @(posedge clk);
      check(reports == reports_before + 1 && results == results_before + 1 &&
                offer_since - report_taken <= REPORT_TO_RESULT,
            $sformatf("result of the ended pass offered %0d cycles after its write report", offer_since - report_taken));
      report_before_result++;
    end

    ready_always = 1'b1;
    measure = 1'b1;
    wait_results(3);
    measure = 1'b0;
  endtask

  task automatic test_epoch();
    test_name = "epoch";
    ready_always = 1'b0;
    for (int round = 0; round < 8; round++) begin
      wait_cycles(round % 2 == 0 ? $urandom_range(5, 300) : $urandom_range(PASS_LIMIT, 2 * PASS_LIMIT));
      $display("[%0d] epoch: restart level to %0d", cycle, !epoch);
      @(posedge clk);
      epoch <= !epoch;
      if (round == 5) begin
        wait_cycles($urandom_range(1, 20));
        table_write_access($urandom_range(0, ENTRIES - 1), {$urandom, $urandom});
      end
    end
    wait_results(3);

    $display("[%0d] epoch: restart level changed while the crossing holds a result", cycle);
    begin
      int results_before;
      results_before = results;
      while (results == results_before) @(posedge clk);
      epoch <= !epoch;
    end
    wait_results(2);
  endtask

  task automatic test_soft_reset();
    test_name = "soft_reset";
    ready_always = 1'b0;
    for (int round = 0; round < 5; round++) begin
      wait_cycles($urandom_range(100, 2 * PASS_LIMIT));
      if (round % 2 == 1) table_write_access($urandom_range(0, ENTRIES - 1), {$urandom, $urandom});
      if (round == 3) begin
        int waited;
        waited = 0;
        while (!(msg_valid && !msg_ready) && waited < 20 * PASS_LIMIT) begin
          @(posedge clk);
          waited++;
        end
      end
      $display("[%0d] soft_reset: core soft reset%s", cycle, report_owed ? " with a write report pending" : "");
      soft_reset($urandom_range(1, 12));
    end
    $display("[%0d] soft_reset: an offered result withdrawn by a core soft reset", cycle);
    begin
      int dropped_before;
      dropped_before = dropped;
      hold_offered_result();
      soft_reset($urandom_range(1, 12));
      wait_cycles(2);
      check(dropped == dropped_before + 1, "offered result not withdrawn by a core soft reset");
      ready_blocked = 1'b0;
    end

    // The old epoch result may be withdrawn or taken; the checks above accept either
    $display("[%0d] soft_reset: an epoch change while a result is offered", cycle);
    hold_offered_result();
    @(posedge clk);
    epoch <= !epoch;
    wait_cycles(EPOCH_LATENCY + 4);
    ready_blocked = 1'b0;
    wait_results(3);
  endtask

  // Hold off the crossing until a result is offered
  task automatic hold_offered_result();
    ready_blocked = 1'b1;
    wait_cycles(2);
    while (!(msg_valid && !msg.write)) @(posedge clk);
    wait_cycles(3);
  endtask

  // Stream, indirect accesses and a statistics run while the scan runs
  task automatic test_traffic();
    int resolution;
    chmask_t mask;
    ind_rsp_t answer;
    int base;
    test_name = "traffic";
    ready_always = 1'b0;
    ready_percent = 70;
    resolution = $urandom_range(RES_MIN, RES_MAX);
    $display("[%0d] traffic: columns at resolution %0d with reads and writes between them", cycle, resolution);
    push_config(resolution);
    for (int column = 0; column < 30; column++) begin
      push_column(column % 3 == 0 ? all_channels() : chmask_t'({$urandom, $urandom}) & all_channels(), -1);
      if (column % 5 == 2) begin
        table_write_access($urandom_range(0, ENTRIES - 1), {$urandom, $urandom});
        table_read_access($urandom_range(0, ENTRIES - 1));
      end
      if (column % 7 == 3) access(1'b0, IND_CORE_COUNTERS, $urandom_range(0, 5), '0, answer);
    end
    wait_source();
    wait_results(1);

    $display("[%0d] traffic: statistics run of K 4 on the low gain", cycle);
    mask = chmask_t'({$urandom, $urandom}) & all_channels();
    mask[0] = 1'b1;
    base = 16 * $urandom_range(1, 100);
    start_statistics(mask, base, resolution, 4);
    for (int column = 0; column < 18; column++) push_column(mask, base);
    wait_source();
    wait_statistics();
    wait_results(2);
    for (int round = 0; round < 4; round++) table_read_access($urandom_range(0, CHANNELS - 1));

    // Columns back to back, without the ramp time between them, are more than the chip can drain
    $display("[%0d] traffic: statistics run of K 5 with the stream at its full rate", cycle);
    ready_always = 1'b1;
    ready_percent = 100;
    valid_percent = 100;
    base = 16 * $urandom_range(1, 100);
    start_statistics(all_channels(), base, resolution, 5);
    load_on = 1'b1;
    fork
      while (load_on) begin
        if (source.size() < 2 * (CHANNELS + 2)) push_column(all_channels(), base);
        @(posedge clk);
      end
    join_none
    measure_load = 1'b1;
    wait_statistics();
    wait_results(2);
    measure_load = 1'b0;
    load_on = 1'b0;
    wait_source();
    valid_percent = 80;
    for (int round = 0; round < 4; round++) table_read_access($urandom_range(0, CHANNELS - 1));
    ready_percent = 100;
  endtask

  // Statistics run on the low gain, with the entries its finalization will write
  task automatic start_statistics(chmask_t mask, int base, int resolution, int k);
    ind_rsp_t answer;
    access(1'b1, IND_STATISTICS, STAT_MASK, 64'(mask), answer);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (mask[channel]) begin
        ped_entry_t entry;
        entry = ped_entry_t'(model_table[channel]);
        entry.ped = PED_W'(16 * (base + 16 * channel));
        entry.rms = '0;
        entry.thr = entry.ped;
        entry.res_tag = res_t'(resolution - RES_MIN);
        writes_due.push_back('{index: channel, data: 64'(entry)});
        finalize_left++;
      end
    end
    finalize_from = -1;
    access(1'b1, IND_STATISTICS, STAT_CONTROL, 64'(12'h100 | k), answer);
  endtask

  // Poll the statistics status until the run is done and finalized
  task automatic wait_statistics();
    ind_rsp_t answer;
    logic [63:0] status;
    int polls;
    polls = 0;
    do begin
      wait_cycles(50);
      access(1'b0, IND_STATISTICS, STAT_CONTROL, '0, answer);
      status = answer.data;
      polls++;
    end while (status[0] && polls < 400);
    check(!status[0] && status[1], $sformatf("statistics run not done, status 0x%0h", status));
    wait_cycles(200);
    check(finalize_left == 0, $sformatf("finalization left %0d entries unwritten", finalize_left));
    finalize_from = -1;
  endtask

  task automatic test_hard_reset();
    test_name = "hard_reset";
    ready_always = 1'b0;
    wait_cycles($urandom_range(100, PASS_LIMIT));
    table_write_access($urandom_range(0, ENTRIES - 1), {$urandom, $urandom});
    $display("[%0d] hard_reset: i_rst_n with a write report pending, then the default fill", cycle);
    hard_reset();
    wait_results(3);

    $display("[%0d] hard_reset: i_rst_n in mid-pass", cycle);
    ready_always = 1'b1;
    wait_results(1);
    wait_cycles(PASS_LIMIT / 2);
    hard_reset();
    wait_results(2);
  endtask

  // ---------------------------------------------------------------------------
  // Main

  initial begin
    string tests;
    $timeformat(-9, 1, " ns", 12);
    if (!$value$plusargs("test=%s", tests)) tests = "all";
    $display("tb_tabcrc: %s build, %0d channels, image %0d bytes, idle pass limit %0d core cycles",
             TRAIN ? "train" : "continuous", CHANNELS, IMAGE_BYTES, PASS_LIMIT);
    check(standard_check == 32'hCBF4_3926, $sformatf("model CRC-32 of \"123456789\" 0x%08h", standard_check));
    foreach (model_table[index]) model_table[index] = '0;
    foreach (model_tp[word]) model_tp[word] = '0;
    hard_reset();
    test_idle();
    if (tests == "all" || tests == "writes") test_writes();
    if (tests == "all" || tests == "epoch") test_epoch();
    if (tests == "all" || tests == "soft_reset") test_soft_reset();
    if (tests == "all" || tests == "traffic") test_traffic();
    if (tests == "all" || tests == "hard_reset") test_hard_reset();
    wait_cycles(20);
    check(writes_due.size() == 0, $sformatf("%0d table writes never seen", writes_due.size()));
    $display("tb_tabcrc: figure table pass, port idle, %s build: %0d core cycles at most over %0d passes (specification: at most %0d)",
             TRAIN ? "train" : "continuous", interval_max, idle_passes, PASS_LIMIT);
    if (load_passes > 0) begin
      $display("tb_tabcrc: figure table pass, stream at full rate and a statistics run, %s build: %0d core cycles at most over %0d passes",
               TRAIN ? "train" : "continuous", load_max, load_passes);
    end
    $display("  cover tab_wait_stream: %0d", waits_behind[USER_STREAM]);
    $display("  cover tab_wait_stats: %0d", waits_behind[USER_STATS]);
    $display("  cover tab_wait_indirect: %0d", waits_behind[USER_INDIRECT]);
    $display("  cover tab_wait_fill: %0d", waits_behind[USER_FILL]);
    $display("  cover tab_sreset_mid_pass: %0d", sreset_mid_pass);
    $display("  cover tab_reset_mid_pass: %0d", reset_mid_pass);
    $display("  cover tab_restart_in_flight: %0d", restart_in_flight);
    $display("  cover tab_report_before_result: %0d", report_before_result);
    $display("  cover tab_reports_merged: %0d", reports_merged);
    $display("  cover tabcrc_results: %0d", results);
    $display("  cover tabcrc_reports: %0d", reports);
    $display("  cover tabcrc_restarts: %0d", restarts);
    $display("  cover tabcrc_dropped: %0d", dropped);
    $display("  cover tabcrc_old_epoch_taken: %0d", old_epoch_taken);
    $display("tb_tabcrc: settings scan index past the settings in %0d cycles", tp_index_outside);
    $display("tb_tabcrc: %0d checks, %0d results, %0d write reports", checks, results, reports);
    if (errors == 0) begin
      $display("PASS: tb_tabcrc %s %s", TRAIN ? "train" : "continuous", tests);
      $finish;
    end else begin
      $fatal(1, "FAIL: tb_tabcrc %s %s, %0d errors", TRAIN ? "train" : "continuous", tests, errors);
    end
  end

endmodule
