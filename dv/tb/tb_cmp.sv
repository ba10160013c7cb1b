// Comparators of the ramp ADC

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
    input  var real             i_value       [CHANNELS],
    input  var real             i_delay       [CHANNELS],
    input  int                  i_read_bunch,
    input  var real             i_core_period,
    output logic [CHANNELS-1:0] o_cmp,
    output int                  o_errors
);

  localparam int RANGE_OFFSET = 8;

  // Resolution of each capture bunch the model expects to be converted
  int resolution_at[int];
  bit loaded = 1'b0;
  bit exact = 1'b1;
  int run_id = 0;
  int runs = 0;
  int unknown_bunches = 0;
  int range_mismatches = 0;
  int resolutions_seen[int];

  initial begin
    o_cmp = '0;
    o_errors = 0;
  end

  // Read the resolution of each capture bunch from columns.txt
  function automatic int load(string path, bit exact_mode);
    int file;
    string line;
    int frame;
    int bunch;
    int resolution;
    exact = exact_mode;
    resolution_at.delete();
    file = $fopen(path, "r");
    loaded = file != 0;
    if (file == 0) return -1;
    while ($fgets(line, file) != 0) begin
      if ($sscanf(line, "%d %d %d", frame, bunch, resolution) == 3) resolution_at[bunch] = resolution;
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

  // Fire the scheduled comparators in time order until the run ends
  task automatic fire(int id, int order[$], realtime when[CHANNELS]);
    foreach (order[index]) begin
      int channel = order[index];
      if (when[channel] > $realtime) #(when[channel] - $realtime);
      if (id != run_id) return;
      o_cmp[channel] = 1'b1;
    end
  endtask

  // Schedule each channel of a starting ramp at (v + d) core periods
  task automatic start_ramp(int id, realtime start);
    int resolution = pin_resolution(i_read_bunch);
    real scale = real'(1 << (CODE_BITS - resolution));
    realtime when[CHANNELS];
    int order[$];
    runs++;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      int position = order.size();
      if (i_value[channel] < 0.0 || i_value[channel] >= 4096.0) continue;
      when[channel] = start + (i_value[channel] / scale + i_delay[channel]) * i_core_period;
      while (position > 0 && when[order[position-1]] > when[channel]) position--;
      order.insert(position, channel);
    end
    fork
      fire(id, order, when);
    join_none
  endtask

  // Raise stuck comparators one core period after the ramp reset ends
  // They rise 0.1 ns after that core edge, so the synchronizer never samples a change on its edge.
  task automatic raise_stuck(int id);
    logic [CHANNELS-1:0] stuck = '0;
    for (int channel = 0; channel < CHANNELS; channel++) stuck[channel] = i_value[channel] < 0.0;
    if (stuck == '0) return;
    #(i_core_period + 0.1ns);
    if (id == run_id) o_cmp = o_cmp | stuck;
  endtask

  always @(posedge i_ramp_reset) begin
    run_id++;
    o_cmp = '0;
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
    if (i_rd_col_en === 1'b1) start_ramp(run_id, $realtime);
  end

endmodule
