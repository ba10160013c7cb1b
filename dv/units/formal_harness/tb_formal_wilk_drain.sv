// Conversion drain harness under random stimulus

module tb_formal_wilk_drain;
  import gr_pkg::*;

  localparam time PERIOD = 2000;
  localparam int CHANNELS = 64;

  logic clk = 1'b0;
  int unsigned steps = 20000;

  // Stimulus
  logic rst_n = 1'b1;
  logic abort = 1'b0;
  col_t col = '0;
  chmask_t enable = '0;
  chmask_t hit = '0;
  chmask_t gain = '0;
  logic [2:0] shift = '0;
  gain_mode_e mode = GAIN_MODE_EXTERNAL;
  logic fine = 1'b0;
  logic [CHANNELS-1:0][CODE_W-1:0] high_code = '0;
  chmask_t high_fired = '0;
  chmask_t high_timeout = '0;
  chmask_t high_stuck = '0;
  logic [CHANNELS-1:0][CODE_W-1:0] low_code = '0;
  chmask_t low_timeout = '0;
  chmask_t low_stuck = '0;
  logic copy = 1'b1;
  logic switch_clear = 1'b0;
  logic switch_mark = 1'b0;
  logic runs_end = 1'b0;
  logic issue = 1'b0;
  ch_t pick_ch = '0;
  logic column_end = 1'b0;
  logic move = 1'b0;
  fine_rd_rsp_t stamp = '0;
  logic col_no_stamp = 1'b0;

  // Activity seen
  int unsigned picks[4][2];
  int unsigned timeout_lows = 0;
  int unsigned marked_lows = 0;
  int unsigned low_counts = 0;
  int unsigned resets = 0;

  always #(PERIOD / 2) clk = ~clk;

  formal_wilk_drain #(
      .CHANNELS(CHANNELS)
  ) u_harness (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_abort       (abort),
      .i_col         (col),
      .i_enable      (enable),
      .i_hit         (hit),
      .i_gain        (gain),
      .i_shift       (shift),
      .i_mode        (mode),
      .i_fine        (fine),
      .i_high_code   (high_code),
      .i_high_fired  (high_fired),
      .i_high_timeout(high_timeout),
      .i_high_stuck  (high_stuck),
      .i_low_code    (low_code),
      .i_low_timeout (low_timeout),
      .i_low_stuck   (low_stuck),
      .i_copy        (copy),
      .i_switch_clear(switch_clear),
      .i_switch_mark (switch_mark),
      .i_runs_end    (runs_end),
      .i_issue       (issue),
      .i_pick_ch     (pick_ch),
      .i_end         (column_end),
      .i_move        (move),
      .i_stamp       (stamp),
      .i_col_no_stamp(col_no_stamp)
  );

  // Return true with a chance of permille in a thousand
  function automatic bit chance(int unsigned permille);
    return $urandom_range(999) < permille;
  endfunction

  function automatic chmask_t random_mask();
    return {$urandom, $urandom};
  endfunction

  // Draw the results of a new run in both banks
  task automatic new_codes();
    for (int channel = 0; channel < CHANNELS; channel++) begin
      high_code[channel] = CODE_W'($urandom);
      low_code[channel]  = CODE_W'($urandom);
    end
    high_fired   = random_mask();
    high_timeout = random_mask() & random_mask();
    high_stuck   = random_mask() & random_mask() & ~high_timeout;
    low_timeout  = random_mask() & random_mask();
    low_stuck    = random_mask() & random_mask() & ~low_timeout;
  endtask

  // Drive the inputs of the next edge. The hold bank is copied on the first edges, because
  // the drain reads it only after a copy and its codes are unknown until then.
  task automatic drive(int unsigned step);
    rst_n = !chance(2);
    abort = chance(3);
    resets += !rst_n;
    if (chance(20)) begin
      mode = gain_mode_e'($urandom_range(3));
      fine = chance(300);
      shift = 3'($urandom_range(4));
      gain = random_mask();
      enable = random_mask();
      hit = random_mask();
      col = col_t'($urandom);
    end
    if (chance(40)) new_codes();
    copy = step < 4 || chance(30);
    switch_clear = chance(20);
    switch_mark = !switch_clear && chance(30);
    if (chance(50)) high_fired = random_mask();
    runs_end = chance(20);
    issue = chance(500);
    pick_ch = ch_t'($urandom_range(CHANNELS - 1));
    column_end = chance(60);
    move = step >= 4 && chance(600);
    stamp = fine_rd_rsp_t'($urandom);
    col_no_stamp = chance(100);
  endtask

  // Count the picks of each mode and the reasons of the low picks in AUTO
  always @(posedge clk) begin
    if (u_harness.started && u_harness.rst_n && !column_end) begin
      picks[mode][u_harness.word.gain]++;
      if (mode == GAIN_MODE_AUTO && u_harness.word.gain == GAIN_LOW) begin
        if (u_harness.high_timed_out) timeout_lows++;
        else marked_lows++;
      end
    end
    low_counts += u_harness.cnt_gain_low;
  end

  initial begin
    void'($value$plusargs("steps=%d", steps));
    foreach (picks[index]) picks[index] = '{0, 0};
    $display("tb_formal_wilk_drain: %0d steps, %0d channels", steps, CHANNELS);

    for (int unsigned step = 1; step <= steps; step++) begin
      @(posedge clk);
      #(PERIOD / 8);
      drive(step);
      if (step % 5000 == 0)
        $display(
            "tb_formal_wilk_drain: step %0d, %0d low picks after a timeout, %0d after the mark",
            step,
            timeout_lows,
            marked_lows
        );
    end

    $display("tb_formal_wilk_drain: picks high/low EXTERNAL %0d/%0d, AUTO %0d/%0d, HIGH %0d/%0d, LOW %0d/%0d",
             picks[GAIN_MODE_EXTERNAL][GAIN_HIGH], picks[GAIN_MODE_EXTERNAL][GAIN_LOW],
             picks[GAIN_MODE_AUTO][GAIN_HIGH], picks[GAIN_MODE_AUTO][GAIN_LOW], picks[GAIN_MODE_HIGH][GAIN_HIGH],
             picks[GAIN_MODE_HIGH][GAIN_LOW], picks[GAIN_MODE_LOW][GAIN_HIGH], picks[GAIN_MODE_LOW][GAIN_LOW]);
    $display("tb_formal_wilk_drain: %0d low counts, %0d resets", low_counts, resets);
    if (picks[GAIN_MODE_AUTO][GAIN_HIGH] == 0 || timeout_lows == 0 || marked_lows == 0 || low_counts == 0
        || picks[GAIN_MODE_EXTERNAL][GAIN_LOW] == 0 || resets == 0) begin
      $display("FAIL: tb_formal_wilk_drain saw too little activity");
      $fatal(1);
    end
    $display("PASS: tb_formal_wilk_drain");
    $finish;
  end

endmodule
