// Upset vote and count harness under random stimulus

module tb_formal_cfg_tmr;

  localparam time PERIOD = 2000;
  localparam int REGISTERS = 2;
  localparam int WIDTH = 3;
  localparam int COPIES = 3;

  logic clk = 1'b0;
  int unsigned steps = 20000;

  // Stimulus
  logic rst_n = 1'b1;
  logic [REGISTERS-1:0] load = '0;
  logic [REGISTERS-1:0][WIDTH-1:0] d = '0;
  logic [REGISTERS-1:0][COPIES-1:0][WIDTH-1:0] upset = '0;

  // Activity seen
  int unsigned upsets = 0;
  int unsigned upset_edges = 0;
  int unsigned shared_edges = 0;
  int unsigned back_to_back = 0;
  int unsigned counts = 0;
  int unsigned loads = 0;
  int unsigned resets = 0;

  always #(PERIOD / 2) clk = ~clk;

  formal_cfg_tmr #(
      .REGISTERS(REGISTERS),
      .WIDTH    (WIDTH)
  ) u_harness (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_load (load),
      .i_d    (d),
      .i_upset(upset)
  );

  // Return true with a chance of permille in a thousand
  function automatic bit chance(int unsigned permille);
    return $urandom_range(999) < permille;
  endfunction

  // Flip one bit of one copy, unless that bit is already flipped in another copy
  task automatic add_upset();
    int register;
    int copy;
    int bit_index;
    register = $urandom_range(REGISTERS - 1);
    copy = $urandom_range(COPIES - 1);
    bit_index = $urandom_range(WIDTH - 1);
    for (int other = 0; other < COPIES; other++) begin
      if (other != copy && upset[register][other][bit_index]) return;
    end
    upset[register][copy][bit_index] = 1'b1;
    upsets++;
  endtask

  // Drive the inputs of the next edge
  task automatic drive();
    logic upset_before;
    rst_n = !chance(5);
    resets += !rst_n;
    for (int register = 0; register < REGISTERS; register++) begin
      load[register] = chance(100);
      d[register] = WIDTH'($urandom);
    end
    upset_before = upset != '0;
    upset = '0;
    if (chance(150)) begin
      add_upset();
      if (chance(200)) add_upset();
    end
    if (upset != '0) begin
      upset_edges++;
      back_to_back += upset_before;
      shared_edges += $countones(upset) > 1;
    end
  endtask

  // Count the steps of the modelled counter
  always @(posedge clk) begin
    counts += u_harness.report_late_r;
    loads += $countones(u_harness.loaded_r);
  end

  initial begin
    void'($value$plusargs("steps=%d", steps));
    $display("tb_formal_cfg_tmr: %0d steps, %0d registers of %0d bits", steps, REGISTERS, WIDTH);

    for (int unsigned step = 1; step <= steps; step++) begin
      @(posedge clk);
      #(PERIOD / 8);
      drive();
      if (step % 5000 == 0)
        $display("tb_formal_cfg_tmr: step %0d, %0d upsets at %0d edges, %0d counts", step, upsets, upset_edges,
                 counts);
    end

    $display("tb_formal_cfg_tmr: %0d upsets, %0d edges with several, %0d in consecutive edges, %0d counts",
             upsets, shared_edges, back_to_back, counts);
    $display("tb_formal_cfg_tmr: %0d loads, %0d resets", loads, resets);
    if (upsets == 0 || shared_edges == 0 || back_to_back == 0 || counts == 0 || loads == 0 || resets == 0) begin
      $display("FAIL: tb_formal_cfg_tmr saw too little activity");
      $fatal(1);
    end
    $display("PASS: tb_formal_cfg_tmr");
    $finish;
  end

endmodule
