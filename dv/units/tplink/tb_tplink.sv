// Trigger-primitive link testbench

`timescale 1ps / 1ps

module tb_tplink;
  import gr_pkg::*;

  localparam int BX_PS = 25000;
  localparam int CORE_PS = 2604;
  localparam int DRIVE_PS = 2000;
  localparam int HARD_RESET_BUNCHES = 3;
  localparam int FIRST_CHANGE = 300;
  localparam int PROGRESS_BUNCHES = 5000;

  // ---------------------------------------------------------------------------
  // Settings

  int bunches;
  int change_permille;
  int reset_per_10k;
  int skip_period;

  initial begin
    if (!$value$plusargs("bunches=%d", bunches)) bunches = 30000;
    if (!$value$plusargs("changes=%d", change_permille)) change_permille = 10;
    if (!$value$plusargs("resets=%d", reset_per_10k)) reset_per_10k = 15;
    if (!$value$plusargs("skip=%d", skip_period)) skip_period = 17;
  end

  // ---------------------------------------------------------------------------
  // Clocks and device under test

  logic clk_bx = 1'b0;
  logic clk_core = 1'b0;
  logic hard_rst_n = 1'b0;
  logic rst_n = 1'b0;

  always #(BX_PS / 2) clk_bx = ~clk_bx;

  initial begin
    #($urandom_range(0, CORE_PS));
    forever #(CORE_PS / 2) clk_core = ~clk_core;
  end

  tp_ctrl_t ctrl = TP_CTRL_RESET;
  logic [TP_BCID_W-1:0] bcid = '0;
  ts_t ts_gray;
  tp_slot_t rd_slot;
  tp_entry_t rd_data;
  word_t tp_data;
  logic cnt_missing;
  logic w_valid = 1'b0;
  tp_slot_t w_slot = '0;
  tp_entry_t w_data = '0;

  gr_tplink u_dut (
      .i_clk        (clk_bx),
      .i_rst_n      (rst_n),
      .i_hard_rst_n (hard_rst_n),
      .i_ctrl       (ctrl),
      .i_bcid       (bcid),
      .o_ts_gray    (ts_gray),
      .o_rd_slot    (rd_slot),
      .i_rd_data    (rd_data),
      .o_tp_data    (tp_data),
      .o_cnt_missing(cnt_missing)
  );

  gr_tp_array u_array (
      .i_wclk   (clk_core),
      .i_w_valid(w_valid),
      .i_w_slot (w_slot),
      .i_w_data (w_data),
      .i_rclk   (clk_bx),
      .i_r_slot (rd_slot),
      .o_r_data (rd_data)
  );

  // ---------------------------------------------------------------------------
  // Entries and BCIDs, as functions of the bunch count since the hard reset

  function automatic bit skipped(int count);
    return count % skip_period == 1;
  endfunction

  function automatic tp_entry_t entry_of(int count);
    tp_entry_t entry;
    int hash;
    hash = count * 2654435 + 12345;
    entry.tag = ts_t'(count);
    entry.error = hash[9];
    entry.code[0] = hash[6:0];
    entry.code[1] = hash[13:7];
    entry.code[2] = hash[20:14];
    entry.code[3] = 7'(count);
    return entry;
  endfunction

  function automatic int bcid_of(int bunch);
    return (bunch * 5 + (bunch / 100) * 3) % (1 << TP_BCID_W);
  endfunction

  // ---------------------------------------------------------------------------
  // Core side: synchronize the count, and write the entry of count - F at every step

  ts_t gray_meta;
  ts_t gray_core;
  ts_t core_ts;
  ts_t core_last;
  int  core_count;
  bit  core_seen;

  always @(posedge clk_core) begin
    gray_meta <= ts_gray;
    gray_core <= gray_meta;
  end

  always_comb begin
    for (int bit_index = 0; bit_index < TS_W; bit_index++)
    core_ts[bit_index] = ^(gray_core >> bit_index);
  end

  always @(posedge clk_core) begin
    w_valid <= 1'b0;
    if (!hard_rst_n) begin
      core_seen = 1'b0;
      core_last <= '0;
    end else begin
      core_last <= core_ts;
      if (core_ts != core_last) begin
        core_count = core_seen ? core_count + 1 : int'(core_ts);
        core_seen  = 1'b1;
        if (core_count - TP_FINAL_AGE >= 1 && !skipped(core_count - TP_FINAL_AGE)) begin
          w_valid <= 1'b1;
          w_slot  <= tp_slot_t'(core_count - TP_FINAL_AGE);
          w_data  <= entry_of(core_count - TP_FINAL_AGE);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Settings and resets of every bunch, drawn up front

  bit enable_at [];
  int latency_at[];
  bit reset_at  [];

  initial begin
    bit enable;
    int latency;
    enable = 1'b0;
    latency = TP_LAT_RESET;
    enable_at = new[bunches + 2];
    latency_at = new[bunches + 2];
    reset_at = new[bunches + 2];
    for (int bunch = 0; bunch < bunches + 2; bunch++) begin
      if (bunch > FIRST_CHANGE && $urandom_range(0, 999) < change_permille / 3) enable = !enable;
      if (bunch > FIRST_CHANGE && $urandom_range(0, 999) < change_permille) begin
        latency = $urandom_range(TP_LAT_MIN, TP_LAT_MAX);
      end
      enable_at[bunch]  = enable;
      latency_at[bunch] = latency;
      reset_at[bunch]   = bunch <= HARD_RESET_BUNCHES;
      if (bunch > FIRST_CHANGE && $urandom_range(0, 9999) < reset_per_10k) reset_at[bunch] = 1'b1;
      if (bunch > FIRST_CHANGE && reset_at[bunch-1] && $urandom_range(0, 1)) reset_at[bunch] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Model of the link, checked after every bunch edge

  int bunch = -1;
  int count = 0;
  bit running = 1'b0;
  int start = 0;
  int last = 0;
  int missing_expected = 0;
  int missing_seen = 0;
  int errors = 0;
  int data_words = 0;
  int missing_words = 0;
  int repeated_words = 0;
  int idle_words = 0;
  int starts = 0;

  function automatic void error(string message);
    errors++;
    if (errors <= 20) $display("ERROR bunch %0d: %s", bunch, message);
  endfunction

  always @(posedge clk_bx) begin
    word_t expected;
    bit run;

    bunch++;
    if (cnt_missing === 1'b1) missing_seen++;
    #(DRIVE_PS);

    // Work out the word of this bunch
    count = (bunch <= HARD_RESET_BUNCHES) ? 0 : count + 1;
    expected = TP_IDLE_WORD;
    run = 1'b0;
    if (!reset_at[bunch]) begin
      run = enable_at[bunch];
      if (run && !running) begin
        start = bunch;
        last  = count + 1;
        starts++;
      end
      if (run && bunch - start >= latency_at[bunch] + TP_START_IDLE) begin
        int described;
        int bcid_bits;
        described = count - latency_at[bunch];
        bcid_bits = bcid_of(bunch - latency_at[bunch]);
        expected  = {1'b1, TP_BCID_W'(bcid_bits), 28'd0};
        if (described <= last) begin
          repeated_words++;
        end else begin
          if (described >= 1 && !skipped(described)) begin
            tp_entry_t entry;
            entry = entry_of(described);
            expected = {entry.error, TP_BCID_W'(bcid_bits), entry.code};
            data_words++;
          end else begin
            missing_expected++;
            missing_words++;
          end
          last = described;
        end
      end
    end
    if (expected == TP_IDLE_WORD) idle_words++;
    running = run;

    // Compare
    if (tp_data !== expected) error($sformatf("word %h, expected %h", tp_data, expected));
    if (missing_seen != missing_expected) begin
      error($sformatf("%0d missing entries counted, expected %0d", missing_seen, missing_expected));
      missing_seen = missing_expected;
    end

    // Drive the next edge: reset, settings in force next, BCID of this bunch's predecessor
    hard_rst_n = bunch + 1 > HARD_RESET_BUNCHES;
    rst_n = hard_rst_n && !reset_at[bunch+1];
    ctrl.enable = enable_at[bunch+1];
    ctrl.latency = tp_lat_t'(latency_at[bunch+1]);
    bcid = TP_BCID_W'(bcid_of(bunch - 1));

    if (bunch > 0 && bunch % PROGRESS_BUNCHES == 0) begin
      $display("tb_tplink: bunch %0d, %0d data, %0d missing, %0d repeated, %0d idle, %0d errors",
               bunch, data_words, missing_words, repeated_words, idle_words, errors);
    end
    if (bunch == bunches) begin
      if (data_words < 1000 || missing_words < 10 || repeated_words < 10 || starts < 5) begin
        error("too few data, missing or repeated words or starts");
      end
      $display("tb_tplink: %0d starts, %0d data, %0d missing, %0d repeated, %0d idle words",
               starts, data_words, missing_words, repeated_words, idle_words);
      if (errors == 0) $display("PASS: tb_tplink");
      else $display("FAIL: tb_tplink with %0d errors", errors);
      $finish;
    end
  end

endmodule
