// Train map reader harness under random stimulus

module tb_formal_map_reader;
  import gr_pkg::*;

  localparam time PERIOD = 2000;
  localparam int CHANNELS = 4;
  localparam int COLUMNS = 3;
  localparam int DEPTH = CHANNELS * COLUMNS + COLUMNS;
  localparam int MAP_W = 2 + 2 * CODE_W;

  logic clk = 1'b0;
  int unsigned steps = 20000;

  // Stimulus
  logic rst_n = 1'b1;
  logic abort = 1'b0;
  logic drop = 1'b0;
  logic start = 1'b0;
  logic [CHAIN_NCOL_W-1:0] ncol = '0;
  chain_header_t header = '0;
  chain_eoe_t eoe = '0;
  logic [COLUMNS-1:0][CHANNELS-1:0] written = '0;
  gain_mode_e gain_mode = GAIN_MODE_EXTERNAL;
  logic [DEPTH-1:0][MAP_W-1:0] map = '0;
  logic ready = 1'b0;
  int unsigned ready_rate = 500;

  // Activity seen
  int unsigned maps = 0;
  int unsigned whole = 0;
  int unsigned cut = 0;
  int unsigned cut_kept = 0;
  int unsigned idle_rises = 0;
  int unsigned late_rises = 0;
  int unsigned eof_rises = 0;
  int unsigned resets = 0;
  int unsigned longest = 0;

  always #(PERIOD / 2) clk = ~clk;

  formal_map_reader #(
      .CHANNELS(CHANNELS),
      .COLUMNS (COLUMNS)
  ) u_harness (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_abort    (abort),
      .i_drop     (drop),
      .i_start    (start),
      .i_ncol     (ncol),
      .i_header   (header),
      .i_eoe      (eoe),
      .i_written  (written),
      .i_gain_mode(gain_mode),
      .i_map      (map),
      .i_u_ready  (ready)
  );

  // Return true with a chance of permille in a thousand
  function automatic bit chance(int unsigned permille);
    return $urandom_range(999) < permille;
  endfunction

  // Draw a new map and its RAM contents
  task automatic new_map();
    ncol = CHAIN_NCOL_W'($urandom_range(COLUMNS));
    header = chain_header_t'($urandom);
    eoe = chain_eoe_t'($urandom);
    written = ($urandom & $urandom) | $urandom;
    gain_mode = gain_mode_e'($urandom_range(3));
    for (int slot = 0; slot < DEPTH; slot++) map[slot] = MAP_W'($urandom);
  endtask

  // Drive the inputs of the next edge. The map changes only while the reader is idle,
  // and ready stays high for long stretches so that the bounds are reached.
  task automatic drive();
    rst_n = !chance(2);
    abort = chance(3);
    resets += !rst_n || abort;
    start = 1'b0;
    if (!u_harness.busy) begin
      if (chance(300)) new_map();
      start = chance(200);
    end
    if (chance(40)) drop = !drop;
    if (chance(20)) ready_rate = chance(500) ? 1000 : $urandom_range(100, 900);
    ready = chance(ready_rate);
  endtask

  // Count the maps that ended whole or cut, and the rises that must change nothing
  always @(posedge clk) begin
    if (u_harness.rst_n) begin
      if (u_harness.pop && u_harness.u_data.eof && u_harness.open_r) begin
        maps++;
        if (u_harness.dropped_r) begin
          cut++;
          if (u_harness.ready_kept_r) begin
            cut_kept++;
            if (u_harness.age_r > longest) longest = u_harness.age_r;
          end
        end else begin
          whole++;
        end
      end
      if (u_harness.drop_rise && !u_harness.i_abort) begin
        if (!u_harness.open_r) idle_rises++;
        else if (u_harness.u_reader.item_r == 3'd0) late_rises++;
        else if (u_harness.u_reader.item_r != 3'd6 && u_harness.u_reader.issue && u_harness.u_reader.issue_eof) eof_rises++;
      end
    end
  end

  initial begin
    void'($value$plusargs("steps=%d", steps));
    $display("tb_formal_map_reader: %0d steps, %0d channels, %0d columns", steps, CHANNELS, COLUMNS);

    for (int unsigned step = 1; step <= steps; step++) begin
      @(posedge clk);
      #(PERIOD / 8);
      drive();
      if (step % 5000 == 0)
        $display("tb_formal_map_reader: step %0d, %0d maps, %0d whole, %0d cut", step, maps, whole, cut);
    end

    $display("tb_formal_map_reader: %0d maps, %0d whole, %0d cut, %0d cut with ready high, longest %0d edges",
             maps, whole, cut, cut_kept, longest);
    $display("tb_formal_map_reader: rises %0d idle, %0d after the own eof, %0d with the own eof, %0d resets",
             idle_rises, late_rises, eof_rises, resets);
    if (whole == 0 || cut == 0 || cut_kept == 0 || idle_rises == 0 || late_rises == 0 || eof_rises == 0
        || resets == 0) begin
      $display("FAIL: tb_formal_map_reader saw too little activity");
      $fatal(1);
    end
    $display("PASS: tb_formal_map_reader");
    $finish;
  end

endmodule
