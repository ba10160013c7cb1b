// Signature compare harness under random stimulus

module tb_formal_cfg_sig;
  import gr_pkg::*;

  localparam time PERIOD = 2000;
  localparam int VALUES = 4;

  logic clk = 1'b0;
  int unsigned steps = 20000;
  sig_t values[VALUES];

  // Stimulus
  logic rst_n = 1'b1;
  logic enable = 1'b0;
  logic suspend = 1'b0;
  logic resume = 1'b0;
  logic result_valid = 1'b0;
  logic result_current = 1'b1;
  sig_t result = '0;
  sig_t reference = '0;

  // Activity seen
  int unsigned compared = 0;
  int unsigned single_wrong = 0;
  int unsigned faults = 0;
  int unsigned counts = 0;
  int unsigned lasting = 0;
  int unsigned forgotten = 0;
  int unsigned suspended = 0;
  int unsigned resets = 0;

  always #(PERIOD / 2) clk = ~clk;

  formal_cfg_sig u_harness (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_enable        (enable),
      .i_suspend       (suspend),
      .i_resume        (resume),
      .i_result_valid  (result_valid),
      .i_result_current(result_current),
      .i_result        (result),
      .i_reference     (reference)
  );

  // Return true with a chance of permille in a thousand
  function automatic bit chance(int unsigned permille);
    return $urandom_range(999) < permille;
  endfunction

  // Drive the inputs of the next edge. Results come from a few values, so that equal wrong passes are frequent.
  task automatic drive();
    rst_n = !chance(2);
    resets += !rst_n;
    if (chance(10)) enable = !chance(200);
    suspend = chance(15);
    resume = chance(20);
    if (suspend && chance(300)) reference = values[$urandom_range(1)];
    result_valid = chance(300);
    result_current = !chance(100);
    result = chance(50) ? sig_t'($urandom) : values[$urandom_range(VALUES - 1)];
  endtask

  // Count compared passes, declared faults and the cases of the rules
  always @(posedge clk) begin
    if (u_harness.rst_n) begin
      compared += u_harness.compared;
      faults += u_harness.fault;
      counts += u_harness.fault_new;
      lasting += u_harness.fault && u_harness.faulty_ref;
      suspended += u_harness.i_result_valid && u_harness.suspended_ref;
      if (u_harness.compared && !u_harness.right && u_harness.have_previous_ref
          && u_harness.previous_ref == reference)
        single_wrong++;
      if (u_harness.compared && !u_harness.have_previous_ref && u_harness.i_result == u_harness.u_compare.previous_r
          && !u_harness.right)
        forgotten++;
    end
  end

  initial begin
    void'($value$plusargs("steps=%d", steps));
    foreach (values[index]) values[index] = $urandom;
    reference = values[0];
    $display("tb_formal_cfg_sig: %0d steps, results among %0d values", steps, VALUES);

    for (int unsigned step = 1; step <= steps; step++) begin
      @(posedge clk);
      #(PERIOD / 8);
      drive();
      if (step % 5000 == 0)
        $display("tb_formal_cfg_sig: step %0d, %0d compared passes, %0d faults, %0d counts", step, compared, faults,
                 counts);
    end

    $display("tb_formal_cfg_sig: %0d compared passes, %0d single wrong passes, %0d faults, %0d counts",
             compared, single_wrong, faults, counts);
    $display("tb_formal_cfg_sig: %0d faults while faulty, %0d wrong passes equal to a forgotten pass",
             lasting, forgotten);
    $display("tb_formal_cfg_sig: %0d passes while suspended, %0d resets", suspended, resets);
    if (compared == 0 || single_wrong == 0 || faults == 0 || counts == 0 || lasting == 0 || forgotten == 0
        || suspended == 0 || resets == 0) begin
      $display("FAIL: tb_formal_cfg_sig saw too little activity");
      $fatal(1);
    end
    $display("PASS: tb_formal_cfg_sig");
    $finish;
  end

endmodule
