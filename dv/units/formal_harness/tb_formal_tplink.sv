// Trigger-primitive link harness under random stimulus

module tb_formal_tplink;
  import gr_pkg::*;

  localparam time PERIOD = 2000;
  localparam int WATCHES = 8;
  localparam int WATCH_STRIDE = 67;

  logic clk = 1'b0;
  int unsigned steps = 20000;
  int unsigned change_permille = 10;
  ts_t watch_base;

  // Stimulus
  logic srst = 1'b0;
  tp_ctrl_t ctrl = TP_CTRL_RESET;
  logic [TP_BCID_W-1:0] bcid = '0;
  tp_entry_t rd_data = '0;
  int unsigned reset_left = 0;

  // Activity seen
  int unsigned data_words = 0;
  int unsigned error_words = 0;
  int unsigned idle_words = 0;
  int unsigned stale_entries = 0;
  int unsigned repeated = 0;
  int unsigned steady_words = 0;
  int unsigned watched[WATCHES];
  int unsigned resets = 0;
  ts_t last_described;
  logic last_valid = 1'b0;

  always #(PERIOD / 2) clk = ~clk;

  // Watch bunches spread over the count and over the BCID history
  for (genvar index = 0; index < WATCHES; index++) begin : g_watch
    formal_tplink u_tplink (
        .i_clk    (clk),
        .i_srst   (srst),
        .i_ctrl   (ctrl),
        .i_bcid   (bcid),
        .i_rd_data(rd_data),
        .i_watch  (ts_t'(watch_base + ts_t'(index * WATCH_STRIDE)))
    );

    // Count the data words of the watched bunch
    always @(posedge clk) begin
      if (u_tplink.hard_rst_n && u_tplink.rst_at_r && u_tplink.is_data && u_tplink.described == u_tplink.watch_r)
        watched[index]++;
    end
  end

  // Return true with a chance of permille in a thousand
  function automatic bit chance(int unsigned permille);
    return $urandom_range(999) < permille;
  endfunction

  // Choose the entry that the array gives for the bunch the link describes next
  function automatic tp_entry_t entry_for(ts_t described);
    tp_entry_t entry;
    int unsigned draw;
    draw = $urandom_range(99);
    entry.tag = described;
    if (draw >= 90) entry.tag = ts_t'($urandom);
    else if (draw >= 85) entry.tag = described + ts_t'(TP_SLOTS);
    else if (draw >= 75) entry.tag = described - ts_t'(TP_SLOTS);
    entry.error = chance(100);
    entry.code = 28'($urandom);
    if (entry.code == '1) entry.code = '0;
    return entry;
  endfunction

  // Drive the inputs of the next edge
  task automatic drive();
    if (reset_left != 0) begin
      reset_left--;
    end else if (chance(2)) begin
      reset_left = $urandom_range(1, 6);
      resets++;
    end
    srst = reset_left != 0;
    if (ctrl.enable ? chance(1) : chance(50)) ctrl.enable = !ctrl.enable;
    if (chance(change_permille)) ctrl.latency = tp_lat_t'($urandom_range(TP_LAT_MIN, TP_LAT_MAX));
    bcid = TP_BCID_W'($urandom);
    rd_data = entry_for(g_watch[0].u_tplink.count_r + 1'b1 - ts_t'(ctrl.latency));
  endtask

  // Count the words of the first harness, and a word that describes no later bunch than the word before
  always @(posedge clk) begin
    ts_t ahead;
    if (g_watch[0].u_tplink.hard_rst_n && g_watch[0].u_tplink.rst_at_r && !g_watch[0].u_tplink.is_idle) begin
      if (g_watch[0].u_tplink.is_data) data_words++;
      else error_words++;
      if (g_watch[0].u_tplink.entry_at_r.tag != g_watch[0].u_tplink.described) stale_entries++;
      ahead = g_watch[0].u_tplink.described - last_described;
      if (last_valid && (ahead == '0 || ahead[TS_W-1])) repeated++;
      if (g_watch[0].u_tplink.steady) steady_words++;
      last_described = g_watch[0].u_tplink.described;
      last_valid = 1'b1;
    end else begin
      idle_words++;
      last_valid = 1'b0;
    end
  end

  initial begin
    void'($value$plusargs("steps=%d", steps));
    void'($value$plusargs("changes=%d", change_permille));
    watch_base = ts_t'($urandom);
    foreach (watched[index]) watched[index] = 0;
    last_described = '0;
    ctrl.enable = 1'b1;
    $display("tb_formal_tplink: %0d steps, %0d latency changes in 1,000 bunches, watch %0d", steps,
             change_permille, watch_base);

    for (int unsigned step = 1; step <= steps; step++) begin
      @(posedge clk);
      #(PERIOD / 8);
      drive();
      if (step % 5000 == 0)
        $display("tb_formal_tplink: step %0d, %0d data, %0d error, %0d idle words, %0d repeated", step,
                 data_words, error_words, idle_words, repeated);
    end

    $display("tb_formal_tplink: %0d data, %0d error, %0d idle words, %0d from stale entries, %0d repeated",
             data_words, error_words, idle_words, stale_entries, repeated);
    $display("tb_formal_tplink: %0d steady words, %0d data words of watched bunches, %0d resets", steady_words,
             watched.sum(), resets);
    if (data_words < steps / 4 || stale_entries == 0 || repeated == 0 || steady_words == 0 || watched.sum() == 0
        || resets == 0) begin
      $display("FAIL: tb_formal_tplink saw too little activity");
      $fatal(1);
    end
    $display("PASS: tb_formal_tplink");
    $finish;
  end

endmodule
