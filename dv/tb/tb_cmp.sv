// Comparators of the ramp ADC

// Stored values of the last run of each chip's comparators, read by the capture check
package tb_capture_pkg;

  localparam int MAX_CHIPS = 8;
  localparam int MAX_CHANNELS = 64;
  localparam int BANK_HIGH = 0;
  localparam int BANK_LOW = 1;

  string chip_scope[$];
  bit run_valid[MAX_CHIPS];
  bit run_dual[MAX_CHIPS];
  int run_resolution[MAX_CHIPS];
  real run_value[MAX_CHIPS][2][MAX_CHANNELS];

  // Register the scope that holds a comparator model, from the model's own path
  function automatic int register_chip(string path);
    int last = path.len() - 1;
    while (last > 0 && path[last] != ".") last--;
    chip_scope.push_back(path.substr(0, last - 1));
    return chip_scope.size() - 1;
  endfunction

  // Chip whose scope holds this path, the innermost one, or -1
  function automatic int find_chip(string path);
    int found = -1;
    foreach (chip_scope[chip]) begin
      string scope = chip_scope[chip];
      if (path.len() > scope.len() && path.substr(0, scope.len()) == {scope, "."}
          && (found < 0 || scope.len() > chip_scope[found].len()))
        found = chip;
    end
    return found;
  endfunction

endpackage

module tb_cmp
  import tb_cont_pkg::*;
#(
    parameter int CHANNELS = tb_cont_pkg::CHANNELS,
    parameter int COLUMNS  = tb_cont_pkg::COLUMNS
) (
    input  logic                i_ramp_reset,
    input  logic                i_ramp_start,
    input  logic [2:0]          i_ramp_range,
    input  logic                i_rd_col_en,
    input  logic                i_rd_time,
    input  logic                i_rd_dual,
    input  var real             i_value       [CHANNELS],
    input  var real             i_delay       [CHANNELS],
    input  var real             i_low_value   [CHANNELS],
    input  var real             i_low_delay   [CHANNELS],
    input  int                  i_read_bunch,
    input  var real             i_core_period,
    output logic [CHANNELS-1:0] o_cmp,
    output logic [CHANNELS-1:0] o_cmp_low,
    output int                  o_errors
);

  localparam int RANGE_OFFSET = 8;

  // Bounds of the time between two random levels on i_cmp_low while the chip must ignore it
  localparam int GARBAGE_MIN_PS = 700;
  localparam int GARBAGE_MAX_PS = 9000;

  // Resolution and gain mode of each capture bunch the model expects to be converted
  int resolution_at[int];
  int mode_at[int];
  bit loaded = 1'b0;
  bit exact = 1'b1;
  int run_id = 0;
  int runs = 0;
  int unknown_bunches = 0;
  int range_mismatches = 0;
  int dual_mismatches = 0;
  int dual_runs = 0;
  int garbage_changes = 0;
  int resolutions_seen[int];

  int chip;

  initial begin
    o_cmp = '0;
    o_cmp_low = '0;
    o_errors = 0;
    chip = tb_capture_pkg::register_chip($sformatf("%m"));
    if (chip >= tb_capture_pkg::MAX_CHIPS || CHANNELS > tb_capture_pkg::MAX_CHANNELS)
      $fatal(1, "tb_cmp: %0d chips or %0d channels beyond the capture check", chip + 1, CHANNELS);
  end

  // Publish the values of the starting run for the capture check
  function automatic void publish_run(int resolution);
    tb_capture_pkg::run_valid[chip] = 1'b1;
    tb_capture_pkg::run_dual[chip] = i_rd_dual === 1'b1;
    tb_capture_pkg::run_resolution[chip] = resolution;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      tb_capture_pkg::run_value[chip][tb_capture_pkg::BANK_HIGH][channel] = i_value[channel];
      tb_capture_pkg::run_value[chip][tb_capture_pkg::BANK_LOW][channel] = i_low_value[channel];
    end
  endfunction

  // Read the resolution of each capture bunch from columns.txt, and the gain mode where a fourth field gives it
  function automatic int load(string path, bit exact_mode);
    int file;
    string line;
    int frame;
    int bunch;
    int resolution;
    int mode;
    int found;
    exact = exact_mode;
    resolution_at.delete();
    mode_at.delete();
    file = $fopen(path, "r");
    loaded = file != 0;
    if (file == 0) return -1;
    while ($fgets(line, file) != 0) begin
      found = $sscanf(line, "%d %d %d %d", frame, bunch, resolution, mode);
      if (found >= 3) resolution_at[bunch] = resolution;
      if (found == 4) mode_at[bunch] = mode;
    end
    $fclose(file);
    return resolution_at.size();
  endfunction

  // Resolution the model expects for a capture, or -1 when the capture is not listed
  function automatic int expected_resolution(int bunch);
    if (resolution_at.exists(bunch)) return resolution_at[bunch];
    unknown_bunches++;
    if (exact) begin
      o_errors++;
      $display("ERROR %0t: the converter reads the capture of bunch %0d, which no expected frame holds",
               $realtime, bunch);
    end
    return -1;
  endfunction

  // Resolution of the starting run, from the range pin
  function automatic int pin_resolution(int bunch);
    int resolution = int'(i_ramp_range) + RANGE_OFFSET;
    int expected;
    if ($isunknown(i_ramp_range) || resolution > CODE_BITS) begin
      o_errors++;
      $display("ERROR %0t: o_ramp_range is %b at the ramp start, not a resolution code", $realtime, i_ramp_range);
      return CODE_BITS;
    end
    resolutions_seen[resolution] = resolutions_seen.exists(resolution) ? resolutions_seen[resolution] + 1 : 1;
    if (!loaded) return resolution;
    expected = expected_resolution(bunch);
    if (expected >= 0 && expected != resolution) begin
      o_errors++;
      range_mismatches++;
      $display("ERROR %0t: o_ramp_range gives %0d bits for the capture of bunch %0d, the model expects %0d",
               $realtime, resolution, bunch, expected);
    end
    return resolution;
  endfunction

  // Check o_rd_dual at the ramp start: 1 for the charge run of a column in AUTO, HIGH or LOW, else 0
  function automatic void check_dual(int bunch);
    bit expected;
    if (i_rd_dual === 1'b1) dual_runs++;
    if (!loaded || !mode_at.exists(bunch)) return;
    expected = i_rd_time === 1'b0 && mode_at[bunch] != 0;
    if (i_rd_dual !== expected) begin
      o_errors++;
      dual_mismatches++;
      $display("ERROR %0t: o_rd_dual is %b in the %s run of the capture of bunch %0d, mode %0d, expected %b",
               $realtime, i_rd_dual, i_rd_time ? "time" : "charge", bunch, mode_at[bunch], expected);
    end
  endfunction

  // Fire the scheduled comparators of one gain in time order until the run ends
  task automatic fire(int id, bit low, int order[$], realtime when[CHANNELS]);
    foreach (order[index]) begin
      int channel = order[index];
      if (when[channel] > $realtime) #(when[channel] - $realtime);
      if (id != run_id) return;
      if (low) o_cmp_low[channel] = 1'b1;
      else o_cmp[channel] = 1'b1;
    end
  endtask

  // Schedule each comparator of one gain at (v + d) core periods after the ramp start
  task automatic schedule(int id, bit low, realtime start, real scale, real value[CHANNELS], real delay[CHANNELS]);
    realtime when[CHANNELS];
    int order[$];
    for (int channel = 0; channel < CHANNELS; channel++) begin
      int position = order.size();
      if (value[channel] < 0.0 || value[channel] >= 4096.0) continue;
      when[channel] = start + (value[channel] / scale + delay[channel]) * i_core_period;
      while (position > 0 && when[order[position-1]] > when[channel]) position--;
      order.insert(position, channel);
    end
    fork
      fire(id, low, order, when);
    join_none
  endtask

  // Start the comparators of a ramp, both gains in a dual run
  task automatic start_ramp(int id, realtime start);
    int resolution = pin_resolution(i_read_bunch);
    real scale = real'(1 << (CODE_BITS - resolution));
    runs++;
    check_dual(i_read_bunch);
    publish_run(resolution);
    schedule(id, 1'b0, start, scale, i_value, i_delay);
    if (i_rd_dual === 1'b1) schedule(id, 1'b1, start, scale, i_low_value, i_low_delay);
  endtask

  // Raise stuck comparators one core period after the ramp reset ends
  // They rise 0.1 ns after that core edge, so the synchronizer never samples a change on its edge.
  task automatic raise_stuck(int id);
    logic [CHANNELS-1:0] stuck = '0;
    logic [CHANNELS-1:0] stuck_low = '0;
    bit dual = i_rd_dual === 1'b1;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      stuck[channel] = i_value[channel] < 0.0;
      stuck_low[channel] = dual && i_low_value[channel] < 0.0;
    end
    if (stuck == '0 && stuck_low == '0) return;
    #(i_core_period + 0.1ns);
    if (id != run_id) return;
    o_cmp = o_cmp | stuck;
    o_cmp_low = o_cmp_low | stuck_low;
  endtask

  always @(posedge i_ramp_reset) begin
    run_id++;
    o_cmp = '0;
  end

  // Clear the low-gain comparators in the ramp reset of a dual run, once o_rd_dual has taken its value on
  // the same edge
  always @(posedge i_ramp_reset) begin
    #1ps;
    if (i_rd_dual === 1'b1) o_cmp_low = '0;
  end

  // Drive random levels on i_cmp_low while o_rd_dual is 0, where the chip must ignore them
  initial begin
    forever begin
      #($urandom_range(GARBAGE_MAX_PS, GARBAGE_MIN_PS) * 1ps);
      if (i_rd_dual !== 1'b1) begin
        o_cmp_low = CHANNELS'({$urandom, $urandom});
        garbage_changes++;
      end
    end
  end

  always @(negedge i_ramp_start) run_id++;

  always @(negedge i_ramp_reset) begin
    if (i_rd_col_en === 1'b1) begin
      fork
        raise_stuck(run_id);
      join_none
    end
  end

  always @(posedge i_ramp_start) begin
    tb_capture_pkg::run_valid[chip] = 1'b0;
    if (i_rd_col_en === 1'b1) start_ramp(run_id, $realtime);
  end

endmodule

// Codes captured by both banks of gr_wilk against the stored values of the run

module tb_capture_check
  import gr_pkg::*;
#(
    parameter int CHANNELS = 64
) (
    input logic    i_clk,
    input logic    i_rst_n,
    input code_t   i_high_code   [CHANNELS],
    input chmask_t i_high_fired,
    input chmask_t i_high_stuck,
    input code_t   i_low_code    [CHANNELS],
    input chmask_t i_low_fired,
    input chmask_t i_low_stuck
);

  localparam int REPORTS = 5;

  int chip = -1;
  chmask_t high_seen = '0;
  chmask_t low_seen = '0;
  int checked[2] = '{0, 0};
  int errors = 0;

  function automatic code_t gray_to_bin(code_t gray);
    code_t value = gray;
    for (int shift = 1; shift < $bits(code_t); shift = shift * 2) value = value ^ (value >> shift);
    return value;
  endfunction

  function automatic void fail(string text);
    errors++;
    if (errors <= REPORTS) $error("%m: %s", text);
  endfunction

  // A code within one LSB of a stored value up to 2^R - 2, near full scale above it, 0 and stuck below 0
  function automatic void check_capture(int bank, int channel, code_t gray, bit stuck);
    string name = bank == tb_capture_pkg::BANK_HIGH ? "high-gain" : "low-gain";
    int resolution = tb_capture_pkg::run_resolution[chip];
    real value = tb_capture_pkg::run_value[chip][bank][channel];
    real stored = value / real'(1 << (RES_MAX - resolution));
    int top = (1 << resolution) - 2;
    int code = int'(gray_to_bin(gray));
    bit good;
    if (bank == tb_capture_pkg::BANK_LOW && !tb_capture_pkg::run_dual[chip]) begin
      fail($sformatf("channel %0d of the low-gain bank captured outside a dual run", channel));
      return;
    end
    if (value < 0.0) good = stuck && code == 0;
    else if (stored <= real'(top)) good = real'(code) - stored <= 1.0 && stored - real'(code) <= 1.0;
    else good = code >= top - 1;
    checked[bank]++;
    if (!good)
      fail($sformatf("channel %0d of the %s bank captured code %0d%s at %0d bits, stored value %.2f LSB",
                     channel, name, code, stuck ? " (stuck)" : "", resolution, stored));
  endfunction

  function automatic void check_bank(int bank, chmask_t fresh, code_t codes[CHANNELS], chmask_t stuck);
    if (chip < 0) chip = tb_capture_pkg::find_chip($sformatf("%m"));
    if (chip < 0) begin
      fail("no comparator model found for this chip");
      return;
    end
    if (!tb_capture_pkg::run_valid[chip]) begin
      fail($sformatf("captures %016x without a run of the comparator model", fresh));
      return;
    end
    for (int channel = 0; channel < CHANNELS; channel++)
      if (fresh[channel]) check_capture(bank, channel, codes[channel], stuck[channel]);
  endfunction

  // Check each capture once, after the edge that made it
  always @(negedge i_clk) begin
    if (i_rst_n === 1'b1) begin
      if (i_high_fired !== high_seen) check_bank(tb_capture_pkg::BANK_HIGH, i_high_fired & ~high_seen, i_high_code,
                                                 i_high_stuck);
      if (i_low_fired !== low_seen) check_bank(tb_capture_pkg::BANK_LOW, i_low_fired & ~low_seen, i_low_code,
                                               i_low_stuck);
    end
    high_seen = i_high_fired;
    low_seen = i_low_fired;
  end

  final begin
    $display("tb_capture_check: %0d high-gain and %0d low-gain captures checked against the stored values, %0d off (%m)",
             checked[tb_capture_pkg::BANK_HIGH], checked[tb_capture_pkg::BANK_LOW], errors);
  end

endmodule

`ifndef GR_GATES
bind gr_wilk tb_capture_check #(
    .CHANNELS(CHANNELS)
) u_capture_check (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_high_code (high_code),
    .i_high_fired(high_fired),
    .i_high_stuck(high_stuck),
    .i_low_code  (low_code),
    .i_low_fired (low_fired),
    .i_low_stuck (low_stuck)
);
`endif
