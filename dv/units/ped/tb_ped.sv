// Pedestal unit testbench

`timescale 1ps / 1ps

module tb_ped #(
    parameter gr_pkg::build_e BUILD = gr_pkg::BUILD_CONT,
    parameter int CHANNELS = 64
);
  import gr_pkg::*;

  localparam int PERIOD = 2604;
  localparam int ENTRIES = GAINS * CHANNELS;
  localparam int WATCHDOG_CYCLES = 4_000_000;
  localparam int CHANNEL_W = $bits(core_channel_t);
  localparam string STIMULUS = "dv/tests/cases/ped_stats_k10.stim";

  logic clk;
  logic rst_n;
  logic hard_rst_n;
  logic in_valid;
  logic in_ready;
  core_ent_t in_data;
  logic out_valid;
  logic out_ready;
  core_ent_t out_data;
  logic abort;
  logic mreq_valid;
  ind_req_t mreq_data;
  logic mrsp_valid;
  ind_rsp_t mrsp_data;
  logic evt_built;
  logic evt_truncated;
  logic cnt_stale;
  logic scan_req;
  logic [PED_INDEX_W-1:0] scan_index;
  logic scan_valid;
  logic [PED_ENTRY_W-1:0] scan_data;
  logic table_write;

  // Loop bounds kept in variables, so that Verilator does not unroll the stimulus loops
  int channel_count = CHANNELS;
  int entry_count = ENTRIES;
  int counter_count = CCNT_COUNT;

  // Knobs
  int ready_percent;
  int valid_percent;
  bit pulse_enable;

  // Stream model
  core_ent_t source_queue[$];
  core_ent_t expect_queue[$];
  logic [63:0] model_table[ENTRIES];
  logic [GAINS-1:0] model_sub;
  logic [GAINS-1:0] model_sup;
  res_t model_res;
  gain_mode_e model_mode;
  bit model_in_column;
  bit column_stale;
  longint model_counter[CCNT_COUNT];
  longint counter_history[3][CCNT_COUNT];
  longint counter_slack[CCNT_COUNT];
  int column_ends;
  bit last_was_channel;
  int stale_columns;
  int stale_expected;

  // Statistics model
  bit run_active;
  int run_k;
  bit run_gain;
  res_t run_res;
  chmask_t run_mask;
  chmask_t model_mask;
  chmask_t model_unfilled;
  bit model_aborted;
  bit model_res_abort;
  bit model_mode_abort;
  bit model_done;
  int model_k;
  bit model_gain;
  int bucket_count[CHANNELS];
  longint bucket_sum[CHANNELS];
  longint bucket_sqsum[CHANNELS];
  bit finalize_pending;

  // Mailbox bookkeeping
  bit mb_busy;
  bit mb_answered;
  ind_req_t mb_request;
  ind_rsp_t mb_answer;
  bit mb_in_column;
  int mb_column_ends;

  // Gain mode of the CONFIG entries pushed, and how the modes are drawn
  gain_mode_e config_mode;
  gain_mode_e stream_mode;
  bit random_modes;
  int samples_by_mode[4];
  int other_samples;
  int mode_aborts;

  int errors;
  int checked;
  longint cycle;

  // ---------------------------------------------------------------------------
  // Clock, watchdog and device

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WATCHDOG_CYCLES)) begin
      $error("watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
      $display("FAIL: tb_ped watchdog");
      $finish;
    end
  end

  gr_ped #(
      .BUILD   (BUILD),
      .CHANNELS(CHANNELS)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_hard_rst_n   (hard_rst_n),
      .i_c_valid      (in_valid),
      .o_c_ready      (in_ready),
      .i_c_data       (in_data),
      .o_c_valid      (out_valid),
      .i_c_ready      (out_ready),
      .o_c_data       (out_data),
      .i_abort        (abort),
      .i_mreq_valid   (mreq_valid),
      .i_mreq_data    (mreq_data),
      .o_mrsp_valid   (mrsp_valid),
      .o_mrsp_data    (mrsp_data),
      .i_evt_built    (evt_built),
      .i_evt_truncated(evt_truncated),
      .o_cnt_stale    (cnt_stale),
      .i_scan_req     (scan_req),
      .i_scan_index   (scan_index),
      .o_scan_valid   (scan_valid),
      .o_scan_data    (scan_data),
      .o_table_write  (table_write)
  );

  // ---------------------------------------------------------------------------
  // Stream source and flow control

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      in_valid <= 1'b0;
    end else begin
      if (in_valid && in_ready) begin
        void'(source_queue.pop_front());
      end
      if (in_valid && !in_ready) begin
        in_valid <= 1'b1;
      end else if (source_queue.size() > 0 && $urandom_range(99) < valid_percent) begin
        in_valid <= 1'b1;
        in_data  <= source_queue[0];
      end else begin
        in_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    out_ready <= ($urandom_range(99) < ready_percent);
    evt_built <= pulse_enable && !mb_busy && ($urandom_range(99) < 3);
    evt_truncated <= pulse_enable && !mb_busy && ($urandom_range(99) < 2);
  end

  // ---------------------------------------------------------------------------
  // Model of the specification

  function automatic int table_index(logic gain, ch_t channel);
    return int'(gain) * CHANNELS + int'(channel);
  endfunction

  function automatic longint integer_root(longint value);
    longint root;
    root = longint'($sqrt(real'(value)));
    while (root * root > value) root--;
    while ((root + 1) * (root + 1) <= value) root++;
    return root;
  endfunction

  // Finalize every full bucket as the specification gives it
  task automatic model_finalize();
    int samples;
    samples = 1 << run_k;
    for (int channel = 0; channel < channel_count; channel++) begin
      if (run_mask[channel] && bucket_count[channel] == samples) begin
        ped_entry_t entry;
        longint ped;
        longint variance;
        longint rms;
        longint thr;
        int index;
        index = table_index(run_gain, ch_t'(channel));
        entry = ped_entry_t'(model_table[index]);
        ped = (16 * bucket_sum[channel] + (longint'(1) << (run_k - 1))) >>> run_k;
        variance = ((longint'(samples) * bucket_sqsum[channel] - bucket_sum[channel] * bucket_sum[channel])
                    * 256) >>> (2 * run_k);
        rms = integer_root(variance);
        thr = ped + ((longint'(entry.nsig) * rms) >>> 2);
        if (thr > 65535) begin
          thr = 65535;
        end
        entry.res_tag = run_res;
        entry.ped = PED_W'(ped);
        entry.rms = PED_W'(rms);
        entry.thr = PED_W'(thr);
        model_table[index] = 64'(entry);
        model_writes++;
      end
    end
    finalize_pending = 1'b0;
    model_done = 1'b1;
  endtask

  task automatic model_stop(bit aborted, bit by_resolution, bit by_mode = 1'b0);
    run_active = 1'b0;
    model_aborted = aborted;
    model_res_abort = by_resolution;
    model_mode_abort = by_mode;
    model_unfilled = '0;
    for (int channel = 0; channel < channel_count; channel++) begin
      if (run_mask[channel] && bucket_count[channel] < (1 << run_k)) begin
        model_unfilled[channel] = 1'b1;
      end
    end
    finalize_pending = 1'b1;
    if (!model_in_column) begin
      model_finalize();
    end
  endtask

  function automatic bit all_full();
    for (int channel = 0; channel < channel_count; channel++) begin
      if (run_mask[channel] && bucket_count[channel] < (1 << run_k)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Take one accepted entry into the model and queue what must come out
  task automatic model_input(core_ent_t entry);
    core_ent_t expected;
    expected = entry;
    case (entry.tag)
      CORE_CONFIG: begin
        ent_config_t config_entry;
        config_entry = ent_config_t'(entry.payload);
        if (run_active && (config_entry.cfg.res_code != model_res
                           || config_entry.cfg.gain_mode != model_mode)) begin
          model_stop(1'b1, config_entry.cfg.res_code != model_res,
                     config_entry.cfg.gain_mode != model_mode);
          mode_aborts += int'(config_entry.cfg.gain_mode != model_mode);
        end
        model_sub  = config_entry.cfg.ped_sub_en;
        model_sup  = config_entry.cfg.ped_sup_en;
        model_res  = config_entry.cfg.res_code;
        model_mode = config_entry.cfg.gain_mode;
        expect_queue.push_back(expected);
      end
      CORE_COLUMN: begin
        model_in_column = 1'b1;
        column_stale = 1'b0;
        expect_queue.push_back(expected);
      end
      CORE_COL_END: begin
        model_in_column = 1'b0;
        expected.payload[COL_END_STALE] = entry.payload[COL_END_STALE] | column_stale;
        model_counter[CCNT_COLUMNS]++;
        column_ends++;
        expect_queue.push_back(expected);
        if (finalize_pending) begin
          model_finalize();
        end
      end
      CORE_CHANNEL: begin
        core_channel_t channel_word;
        ped_entry_t table_entry;
        logic sub;
        logic sup;
        logic drop;
        logic stale;
        int charge;
        int difference;
        channel_word = core_channel_t'(entry.payload[CHANNEL_W-1:0]);
        table_entry = ped_entry_t'(model_table[table_index(channel_word.gain, channel_word.ch)]);
        sub = model_sub[channel_word.gain];
        sup = model_sup[channel_word.gain];
        charge = int'(channel_word.charge);
        difference = 16 * charge - int'(table_entry.ped);
        if (difference < 0) begin
          difference = 0;
        end
        drop = sup && (16 * charge <= int'(table_entry.thr));
        stale = (sub || sup) && table_entry.res_tag != RES_TAG_ANY
            && table_entry.res_tag != model_res;
        if (sub) begin
          channel_word.charge = code_t'((difference + 8) >> 4);
        end
        channel_word.ped_stale = stale;
        if (BUILD == BUILD_TRAIN && drop) begin
          channel_word.charge = '0;
          channel_word.time_code = '0;
          channel_word.hit = 1'b0;
        end
        column_stale |= stale;
        if (channel_word.timeout) model_counter[CCNT_TIMEOUTS]++;
        if (channel_word.stuck) model_counter[CCNT_STUCK]++;
        if (stale) model_counter[CCNT_PED_STALE]++;
        expected.payload = PAYLOAD_W'(channel_word);
        if (!(BUILD == BUILD_CONT && drop)) begin
          expect_queue.push_back(expected);
        end

        // Sample the raw code of the run's gain into its bucket. In EXTERNAL only a channel whose
        // gain bit is the run's gain is taken. A dual mode takes the other code where the other
        // gain was picked.
        if (run_active && run_mask[channel_word.ch] && bucket_count[channel_word.ch] < (1 << run_k)
            && (channel_word.gain == run_gain || model_mode != GAIN_MODE_EXTERNAL)) begin
          int sample_code;
          sample_code = (channel_word.gain == run_gain) ? charge : int'(channel_word.other_code);
          other_samples += int'(channel_word.gain != run_gain);
          samples_by_mode[int'(model_mode)]++;
          bucket_count[channel_word.ch]++;
          bucket_sum[channel_word.ch] += sample_code;
          bucket_sqsum[channel_word.ch] += longint'(sample_code) * sample_code;
          if (all_full()) begin
            model_stop(1'b0, 1'b0);
          end
        end
      end
      default: expect_queue.push_back(expected);
    endcase
  endtask

  // Apply an answered access to the model and check its data
  task automatic model_answer(ind_req_t request, ind_rsp_t answer);
    logic expect_error;
    logic [63:0] expect_data;
    int index;
    index = int'(request.index);
    expect_error = 1'b0;
    expect_data = request.write ? request.data : '0;
    case (request.target)
      IND_PED_TABLE: begin
        if (index >= entry_count) begin
          expect_error = 1'b1;
        end else if (request.write) begin
          model_table[index] = request.data;
          model_writes++;
        end else begin
          expect_data = model_table[index];
        end
      end
      IND_CORE_COUNTERS: begin
        if (index >= counter_count) begin
          expect_error = 1'b1;
        end else if (request.write) begin
          model_counter[index] = 0;
        end else if (counter_slack[index] > 0 && longint'(answer.data) <= model_counter[index]
                     && longint'(answer.data) >= model_counter[index] - counter_slack[index]) begin
          // Entries in flight at an abort or soft reset may or may not have been counted
          model_counter[index] = longint'(answer.data);
          counter_slack[index] = 0;
          expect_data = answer.data;
        end else begin
          expect_data = 64'(model_counter[index] > 64'hFFFF_FFFF ? 64'hFFFF_FFFF : model_counter[index]);
        end
      end
      IND_STATISTICS: begin
        if (index == STAT_CONTROL) begin
          if (request.write) begin
            int k_value;
            k_value = int'(request.data[3:0]);
            k_value = (k_value < 4) ? 4 : (k_value > 10) ? 10 : k_value;
            if (!run_active && !finalize_pending) begin
              model_k = k_value;
              model_gain = request.data[4];
              if (request.data[8]) begin
                run_active = 1'b1;
                run_k = k_value;
                run_gain = request.data[4];
                run_res = (model_res > 3'd4) ? 3'd4 : model_res;
                run_mask = model_mask;
                model_done = 1'b0;
                model_aborted = 1'b0;
                model_res_abort = 1'b0;
                model_mode_abort = 1'b0;
                model_unfilled = '0;
                for (int channel = 0; channel < channel_count; channel++) begin
                  bucket_count[channel] = 0;
                  bucket_sum[channel]   = 0;
                  bucket_sqsum[channel] = 0;
                end
                if (all_full()) begin
                  model_stop(1'b0, 1'b0);
                end
              end
            end else if (run_active && request.data[9]) begin
              model_stop(1'b1, 1'b0);
            end
          end else begin
            expect_data = '0;
            expect_data[0] = run_active || finalize_pending;
            expect_data[1] = model_done;
            expect_data[2] = model_aborted;
            expect_data[3] = model_res_abort;
            expect_data[7:4] = 4'(model_k);
            expect_data[8] = model_gain;
            expect_data[9] = model_mode_abort;
          end
        end else if (index == STAT_MASK) begin
          if (request.write) begin
            model_mask = request.data & chmask_t'((65'd1 << CHANNELS) - 65'd1);
          end else begin
            expect_data = model_mask;
          end
        end else if (index == STAT_UNFILLED && !request.write) begin
          expect_data = model_unfilled;
        end else begin
          expect_error = 1'b1;
        end
      end
      default: expect_error = 1'b1;
    endcase
    if (expect_error) begin
      expect_data = '0;
    end
    if (answer.error != expect_error || answer.data != expect_data) begin
      $error("access %s target %0d index %0d: error %0d data %h, expected error %0d data %h",
             request.write ? "write" : "read", request.target, index, answer.error, answer.data,
             expect_error, expect_data);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Table scan and writes

  int model_writes;
  int table_writes;
  longint last_table_write;
  bit scan_req_q;
  bit rst_q;
  bit hard_q;
  bit channel_q;
  bit port_free_q;
  bit scan_open_q;
  longint statistics_seen;
  logic [PED_INDEX_W-1:0] scan_index_q;
  int scan_seed = 7;
  int scans_served;
  int scans_due;
  int scans_checked;

  // Draw from a generator of its own, so that the stimulus keeps its sequence
  function automatic int scan_draw(int limit);
    return ($random(scan_seed) & 32'h7fff_ffff) % limit;
  endfunction

  // Check each answer against the table once the model and the unit have made
  // the same writes, then hold a request until it is answered. The outputs seen
  // at an edge come from the state after the edge before, and mean nothing
  // before the first reset edge.
  task automatic check_scan();
    bit channel_taken;
    channel_taken = in_valid && in_ready && in_data.tag == CORE_CHANNEL;
    if (run_active || finalize_pending) statistics_seen = cycle;

    // Expect an answer to a request held through a cycle with the table port free
    if (scan_open_q && port_free_q) begin
      scans_due++;
      if (!scan_valid) begin
        $error("scan of entry %0d not answered after a cycle with the table port free", scan_index_q);
        errors++;
      end
    end
    if (scan_valid && cycle > 1) begin
      scans_served++;
      if (!scan_req_q || !rst_q) begin
        $error("scan answered without a request or in reset");
        errors++;
      end else if (model_writes == table_writes && !table_write && cycle - last_table_write > 2 && !mb_busy) begin
        scans_checked++;
        if (scan_data !== model_table[scan_index_q]) begin
          $error("scan of entry %0d gave %h, expected %h", scan_index_q, scan_data, model_table[scan_index_q]);
          errors++;
        end
      end
    end
    if (table_write) begin
      table_writes++;
      last_table_write = cycle;
      if (!hard_q && cycle > 1) begin
        $error("table write in reset");
        errors++;
      end
    end
    if (!rst_n) begin
      scan_req <= 1'b0;
    end else if (scan_valid || !scan_req) begin
      scan_req   <= scan_draw(100) < 70;
      scan_index <= PED_INDEX_W'(scan_draw(entry_count));
    end
    // Take the port as busy for 6,000 cycles after a statistics run, whose
    // finalization reads entries that it does not write, which the ports do not show
    port_free_q = rst_n && hard_rst_n && !abort && !channel_taken && !channel_q && !mb_busy && !mreq_valid &&
        !mrsp_valid && model_writes == table_writes && !table_write && cycle - last_table_write > 2 &&
        cycle - statistics_seen > 6000 && cycle > 1;
    scan_open_q = scan_req && rst_n && !(scan_valid && scan_req_q);
    channel_q = channel_taken;
    scan_req_q = scan_req;
    scan_index_q = scan_index;
    rst_q = rst_n;
    hard_q = hard_rst_n;
  endtask

  // ---------------------------------------------------------------------------
  // Monitor: answers first, then accepted entries, then the output

  always @(posedge clk) begin
    check_scan();
    if (hard_rst_n && rst_n) begin
      if (mreq_valid) begin
        mb_in_column   = model_in_column;
        mb_column_ends = column_ends;
      end
      if (mrsp_valid) begin
        if (!mb_busy) begin
          $error("answer without a request");
          errors++;
        end else begin
          if (mb_in_column && column_ends == mb_column_ends) begin
            $error("access served inside a column");
            errors++;
          end
          model_answer(mb_request, mrsp_data);
          mb_answer   = mrsp_data;
          mb_answered = 1'b1;
        end
      end
      if (evt_built) model_counter[CCNT_EVENTS]++;
      if (evt_truncated) model_counter[CCNT_TRUNCATED]++;
      if (in_valid && in_ready && !abort) begin
        if (run_active && last_was_channel && in_data.tag == CORE_CHANNEL) begin
          $error("two channels in consecutive cycles during a statistics run");
          errors++;
        end
        model_input(in_data);
      end
      last_was_channel   = in_valid && in_ready && !abort && in_data.tag == CORE_CHANNEL;
      counter_history[2] = counter_history[1];
      counter_history[1] = counter_history[0];
      counter_history[0] = model_counter;
      if (out_valid && out_ready && !abort) begin
        core_ent_t expected;
        if (expect_queue.size() == 0) begin
          $error("unexpected output entry, tag %0d", out_data.tag);
          errors++;
        end else begin
          expected = expect_queue.pop_front();
          checked++;
          if (without_other(out_data) != without_other(expected)) begin
            $error("output tag %0d payload %h, expected tag %0d payload %h", out_data.tag,
                   out_data.payload, expected.tag, expected.payload);
            errors++;
          end
          if (expected.tag == CORE_COL_END) begin
            stale_expected += int'(expected.payload[COL_END_STALE]);
            if (stale_columns != stale_expected) begin
              $error("column end after %0d stale-pedestal counts, expected %0d", stale_columns,
                     stale_expected);
              errors++;
              stale_expected = stale_columns;
            end
          end
        end
      end
    end else begin
      last_was_channel = 1'b0;
      if (in_ready) begin
        $error("input ready during reset");
        errors++;
      end
    end
  end

  // The other gain's code serves the statistics only and is not checked at the output
  function automatic core_ent_t without_other(core_ent_t entry);
    core_channel_t channel_word;
    if (entry.tag == CORE_CHANNEL) begin
      channel_word = core_channel_t'(entry.payload[CHANNEL_W-1:0]);
      channel_word.other_code = '0;
      entry.payload[CHANNEL_W-1:0] = channel_word;
    end
    return entry;
  endfunction

  // ---------------------------------------------------------------------------
  // Mailbox

  task automatic access (bit write, ind_target_e target, int index, logic [63:0] data,
                         output ind_rsp_t answer);
    ind_req_t request;
    while (mb_busy) @(posedge clk);
    request.write = write;
    request.target = target;
    request.index = 12'(index);
    request.data = data;
    mb_busy = 1'b1;
    mb_answered = 1'b0;
    mb_request = request;
    mreq_valid <= 1'b1;
    mreq_data  <= request;
    @(posedge clk);
    mreq_valid <= 1'b0;
    while (!mb_answered) @(posedge clk);
    answer  = mb_answer;
    mb_busy = 1'b0;
  endtask

  task automatic write_access(ind_target_e target, int index, logic [63:0] data);
    ind_rsp_t answer;
    access (1'b1, target, index, data, answer);
  endtask

  task automatic read_access(ind_target_e target, int index, output logic [63:0] data);
    ind_rsp_t answer;
    access (1'b0, target, index, '0, answer);
    data = answer.data;
  endtask

  // Poll the statistics status until the run and its finalization are over
  task automatic wait_stats_idle();
    logic [63:0] status;
    int polls;
    polls = 0;
    do begin
      repeat (20) @(posedge clk);
      read_access(IND_STATISTICS, STAT_CONTROL, status);
      polls++;
    end while (status[0] && polls < 2000);
    if (status[0]) begin
      $error("statistics run still busy after %0d status reads", polls);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus

  function automatic logic [63:0] random_entry();
    ped_entry_t entry;
    int pick;
    entry = ped_entry_t'({$urandom, $urandom});
    pick = $urandom_range(3);
    entry.res_tag = (pick == 0) ? RES_TAG_ANY : (pick == 1) ? model_res : res_t'($urandom_range(4));
    entry.ped = PED_W'($urandom_range(40000));
    entry.thr = PED_W'($urandom_range(50000));
    return 64'(entry);
  endfunction

  task automatic push_config(logic [GAINS-1:0] sub, logic [GAINS-1:0] sup, int resolution);
    ent_config_t config_entry;
    core_ent_t   entry;
    config_entry = ent_config_t'({5{$urandom}});
    config_entry.pad = '0;
    config_entry.cfg.ped_sub_en = sub;
    config_entry.cfg.ped_sup_en = sup;
    config_entry.cfg.res_code = res_t'(resolution - RES_MIN);
    if (random_modes) begin
      config_mode = gain_mode_e'($urandom_range(3));
    end
    config_entry.cfg.gain_mode = config_mode;
    stream_mode = config_mode;
    entry.tag = CORE_CONFIG;
    entry.payload = PAYLOAD_W'(config_entry);
    source_queue.push_back(entry);
  endtask

  task automatic push_event();
    core_ent_t entry;
    entry.tag = CORE_EVENT;
    entry.payload = PAYLOAD_W'({5{$urandom}});
    source_queue.push_back(entry);
  endtask

  // Code near the pedestal or threshold of its entry, or anywhere
  function automatic code_t pick_code(logic gain, int channel, int resolution);
    ped_entry_t entry;
    int code;
    int step;
    entry = ped_entry_t'(model_table[table_index(gain, ch_t'(channel))]);
    step  = 1 << (RES_MAX - resolution);
    case ($urandom_range(
        3
    ))
      0: code = int'(entry.thr) / 16 + $urandom_range(4) - 2;
      1: code = int'(entry.ped) / 16 + $urandom_range(4) - 2;
      default: code = $urandom_range(4095);
    endcase
    code = (code < 0) ? 0 : (code > 4095) ? 4095 : code;
    return code_t'(code / step * step);
  endfunction

  // Push a column; codes come from the array when given, else at random
  task automatic push_column(chmask_t present, chmask_t gains, int resolution, bit use_codes,
                             int codes[]);
    core_ent_t   entry;
    ent_column_t column_entry;
    column_entry = ent_column_t'({5{$urandom}});
    column_entry.hit = {$urandom, $urandom};
    column_entry.gain = gains;
    entry.tag = CORE_COLUMN;
    entry.payload = PAYLOAD_W'(column_entry);
    source_queue.push_back(entry);
    for (int channel = 0; channel < channel_count; channel++) begin
      if (present[channel]) begin
        core_channel_t channel_word;
        channel_word.ch = ch_t'(channel);
        channel_word.hit = column_entry.hit[channel];
        channel_word.gain = gains[channel];
        channel_word.charge = use_codes ? code_t'(codes[channel]) :
            pick_code(gains[channel], channel, resolution);
        channel_word.other_code = (stream_mode == GAIN_MODE_EXTERNAL) ? '0 :
            pick_code(!gains[channel], channel, resolution);
        channel_word.time_code = code_t'($urandom);
        channel_word.timeout = ($urandom_range(99) < 3);
        channel_word.stuck = ($urandom_range(99) < 3);
        channel_word.ped_stale = 1'b0;
        entry.tag = CORE_CHANNEL;
        entry.payload = PAYLOAD_W'(channel_word);
        source_queue.push_back(entry);
      end
    end
    entry.tag = CORE_COL_END;
    entry.payload = '0;
    entry.payload[COL_W-1:0] = column_entry.col;
    entry.payload[COL_END_TIMEOUT] = 1'($urandom);
    entry.payload[COL_END_STUCK] = 1'($urandom);
    source_queue.push_back(entry);
  endtask

  function automatic chmask_t random_mask(int percent);
    chmask_t mask;
    mask = '0;
    for (int channel = 0; channel < channel_count; channel++) begin
      mask[channel] = ($urandom_range(99) < percent);
    end
    return mask;
  endfunction

  function automatic chmask_t all_channels();
    return chmask_t'((65'd1 << CHANNELS) - 65'd1);
  endfunction

  task automatic wait_source(int limit);
    while (source_queue.size() > limit) @(posedge clk);
  endtask

  task automatic wait_drained();
    while (source_queue.size() != 0 || expect_queue.size() != 0 || in_valid) @(posedge clk);
    repeat (8) @(posedge clk);
    if (expect_queue.size() != 0) begin
      $error("%0d expected entries never came out", expect_queue.size());
      errors++;
    end
  endtask

  // Compare every table entry with the model
  task automatic check_table(string when);
    logic [63:0] data;
    int mismatches;
    mismatches = 0;
    for (int index = 0; index < entry_count; index++) begin
      read_access(IND_PED_TABLE, index, data);
      if (data != model_table[index]) begin
        mismatches++;
      end
    end
    if (mismatches != 0) begin
      $error("%s: %0d table entries differ from the model", when, mismatches);
      errors++;
    end
  endtask

  task automatic check_counters();
    logic [63:0] data;
    for (int index = 0; index < counter_count; index++) begin
      read_access(IND_CORE_COUNTERS, index, data);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Resets

  task automatic hard_reset();
    hard_rst_n <= 1'b0;
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    hard_rst_n <= 1'b1;
    rst_n <= 1'b1;
    source_queue.delete();
    expect_queue.delete();
    for (int index = 0; index < entry_count; index++) begin
      model_table[index] = 64'(PED_ENTRY_RESET);
    end
    model_writes = entry_count;
    table_writes = 0;
    for (int index = 0; index < counter_count; index++) begin
      model_counter[index] = 0;
      counter_slack[index] = 0;
    end
    counter_history[0] = model_counter;
    counter_history[1] = model_counter;
    counter_history[2] = model_counter;
    model_sub = CORE_CFG_RESET.ped_sub_en;
    model_sup = CORE_CFG_RESET.ped_sup_en;
    model_res = CORE_CFG_RESET.res_code;
    model_mode = CORE_CFG_RESET.gain_mode;
    model_in_column = 1'b0;
    run_active = 1'b0;
    finalize_pending = 1'b0;
    model_mask = '0;
    model_unfilled = '0;
    model_aborted = 1'b0;
    model_res_abort = 1'b0;
    model_mode_abort = 1'b0;
    model_done = 1'b0;
    model_k = 4;
    model_gain = 1'b0;

    // Expect the port held while the table is written
    for (int index = 0; index < entry_count; index++) begin
      @(posedge clk);
      if (in_ready) begin
        $error("input ready %0d cycles after the hard reset, during table initialization", index);
        errors++;
      end
    end
    repeat (4) @(posedge clk);
    if (!in_ready) begin
      $error("input not ready after table initialization");
      errors++;
    end
  endtask

  // Count the stale-pedestal pulses, never during an abort or a reset
  always @(posedge clk) begin
    if (cnt_stale) begin
      if (!rst_n || abort) begin
        $error("stale-pedestal count during %s", abort ? "an abort" : "a reset");
        errors++;
      end
      stale_columns++;
    end
  end

  // Allow the counts of entries accepted in the last cycles to be lost
  task automatic allow_lost_counts();
    for (int index = 0; index < counter_count; index++) begin
      counter_slack[index] = model_counter[index] - counter_history[2][index];
    end
  endtask

  task automatic soft_reset();
    @(negedge clk);
    rst_n = 1'b0;
    allow_lost_counts();
    source_queue.delete();
    expect_queue.delete();
    model_sub = CORE_CFG_RESET.ped_sub_en;
    model_sup = CORE_CFG_RESET.ped_sup_en;
    model_res = CORE_CFG_RESET.res_code;
    model_mode = CORE_CFG_RESET.gain_mode;
    model_in_column = 1'b0;
    if (run_active) begin
      model_stop(1'b1, 1'b0);
    end
    repeat ($urandom_range(6, 2)) @(posedge clk);
    stale_expected = stale_columns;
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic do_abort();
    @(negedge clk);
    abort = 1'b1;
    allow_lost_counts();
    source_queue.delete();
    expect_queue.delete();
    model_in_column = 1'b0;
    if (finalize_pending) begin
      model_finalize();
    end
    repeat ($urandom_range(6, 2)) @(posedge clk);
    #1;
    if (out_valid) begin
      $error("output valid after abort");
      errors++;
    end
    stale_expected = stale_columns;
    abort = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Tests

  task automatic test_init();
    logic [63:0] data;
    int mismatches;
    $display("table initialization after the hard reset");
    mismatches = 0;
    for (int index = 0; index < entry_count; index++) begin
      read_access(IND_PED_TABLE, index, data);
      if (data != 64'(PED_ENTRY_RESET)) begin
        mismatches++;
      end
    end
    if (mismatches != 0) begin
      $error("%0d entries not at their reset value", mismatches);
      errors++;
    end
  endtask

  task automatic test_stream(int columns);
    int dummy[];
    int resolution;
    $display("subtraction and suppression: %0d columns with random entries and settings", columns);
    for (int index = 0; index < entry_count; index++) begin
      write_access(IND_PED_TABLE, index, random_entry());
    end
    resolution   = 12;
    pulse_enable = 1'b1;
    fork
      begin
        for (int column = 0; column < columns; column++) begin
          if (column % 8 == 0) begin
            resolution = $urandom_range(RES_MAX, RES_MIN);
            push_config(2'($urandom), 2'($urandom), resolution);
          end
          if (column % 3 == 0) begin
            push_event();
          end
          push_column(random_mask(80), random_mask(50), resolution, 1'b0, dummy);
          wait_source(40);
          if (column % 20 == 19) begin
            $display("  %0d columns queued, %0d entries checked", column + 1, checked);
          end
        end
      end
      begin
        // Access the table and counters meanwhile; each is served between columns
        for (int access_index = 0; access_index < columns / 2; access_index++) begin
          logic [63:0] data;
          int index;
          repeat ($urandom_range(60, 5)) @(posedge clk);
          index = $urandom_range(entry_count - 1);
          case ($urandom_range(
              4
          ))
            0: write_access(IND_PED_TABLE, index, random_entry());
            1: read_access(IND_PED_TABLE, index, data);
            2: read_access(IND_CORE_COUNTERS, $urandom_range(counter_count - 1), data);
            3: read_access(IND_STATISTICS, STAT_CONTROL, data);
            default: write_access(IND_PED_TABLE, index, random_entry());
          endcase
        end
      end
    join
    wait_drained();
    pulse_enable = 1'b0;
    repeat (4) @(posedge clk);
    check_counters();
    check_table("after the stream test");

    $display("indirect errors and counter clear");
    begin
      ind_rsp_t answer;
      access (1'b0, ind_target_e'(4'd5), 0, '0, answer);
      access (1'b0, IND_PED_TABLE, entry_count, '0, answer);
      access (1'b1, IND_CORE_COUNTERS, counter_count, '0, answer);
      access (1'b0, IND_STATISTICS, 3, '0, answer);
      access (1'b1, IND_STATISTICS, STAT_UNFILLED, '1, answer);
      for (int index = 0; index < counter_count; index++) begin
        write_access(IND_CORE_COUNTERS, index, '1);
      end
      check_counters();
    end
  endtask

  // Statistics over the stimulus file, against NumPy
  task automatic test_precision();
    int file;
    int file_channels;
    int events;
    int k_value;
    int gain;
    int nsig;
    int res_code;
    longint numpy_mean[64];
    longint numpy_std[64];
    int file_ped[64];
    int file_rms[64];
    int file_thr[64];
    int codes[];
    string header;
    real worst_mean;
    real worst_rms;
    real mean_tolerance;
    real rms_tolerance;
    int worst_mean_channel;
    int worst_rms_channel;
    int used;
    chmask_t gains;

    file = $fopen(STIMULUS, "r");
    if (file == 0) begin
      $error("cannot open %s", STIMULUS);
      errors++;
      return;
    end
    void'($fgets(header, file));
    used = $fscanf(file, "%d %d %d %d %d %d", file_channels, events, k_value, gain, nsig, res_code);
    $display("statistics: %0d events, K = %0d, gain %0d, %0d of %0d channels of %s", events,
             k_value, gain, channel_count, file_channels, STIMULUS);
    for (int channel = 0; channel < file_channels; channel++) begin
      used = $fscanf(
          file,
          "%d %d %d %d %d",
          numpy_mean[channel],
          numpy_std[channel],
          file_ped[channel],
          file_rms[channel],
          file_thr[channel]
      );
    end

    push_config(2'b00, 2'b00, RES_MIN + res_code);
    wait_drained();
    write_access(IND_STATISTICS, STAT_MASK, all_channels());
    write_access(IND_STATISTICS, STAT_CONTROL, 64'(k_value) | (64'(gain) << 4) | (64'd1 << 8));
    gains = gain ? '1 : '0;
    codes = new[file_channels];
    for (int event_index = 0; event_index < events; event_index++) begin
      for (int channel = 0; channel < file_channels; channel++) begin
        used = $fscanf(file, "%h", codes[channel]);
      end
      push_event();
      push_column(all_channels(), gains, RES_MIN + res_code, 1'b1, codes);
      wait_source(200);
      if (event_index % 256 == 255) begin
        $display("  %0d events queued", event_index + 1);
      end
    end
    $fclose(file);
    wait_drained();
    wait_stats_idle();
    check_table("after the statistics run");

    // Compare with NumPy
    worst_mean = 0.0;
    worst_rms = 0.0;
    worst_mean_channel = 0;
    worst_rms_channel = 0;
    for (int channel = 0; channel < channel_count; channel++) begin
      logic [63:0] data;
      ped_entry_t entry;
      real mean_error;
      real rms_error;
      read_access(IND_PED_TABLE, table_index(gain[0], ch_t'(channel)), data);
      entry = ped_entry_t'(data);
      if (int'(entry.ped) != file_ped[channel] || int'(entry.rms) != file_rms[channel]
          || int'(entry.thr) != file_thr[channel] || int'(entry.res_tag) != res_code
          || int'(entry.nsig) != nsig) begin
        $error("channel %0d entry ped %0d rms %0d thr %0d tag %0d, file gives %0d %0d %0d %0d",
               channel, entry.ped, entry.rms, entry.thr, entry.res_tag, file_ped[channel],
               file_rms[channel], file_thr[channel], res_code);
        errors++;
      end
      mean_error = real'(entry.ped) / 16.0 - real'(numpy_mean[channel]) / 1048576.0;
      rms_error  = real'(entry.rms) / 16.0 - real'(numpy_std[channel]) / 1048576.0;
      mean_error = (mean_error < 0.0) ? -mean_error : mean_error;
      rms_error  = (rms_error < 0.0) ? -rms_error : rms_error;
      if (mean_error > worst_mean) begin
        worst_mean = mean_error;
        worst_mean_channel = channel;
      end
      if (rms_error > worst_rms) begin
        worst_rms = rms_error;
        worst_rms_channel = channel;
      end
    end
    mean_tolerance = 1.0 / 32.0;
    rms_tolerance  = 1.0 / 16.0;
    $display("  worst mean error %0.5f LSB at channel %0d (specification 1/32, requirement 1/16)",
             worst_mean, worst_mean_channel);
    $display(
        "  worst rms error  %0.5f LSB at channel %0d, rms %0.2f LSB (specification 1/16, requirement 1/8)",
        worst_rms, worst_rms_channel, real'(numpy_std[worst_rms_channel]) / 1048576.0);
    if (worst_mean > mean_tolerance || worst_rms > rms_tolerance) begin
      $error("statistics outside the specification's precision");
      errors++;
    end
  endtask

  // Read the channel enable mask back
  task automatic check_mask(chmask_t expected, string when);
    logic [63:0] data;
    read_access(IND_STATISTICS, STAT_MASK, data);
    if (chmask_t'(data) != expected) begin
      $error("%s: enable mask reads %h, expected %h", when, data, expected);
      errors++;
    end
  endtask

  // Gain select, mask, abort, resolution change, soft reset and table writes during a run
  task automatic test_control();
    logic [63:0] data;
    int dummy[];
    chmask_t present;
    chmask_t mask;

    $display("statistics control: enable mask after the hard reset");
    check_mask('0, "after the hard reset");

    $display("statistics control: mask bits above the channels read 0");
    write_access(IND_STATISTICS, STAT_MASK, '1);
    check_mask(all_channels(), "after writing every bit");
    write_access(IND_STATISTICS, STAT_MASK, 64'(~all_channels()));
    check_mask('0, "after writing only the bits above the channels");

    $display("statistics control: K clamp, gain and mask, unfilled buckets, abort");
    write_access(IND_STATISTICS, STAT_CONTROL, 64'd2);
    read_access(IND_STATISTICS, STAT_CONTROL, data);
    write_access(IND_STATISTICS, STAT_CONTROL, 64'd15 | (64'd1 << 4));
    read_access(IND_STATISTICS, STAT_CONTROL, data);

    // Run with some buckets that cannot fill, then abort
    push_config(2'b11, 2'b00, 12);
    mask = random_mask(60);
    write_access(IND_STATISTICS, STAT_MASK, mask);
    check_mask(mask, "after a mask write");
    write_access(IND_STATISTICS, STAT_CONTROL, 64'd4 | (64'd1 << 8));
    write_access(IND_STATISTICS, STAT_CONTROL, 64'd7 | (64'd1 << 4) | (64'd1 << 8));
    read_access(IND_STATISTICS, STAT_CONTROL, data);
    present = random_mask(90);
    for (int column = 0; column < 24; column++) begin
      push_column(present, random_mask(20), 12, 1'b0, dummy);
      if (column == 10) begin
        write_access(IND_PED_TABLE, 3, random_entry());
        write_access(IND_PED_TABLE, CHANNELS + 3, random_entry());
      end
    end
    wait_drained();
    read_access(IND_STATISTICS, STAT_CONTROL, data);
    write_access(IND_STATISTICS, STAT_CONTROL, 64'd1 << 9);
    wait_stats_idle();
    read_access(IND_STATISTICS, STAT_UNFILLED, data);
    check_table("after an aborted run");

    $display("statistics control: run to completion with gain 1, table write during the run");
    mask = random_mask(70);
    write_access(IND_STATISTICS, STAT_MASK, mask);
    write_access(IND_STATISTICS, STAT_CONTROL, 64'd5 | (64'd1 << 4) | (64'd1 << 8));
    check_mask(mask, "at the start of a run");
    for (int column = 0; column < 40; column++) begin
      push_column(all_channels(), random_mask(95), 12, 1'b0, dummy);
      if (column == 5) begin
        write_access(IND_PED_TABLE, CHANNELS + 1, random_entry());
      end

      // A mask written during the run reads back at once and waits for the next start
      if (column == 8) begin
        mask = random_mask(40);
        write_access(IND_STATISTICS, STAT_MASK, mask);
        check_mask(mask, "after a mask write during a run");
      end
    end
    wait_drained();
    wait_stats_idle();
    read_access(IND_STATISTICS, STAT_CONTROL, data);
    read_access(IND_STATISTICS, STAT_UNFILLED, data);
    check_table("after a completed run");

    $display("statistics control: resolution change aborts");
    write_access(IND_STATISTICS, STAT_MASK, all_channels());
    write_access(IND_STATISTICS, STAT_CONTROL, 64'd6 | (64'd1 << 8));
    for (int column = 0; column < 8; column++) begin
      push_column(all_channels(), '0, 12, 1'b0, dummy);
    end
    push_config(2'b01, 2'b10, 10);
    push_column(all_channels(), '0, 10, 1'b0, dummy);
    wait_drained();
    wait_stats_idle();
    read_access(IND_STATISTICS, STAT_CONTROL, data);
    read_access(IND_STATISTICS, STAT_UNFILLED, data);
    check_table("after a resolution change");

    $display("statistics control: core soft reset during a run keeps tables and counters");
    write_access(IND_STATISTICS, STAT_CONTROL, 64'd4 | (64'd1 << 8));
    push_config(2'b00, 2'b00, 10);
    for (int column = 0; column < 10; column++) begin
      push_column(all_channels(), '0, 10, 1'b0, dummy);
    end
    wait_source(300);
    repeat ($urandom_range(400, 100)) @(posedge clk);
    soft_reset();
    push_config(2'b11, 2'b11, 10);
    push_column(all_channels(), random_mask(50), 10, 1'b0, dummy);
    wait_drained();
    wait_stats_idle();
    read_access(IND_STATISTICS, STAT_CONTROL, data);
    read_access(IND_STATISTICS, STAT_UNFILLED, data);
    check_counters();
    check_table("after a soft reset");
    check_mask(all_channels(), "after a soft reset");

    $display("abort in the middle of a column");
    push_config(2'b11, 2'b11, 12);
    for (int column = 0; column < 6; column++) begin
      push_column(all_channels(), random_mask(50), 12, 1'b0, dummy);
    end
    repeat ($urandom_range(200, 20)) @(posedge clk);
    do_abort();
    push_config(2'b01, 2'b11, 11);
    push_column(all_channels(), random_mask(50), 11, 1'b0, dummy);
    wait_drained();
    check_counters();
  endtask

  // ---------------------------------------------------------------------------
  // Gain selection tests

  function automatic chmask_t mode_gains(gain_mode_e mode);
    case (mode)
      GAIN_MODE_HIGH: return '1;
      GAIN_MODE_LOW: return '0;
      GAIN_MODE_AUTO: return random_mask(85);
      default: return random_mask(50);
    endcase
  endfunction

  task automatic start_run(int k_value, bit gain, chmask_t mask);
    write_access(IND_STATISTICS, STAT_MASK, mask);
    write_access(IND_STATISTICS, STAT_CONTROL, 64'(k_value) | (64'(gain) << 4) | (64'd1 << 8));
  endtask

  // Wait for the stream and the run to end, then check the status against the case
  task automatic check_run_end(bit aborted, bit by_resolution, bit by_mode, string when);
    logic [63:0] data;
    wait_drained();
    wait_stats_idle();
    read_access(IND_STATISTICS, STAT_CONTROL, data);
    if (data[0] || !data[1] || data[2] != aborted || data[3] != by_resolution
        || data[9] != by_mode) begin
      $error("%s: status %h, expected done, aborted %0d, by resolution %0d, by gain mode %0d",
             when, data, aborted, by_resolution, by_mode);
      errors++;
    end
    read_access(IND_STATISTICS, STAT_UNFILLED, data);
    check_table(when);
  endtask

  // Push columns until the model's run has ended, at most the given number
  task automatic feed_run(int columns, chmask_t present, int resolution);
    int dummy[];
    for (int column = 0; column < columns && (run_active || finalize_pending); column++) begin
      if (column % 4 == 0) begin
        push_event();
      end
      push_column(present, mode_gains(stream_mode), resolution, 1'b0, dummy);
      wait_source(20);
    end
  endtask

  // Statistics runs of both gains in every mode
  task automatic test_gain_stats();
    gain_mode_e modes[4];
    modes = '{GAIN_MODE_EXTERNAL, GAIN_MODE_AUTO, GAIN_MODE_HIGH, GAIN_MODE_LOW};
    for (int index = 0; index < entry_count; index++) begin
      write_access(IND_PED_TABLE, index, random_entry());
    end
    for (int index = 0; index < 4; index++) begin
      for (int gain = 0; gain < 2; gain++) begin
        int resolution;
        int samples_before;
        int other_before;
        chmask_t mask;
        resolution  = $urandom_range(RES_MAX, RES_MIN);
        config_mode = modes[index];
        push_config(2'($urandom), 2'($urandom), resolution);
        wait_drained();
        mask = random_mask(70) | chmask_t'(64'h1 << $urandom_range(CHANNELS - 1));
        $display("statistics run in %s, gain %0d, %0d bits, mask %h", config_mode.name(), gain,
                 resolution, mask);
        samples_before = samples_by_mode[index];
        other_before   = other_samples;
        start_run(4 + index % 2, gain[0], mask);
        feed_run(120, all_channels(), resolution);
        check_run_end(1'b0, 1'b0, 1'b0, $sformatf("after a run in %s", config_mode.name()));
        $display("  %0d samples, %0d of them the other gain's code",
                 samples_by_mode[index] - samples_before, other_samples - other_before);
      end
    end
    for (int index = 0; index < 4; index++) begin
      if (samples_by_mode[index] == 0) begin
        $error("no statistics sample in %s", modes[index].name());
        errors++;
      end
    end
    if (other_samples == 0) begin
      $error("no statistics sample taken from the other gain's code");
      errors++;
    end
  endtask

  // Gain-mode changes during statistics runs, with and without a resolution change, and a CONFIG
  // entry that repeats the mode
  task automatic test_gain_mode_abort();
    chmask_t present;
    present = random_mask(60) | chmask_t'(1);

    $display("statistics: AUTO to LOW at the same resolution aborts with bit 9");
    config_mode = GAIN_MODE_AUTO;
    push_config(2'b11, 2'b01, 12);
    wait_drained();
    start_run(5, 1'b0, all_channels());
    feed_run(40, present, 12);
    config_mode = GAIN_MODE_LOW;
    push_config(2'b01, 2'b10, 12);
    feed_run(4, all_channels(), 12);
    check_run_end(1'b1, 1'b0, 1'b1, "after a change from AUTO to LOW");

    $display("statistics: a CONFIG entry that repeats LOW does not abort");
    start_run(4, 1'b1, all_channels());
    feed_run(6, present, 12);
    push_config(2'b10, 2'b11, 12);
    feed_run(6, present, 12);
    push_config(2'b00, 2'b00, 12);
    feed_run(60, all_channels(), 12);
    check_run_end(1'b0, 1'b0, 1'b0, "after CONFIG entries that repeat LOW");

    $display("statistics: LOW at 12 bits to AUTO at 10 bits aborts with bits 3 and 9");
    start_run(6, 1'b1, all_channels());
    feed_run(20, present, 12);
    config_mode = GAIN_MODE_AUTO;
    push_config(2'b11, 2'b11, 10);
    feed_run(3, all_channels(), 10);
    check_run_end(1'b1, 1'b1, 1'b1, "after a change of gain mode and resolution");

    $display("statistics: AUTO to EXTERNAL, EXTERNAL to HIGH and HIGH to AUTO abort with bit 9");
    for (int step = 0; step < 3; step++) begin
      gain_mode_e next_mode;
      next_mode = (step == 0) ? GAIN_MODE_EXTERNAL : (step == 1) ? GAIN_MODE_HIGH : GAIN_MODE_AUTO;
      start_run(4, step[0], all_channels());
      feed_run(8, present, 10);
      config_mode = next_mode;
      push_config(2'($urandom), 2'($urandom), 10);
      feed_run(2, all_channels(), 10);
      check_run_end(1'b1, 1'b0, 1'b1, $sformatf("after a change to %s", next_mode.name()));
    end

    $display("statistics: a resolution change alone in AUTO sets bit 3 only");
    start_run(4, 1'b0, all_channels());
    feed_run(8, present, 10);
    push_config(2'b01, 2'b01, 11);
    feed_run(2, all_channels(), 11);
    check_run_end(1'b1, 1'b1, 1'b0, "after a resolution change in AUTO");

    $display("statistics: a new run clears bit 9");
    start_run(4, 1'b1, all_channels());
    feed_run(60, all_channels(), 11);
    check_run_end(1'b0, 1'b0, 1'b0, "after a full run in AUTO");

    // Repeat the CONFIG entry after a core soft reset before the run starts, as the core does
    $display("statistics: after a core soft reset, a run in AUTO goes on through a repeated mode");
    push_config(2'b10, 2'b01, 12);
    wait_drained();
    soft_reset();
    push_config(2'b10, 2'b01, 12);
    wait_drained();
    start_run(4, 1'b0, all_channels());
    feed_run(6, all_channels(), 12);
    push_config(2'b01, 2'b10, 12);
    feed_run(60, all_channels(), 12);
    check_run_end(1'b0, 1'b0, 1'b0, "after a run across a core soft reset");
    if (mode_aborts != 5) begin
      $error("%0d runs aborted by a gain-mode change, expected 5", mode_aborts);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main

  initial begin
    string test;
    errors = 0;
    checked = 0;
    cycle = 0;
    column_ends = 0;
    stale_columns = 0;
    stale_expected = 0;
    abort = 1'b0;
    mreq_valid = 1'b0;
    mreq_data = '0;
    mb_busy = 1'b0;
    pulse_enable = 1'b0;
    ready_percent = 75;
    valid_percent = 80;
    last_was_channel = 1'b0;
    hard_rst_n = 1'b0;
    rst_n = 1'b0;
    scan_req = 1'b0;
    scan_index = '0;
    scans_served = 0;
    scans_due = 0;
    scans_checked = 0;
    last_table_write = 0;
    config_mode = GAIN_MODE_EXTERNAL;
    stream_mode = GAIN_MODE_EXTERNAL;
    random_modes = $test$plusargs("random_modes");
    other_samples = 0;
    mode_aborts = 0;
    samples_by_mode = '{default: 0};
    if (!$value$plusargs("test=%s", test)) begin
      test = "stream";
    end
    $display("tb_ped: %0d channels, %s build, test %s", CHANNELS,
             BUILD == BUILD_TRAIN ? "train" : "continuous", test);
    hard_reset();
    test_init();
    case (test)
      "precision": begin
        ready_percent = 100;
        valid_percent = 100;
        test_precision();
      end
      "control": test_control();
      "gain_stats": test_gain_stats();
      "gain_mode_abort": test_gain_mode_abort();
      default: test_stream(160);
    endcase
    wait_drained();
    repeat (20) @(posedge clk);
    if (model_writes != table_writes || scans_checked == 0) begin
      $error("%0d table writes made, %0d pulses of o_table_write, %0d scans checked, %0d due at a free port",
             model_writes, table_writes, scans_checked, scans_due);
      errors++;
    end
    $display("checked %0d output entries, %0d columns with a stale pedestal", checked,
             stale_columns);
    $display("%0d scans answered, %0d checked against the table, %0d due at a free port, %0d table writes",
             scans_served, scans_checked, scans_due, table_writes);
    $display("statistics samples by gain mode: %0d EXTERNAL, %0d AUTO, %0d HIGH, %0d LOW",
             samples_by_mode[0], samples_by_mode[1], samples_by_mode[2], samples_by_mode[3]);
    if (errors == 0 && checked > 0) begin
      $display("PASS: tb_ped");
    end else begin
      $display("FAIL: tb_ped, %0d errors", errors);
      $error("tb_ped failed");
    end
    $finish;
  end

endmodule
