// Cell wrapper testbench

`timescale 1ps / 1ps

module tb_cells;

  localparam int PULSE_W = 4;
  localparam int MARGIN = 100;

  int period;
  int cycles;
  int errors;
  bit clk;
  bit rst_n;
  bit ram_run;

  // ---------------------------------------------------------------------------
  // RAM wrappers, behavioural and mapped to macros

  int ram_errors[9];
  int ram_reads [9];

  tb_ram_check #(
      .NAME ("ram 16x8"),
      .WIDTH(8),
      .DEPTH(16)
  ) u_ram_small (
      .clk   (clk),
      .run   (ram_run),
      .errors(ram_errors[0]),
      .reads (ram_reads[0])
  );

  tb_ram_check #(
      .NAME ("ram 512x34"),
      .WIDTH(34),
      .DEPTH(512)
  ) u_ram_derand (
      .clk   (clk),
      .run   (ram_run),
      .errors(ram_errors[1]),
      .reads (ram_reads[1])
  );

  tb_ram_check #(
      .NAME ("ram 576x26"),
      .WIDTH(26),
      .DEPTH(576)
  ) u_ram_map (
      .clk   (clk),
      .run   (ram_run),
      .errors(ram_errors[2]),
      .reads (ram_reads[2])
  );

  tb_ram_check #(
      .NAME ("ram 72x64"),
      .WIDTH(64),
      .DEPTH(72)
  ) u_ram_ped_train (
      .clk   (clk),
      .run   (ram_run),
      .errors(ram_errors[3]),
      .reads (ram_reads[3])
  );

  tb_ram_check #(
      .NAME("macro 512x34"),
      .WIDTH(34),
      .DEPTH(512),
      .USE_MACROS(1'b1)
  ) u_macro_derand (
      .clk   (clk),
      .run   (ram_run),
      .errors(ram_errors[4]),
      .reads (ram_reads[4])
  );

  tb_ram_check #(
      .NAME("macro 576x26"),
      .WIDTH(26),
      .DEPTH(576),
      .USE_MACROS(1'b1)
  ) u_macro_map (
      .clk   (clk),
      .run   (ram_run),
      .errors(ram_errors[5]),
      .reads (ram_reads[5])
  );

  tb_ram_check #(
      .NAME("macro 128x64"),
      .WIDTH(64),
      .DEPTH(128),
      .USE_MACROS(1'b1)
  ) u_macro_ped (
      .clk   (clk),
      .run   (ram_run),
      .errors(ram_errors[6]),
      .reads (ram_reads[6])
  );

  tb_ram_check #(
      .NAME("macro 72x64"),
      .WIDTH(64),
      .DEPTH(72),
      .USE_MACROS(1'b1)
  ) u_macro_ped_train (
      .clk   (clk),
      .run   (ram_run),
      .errors(ram_errors[7]),
      .reads (ram_reads[7])
  );

  tb_ram_check #(
      .NAME("macro 2048x12"),
      .WIDTH(12),
      .DEPTH(2048),
      .USE_MACROS(1'b1)
  ) u_macro_stamps (
      .clk   (clk),
      .run   (ram_run),
      .errors(ram_errors[8]),
      .reads (ram_reads[8])
  );

  // ---------------------------------------------------------------------------
  // Pulse capture, with and without the catch cell

  logic [PULSE_W-1:0] pulse;
  logic [PULSE_W-1:0] caught_q;
  logic [PULSE_W-1:0] level_q;

  gr_sync_rf #(
      .WIDTH(PULSE_W),
      .CATCH(1'b1)
  ) u_sync_catch (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_d    (pulse),
      .o_q    (caught_q)
  );

  gr_sync_rf #(
      .WIDTH(PULSE_W),
      .CATCH(1'b0)
  ) u_sync_level (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_d    (pulse),
      .o_q    (level_q)
  );

  // ---------------------------------------------------------------------------
  // Synchronizer bank and triplicated register

  localparam int SYNC_STAGES = 3;

  logic [3:0] sync_d;
  logic [3:0] sync_q;
  logic [5:0] tmr_d;
  logic [5:0] tmr_q  [3];

  gr_sync_bit #(
      .WIDTH(4),
      .STAGES(SYNC_STAGES),
      .RESET_VALUE(4'b1010)
  ) u_sync_bank (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_d    (sync_d),
      .o_q    (sync_q)
  );

  for (genvar copy = 0; copy < 3; copy++) begin : g_tmr
    gr_cell_tmr #(
        .WIDTH(6),
        .RESET_VALUE(6'h2b)
    ) u_copy (
        .i_clk  (clk),
        .i_rst_n(rst_n),
        .i_d    (tmr_d),
        .o_q    (tmr_q[copy])
    );
  end

  // ---------------------------------------------------------------------------
  // Clock and reset

  initial begin
    if (!$value$plusargs("period=%d", period)) period = 25000;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    clk = 1'b0;
    forever #(period / 2) clk = !clk;
  end

  function automatic void error(string message);
    errors++;
    if (errors <= 20) $display("%t ERROR %s", $time, message);
  endfunction

  // ---------------------------------------------------------------------------
  // Pulse stimulus. Pulse edges stay MARGIN away from rising clock edges,
  // where the documented result is either period.

  function automatic longint next_clear_time(longint when);
    longint phase;
    longint full;
    longint margin;
    full   = longint'(period);
    margin = longint'(MARGIN);
    phase  = (when - full / 2) % full;
    if (phase < 0) phase += full;
    if (phase < margin) return when + (margin - phase);
    if (phase > full - margin) return when + (full - phase) + margin;
    return when;
  endfunction

  int pulses[PULSE_W];
  int spanning[PULSE_W];
  bit stimulus_on;

  for (genvar lane = 0; lane < PULSE_W; lane++) begin : g_pulse
    initial begin
      longint start;
      longint stop;
      int width;
      int kind;
      pulse[lane] = 1'b0;
      wait (stimulus_on);
      while (stimulus_on) begin
        // Choose short, medium and long pulses
        kind = $urandom_range(0, 3);
        case (kind)
          0: width = $urandom_range(1000, 3000);
          1: width = $urandom_range(1000, period);
          2: width = $urandom_range(period / 2, 3 * period);
          default: width = $urandom_range(1000, 2 * period);
        endcase
        #($urandom_range(500, 3 * period));
        start = next_clear_time($time);
        #(start - $time);
        pulse[lane] = 1'b1;
        pulses[lane]++;
        stop = next_clear_time(start + longint'(width));
        #(stop - $time);
        pulse[lane] = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pulse model: a period is marked when the pulse is high at any time in it,
  // and a pulse high at the edge marks the next period too.

  bit [PULSE_W-1:0] seen_in_period;
  bit [PULSE_W-1:0] expect_caught;
  bit [PULSE_W-1:0] expect_level;
  bit model_valid;
  int periods_checked;
  int periods_marked;

  for (genvar lane = 0; lane < PULSE_W; lane++) begin : g_mark
    always @(posedge pulse[lane]) seen_in_period[lane] = 1'b1;
  end

  always @(posedge clk) begin
    // Compare the falling-edge flop with the period before last
    if (model_valid && rst_n) begin
      for (int lane = 0; lane < PULSE_W; lane++) begin
        if (caught_q[lane] !== expect_caught[lane]) begin
          error($sformatf(
                "catch lane %0d: got %b, expected %b", lane, caught_q[lane], expect_caught[lane]));
        end
        if (level_q[lane] !== expect_level[lane]) begin
          error($sformatf(
                "level lane %0d: got %b, expected %b", lane, level_q[lane], expect_level[lane]));
        end
      end
      periods_checked++;
    end

    // Close the period that ends at this edge
    for (int lane = 0; lane < PULSE_W; lane++) begin
      expect_caught[lane] = seen_in_period[lane];
      expect_level[lane]  = pulse[lane];
      if (seen_in_period[lane]) periods_marked++;
      if (pulse[lane]) spanning[lane]++;
      seen_in_period[lane] = pulse[lane];
    end
    model_valid = rst_n;
  end

  // ---------------------------------------------------------------------------
  // Synchronizer bank and register copies

  logic [3:0] sync_history[SYNC_STAGES];
  logic [5:0] tmr_expected;
  int sync_checked;
  bit sync_in_reset;

  always @(negedge clk) begin
    sync_d = 4'($urandom);
    tmr_d  = 6'($urandom);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      if (sync_q !== 4'b1010 && sync_in_reset) error("sync bank: reset value");
      for (int stage = 0; stage < SYNC_STAGES; stage++) sync_history[stage] = 4'b1010;
      tmr_expected = 6'h2b;
    end else begin
      if (sync_q !== sync_history[SYNC_STAGES-1]) begin
        error($sformatf("sync bank: got %h, expected %h", sync_q, sync_history[SYNC_STAGES-1]));
      end
      for (int copy = 0; copy < 3; copy++) begin
        if (tmr_q[copy] !== tmr_expected) begin
          error($sformatf("tmr copy %0d: got %h, expected %h", copy, tmr_q[copy], tmr_expected));
        end
      end
      for (int stage = SYNC_STAGES - 1; stage > 0; stage--) begin
        sync_history[stage] = sync_history[stage-1];
      end
      sync_history[0] = sync_d;
      tmr_expected = tmr_d;
    end
    sync_checked++;
    sync_in_reset = !rst_n;
  end

  // ---------------------------------------------------------------------------
  // Sequence

  initial begin
    int ram_total_errors;
    errors = 0;
    rst_n = 1'b0;
    ram_run = 1'b0;
    stimulus_on = 1'b0;
    $display("tb_cells: period %0d ps, %0d cycles", period, cycles);

    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    ram_run = 1'b1;
    stimulus_on = 1'b1;
    $display("tb_cells: reset released, random traffic starts");

    for (int block = 0; block < 4; block++) begin
      repeat (cycles / 4) @(posedge clk);
      $display("tb_cells: %0d cycles, %0d periods checked, %0d errors", (block + 1) * (cycles / 4),
               periods_checked, errors);
    end

    // Reset in the middle of pulses, then run again
    #(period / 4);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #(period / 4);
    rst_n = 1'b1;
    $display("tb_cells: reset during pulses");
    repeat (cycles / 8) @(posedge clk);
    stimulus_on = 1'b0;
    ram_run = 1'b0;
    repeat (8) @(posedge clk);

    // Report
    ram_total_errors = 0;
    for (int index = 0; index < 9; index++) begin
      ram_total_errors += ram_errors[index];
      if (ram_reads[index] < 100)
        error($sformatf("ram check %0d: only %0d reads", index, ram_reads[index]));
    end
    $display("tb_cells: RAM reads checked %0d %0d %0d %0d %0d %0d %0d %0d %0d, errors %0d",
             ram_reads[0], ram_reads[1], ram_reads[2], ram_reads[3], ram_reads[4], ram_reads[5],
             ram_reads[6], ram_reads[7], ram_reads[8], ram_total_errors);
    for (int lane = 0; lane < PULSE_W; lane++) begin
      $display("tb_cells: lane %0d: %0d pulses, %0d edges inside a pulse", lane, pulses[lane],
               spanning[lane]);
      if (pulses[lane] < 50 || spanning[lane] < 10)
        error($sformatf("lane %0d: too few pulses", lane));
    end
    $display("tb_cells: %0d periods checked, %0d marked", periods_checked, periods_marked);
    errors += ram_total_errors;
    if (errors == 0) begin
      $display("PASS: tb_cells");
      $finish;
    end else begin
      $display("FAIL: tb_cells with %0d errors", errors);
      $fatal(1, "tb_cells failed");
    end
  end

endmodule
