// Chain proof harness under random stimulus

module tb_formal_chain;
  import gr_pkg::*;

  localparam time PERIOD = 2000;
  localparam int CHIPS = 3;

  logic clk = 1'b0;
  int unsigned steps = 4000;

  // Stimulus
  logic start = 1'b0;
  logic [15:0] hold_limit = '0;
  logic [7:0] chip_id[CHIPS];
  logic map_valid[CHIPS];
  logic map_lost[CHIPS];
  train_num_t train_num[CHIPS];
  logic hold[CHIPS];
  logic cut[CHIPS];
  logic srst[CHIPS];
  logic done[CHIPS];
  logic u_valid[CHIPS];
  upw_t u_data[CHIPS];

  // Handshakes and map words
  int unsigned hold_left[CHIPS];
  int unsigned word[CHIPS];
  int unsigned total[CHIPS];
  logic popped[CHIPS];

  // Activity seen
  int unsigned ends[CHIPS];
  int unsigned resets = 0;
  int unsigned heads = 0;

  always #(PERIOD / 2) clk = ~clk;

  formal_dchain #(
      .CHIPS(CHIPS)
  ) u_dchain (
      .i_clk          (clk),
      .i_start_readout(start),
      .i_hold_limit   (hold_limit),
      .i_chip_id      (chip_id),
      .i_map_valid    (map_valid),
      .i_map_lost     (map_lost),
      .i_train_num    (train_num),
      .i_hold         (hold),
      .i_cut          (cut),
      .i_srst         (srst),
      .i_sreset_done  (done),
      .i_u_valid      (u_valid),
      .i_u_data       (u_data)
  );

  // Return true with a chance of percent in a hundred
  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // Drive the DAQ: start a readout on an idle chain, and now and then give
  // the first chip a second rise while it sends
  task automatic drive_daq();
    if (!u_dchain.chain_busy_r && !u_dchain.daq_rise) begin
      if (chance(5)) start = ~start;
    end else if (u_dchain.sending[0] && chance(2)) begin
      start = ~start;
    end else if (start && chance(10)) begin
      start = 1'b0;
    end
  endtask

  // Drive one chip: holds with cuts and resets inside, maps in the FIFO with
  // eof on their last word, and a FIFO that a cut empties
  task automatic drive_chip(int chip);
    if (cut[chip]) word[chip] = 0;
    else if (popped[chip]) word[chip]++;
    if (word[chip] > total[chip] + 1) word[chip] = 0;

    if (hold_left[chip] != 0) begin
      hold_left[chip]--;
      hold[chip] = 1'b1;
      cut[chip]  = chance(30);
      srst[chip] = chance(30);
    end else begin
      hold[chip] = 1'b0;
      cut[chip]  = 1'b0;
      srst[chip] = 1'b0;
      if (chance(1)) hold_left[chip] = $urandom_range(2, 24);
    end
    done[chip] = !hold[chip] && chance(1);

    if (word[chip] == 0) total[chip] = 73 * $urandom_range(2);
    map_valid[chip] = word[chip] == 0 && !u_dchain.dropping[chip] && chance(80);
    map_lost[chip] = chance(10);
    u_valid[chip] = chance(80);
    u_data[chip] = {1'b0, 1'b0, 32'($urandom)};
    u_data[chip].sof = word[chip] == 0;
    u_data[chip].eof = word[chip] == total[chip] + 1;
    if (word[chip] == 0) u_data[chip].data[12:8] = 5'(total[chip] / 73);
  endtask

  // Note the FIFO reads of the coming edge
  always @(negedge clk) begin
    for (int chip = 0; chip < CHIPS; chip++) popped[chip] = u_dchain.ready[chip];
  end

  // Count the records ended, the resets applied and the map headers offered at a token
  always @(posedge clk) begin
    for (int chip = 0; chip < CHIPS; chip++) begin
      if (u_dchain.end_readout[chip]) ends[chip]++;
      if (!u_dchain.rst_n[chip] && u_dchain.hard_rst_n) resets++;
      if (u_dchain.head_offered[chip] && u_dchain.hard_rst_n) heads++;
    end
  end

  initial begin
    void'($value$plusargs("steps=%d", steps));
    hold_limit = 16'($urandom_range(96));
    void'($value$plusargs("hold_limit=%d", hold_limit));
    for (int chip = 0; chip < CHIPS; chip++) begin
      chip_id[chip] = 8'(chip + 1);
      train_num[chip] = train_num_t'(chip);
      map_valid[chip] = 1'b0;
      map_lost[chip] = 1'b0;
      hold[chip] = 1'b0;
      cut[chip] = 1'b0;
      srst[chip] = 1'b0;
      done[chip] = 1'b0;
      u_valid[chip] = 1'b0;
      u_data[chip] = '0;
      hold_left[chip] = 0;
      word[chip] = 0;
      total[chip] = 0;
      popped[chip] = 1'b0;
      ends[chip] = 0;
    end
    $display("tb_formal_chain: %0d steps, hold limit %0d", steps, hold_limit);

    for (int unsigned step = 1; step <= steps; step++) begin
      @(posedge clk);
      #(PERIOD / 8);
      drive_daq();
      for (int chip = 0; chip < CHIPS; chip++) drive_chip(chip);
      if (step % 1000 == 0)
        $display(
            "tb_formal_chain: step %0d, end-readout %0d %0d %0d, unit resets %0d, map headers %0d",
            step, ends[0], ends[1], ends[2], resets, heads);
    end

    if (ends[CHIPS-1] == 0 || resets == 0 || heads == 0) begin
      $display("FAIL: tb_formal_chain saw too little activity");
      $fatal(1);
    end
    $display("PASS: tb_formal_chain");
    $finish;
  end

endmodule
