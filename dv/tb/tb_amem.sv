// Analog memory model

module tb_amem
  import tb_cont_pkg::*;
#(
    parameter int CHANNELS = tb_cont_pkg::CHANNELS,
    parameter int COLUMNS  = tb_cont_pkg::COLUMNS
) (
    input  logic                      i_clk_bx,
    input  logic                      i_clk_core,
    input  logic                      i_rst_n,
    input  logic                      i_checks_on,
    input  int                        i_bunch,
    input  logic                      i_col_sel_en,
    input  logic [$clog2(COLUMNS)-1:0] i_col_sel,
    input  logic [COLUMNS-1:0]        i_col_erase,
    input  logic [CHANNELS-1:0]       i_gain,
    input  logic                      i_rd_col_en,
    input  logic [$clog2(COLUMNS)-1:0] i_rd_col,
    input  logic                      i_rd_time,
    input  logic                      i_rd_dual,
    output real                       o_value  [CHANNELS],
    output real                       o_delay  [CHANNELS],
    output real                       o_low_value [CHANNELS],
    output real                       o_low_delay [CHANNELS],
    output int                        o_read_bunch,
    output int                        o_errors
);

  // Column state, packed so that the assertions sample it
  logic [COLUMNS-1:0] held;
  logic [COLUMNS-1:0] committed;
  logic [COLUMNS-1:0] converted;
  logic [COLUMNS-1:0] erased_since_reset = '0;

  int capture_bunch[COLUMNS];
  logic [CHANNELS-1:0] capture_gain[COLUMNS];
  int displaced_bunch = -1;
  longint opened_at[COLUMNS];
  longint local_bunch = 0;

  // Default values per channel over time, and single-capture overrides
  int default_bunch[CHANNELS][$];
  cell_t default_cell[CHANNELS][$];
  cell_t override_cell[longint];

  // Statistics
  int captures = 0;
  int erases = 0;
  int conversions = 0;
  int releases = 0;

  initial begin
    o_errors = 0;
    o_read_bunch = -1;
    foreach (o_value[channel]) begin
      o_value[channel] = 0.0;
      o_delay[channel] = 0.5;
      o_low_value[channel] = 0.0;
      o_low_delay[channel] = 0.5;
    end
    clear_columns();
  end

  function automatic longint key(int bunch, int channel);
    return longint'(bunch) * CHANNELS + longint'(channel);
  endfunction

  function automatic void clear_columns();
    held = '0;
    committed = '0;
    converted = '0;
    foreach (capture_bunch[column]) begin
      capture_bunch[column] = -1;
      capture_gain[column] = '0;
      opened_at[column] = 0;
    end
  endfunction

  // Record stimulus values, called one bunch ahead of the capture
  function automatic void set_default(int bunch, int channel, cell_t values);
    default_bunch[channel].push_back(bunch);
    default_cell[channel].push_back(both_gains(values));
  endfunction

  function automatic void set_override(int bunch, int channel, cell_t values);
    override_cell[key(bunch, channel)] = both_gains(values);
  endfunction

  // Values a capture of this bunch stores in one channel
  function automatic cell_t stored(int bunch, int channel);
    if (override_cell.exists(key(bunch, channel))) return override_cell[key(bunch, channel)];
    for (int index = default_bunch[channel].size() - 1; index >= 0; index--) begin
      if (default_bunch[channel][index] <= bunch) return default_cell[channel][index];
    end
    return EMPTY_CELL;
  endfunction

  function automatic void forget_bunch(int bunch);
    if (bunch < 0) return;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (override_cell.exists(key(bunch, channel))) override_cell.delete(key(bunch, channel));
    end
  endfunction

  // Columns erased since the last call, to check the erase of every column at a reset
  function automatic logic [COLUMNS-1:0] take_erased();
    logic [COLUMNS-1:0] erased = erased_since_reset;
    erased_since_reset = '0;
    return erased;
  endfunction

  // Forget every column and value after an external reset
  function automatic void restart();
    foreach (default_bunch[channel]) begin
      default_bunch[channel].delete();
      default_cell[channel].delete();
    end
    override_cell.delete();
    clear_columns();
  endfunction

  // Show the comparators the column on the read lines
  // A single-gain charge run puts the sample of the gain captured with the column on i_cmp, a dual one the
  // high-gain sample on i_cmp and the low-gain sample on i_cmp_low.
  function automatic void refresh();
    int bunch = capture_bunch[i_rd_col];
    o_read_bunch = bunch;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      cell_t values;
      bit high;
      if (bunch < 0) begin
        o_value[channel] = 0.0;
        o_delay[channel] = 0.5;
        o_low_value[channel] = 0.0;
        o_low_delay[channel] = 0.5;
        continue;
      end
      values = stored(bunch, channel);
      high = i_rd_dual === 1'b1 || capture_gain[i_rd_col][channel] === 1'b1;
      o_low_value[channel] = values.low_charge;
      o_low_delay[channel] = values.low_delay;
      if (i_rd_time) begin
        o_value[channel] = values.time_value;
        o_delay[channel] = values.time_delay;
      end else begin
        o_value[channel] = high ? values.charge : values.low_charge;
        o_delay[channel] = high ? values.charge_delay : values.low_delay;
      end
    end
  endfunction

  always @(i_rd_col or i_rd_time or i_rd_dual or i_rd_col_en) refresh();

  // Erase, decide and capture once per bunch
  always @(negedge i_clk_bx) begin
    local_bunch++;
    for (int column = 0; column < COLUMNS; column++) begin
      if (i_col_erase[column] === 1'b1) erased_since_reset[column] = 1'b1;
    end
    if (!i_rst_n) begin
      clear_columns();
    end else begin
      // Apply the erases first
      for (int column = 0; column < COLUMNS; column++) begin
        if (i_col_erase[column] !== 1'b1) continue;
        erases++;
        if (committed[column] && !converted[column]) releases++;
        forget_bunch(capture_bunch[column]);
        held[column] = 1'b0;
        committed[column] = 1'b0;
        converted[column] = 1'b0;
      end

      // Commit the column opened two bunches ago unless it was erased
      for (int column = 0; column < COLUMNS; column++) begin
        if (held[column] && !committed[column] && opened_at[column] == local_bunch - 2) committed[column] = 1'b1;
      end

      // Capture into the selected column
      if (i_col_sel_en === 1'b1) begin
        captures++;
        displaced_bunch = held[i_col_sel] ? capture_bunch[i_col_sel] : -1;
        held[i_col_sel] = 1'b1;
        committed[i_col_sel] = 1'b0;
        converted[i_col_sel] = 1'b0;
        opened_at[i_col_sel] = local_bunch;
        capture_bunch[i_col_sel] = i_bunch >= 0 ? i_bunch : -1;
        capture_gain[i_col_sel] = i_gain;
      end else begin
        forget_bunch(i_bunch);
      end
      if (i_rd_col_en === 1'b1) refresh();
    end
  end

  // Mark the column taken by the converter
  logic read_enabled = 1'b0;

  always @(posedge i_clk_core) begin
    if (i_rst_n && i_rd_col_en === 1'b1 && !read_enabled) begin
      conversions++;
      converted[i_rd_col] = 1'b1;
    end
    read_enabled = i_rd_col_en === 1'b1;
  end

  // Assertions

  // A selected column is free or erased in the same bunch
  a_select_free :
  assert property (@(negedge i_clk_bx) disable iff (!i_rst_n || !i_checks_on)
    i_col_sel_en |-> !held[i_col_sel] || i_col_erase[i_col_sel])
  else begin
    o_errors++;
    $display("ERROR %0t bunch %0d: column %0d selected while it holds the capture of bunch %0d",
             $realtime, i_bunch, i_col_sel, displaced_bunch);
  end

  // Only committed columns are converted, each once
  a_convert_committed :
  assert property (@(posedge i_clk_core) disable iff (!i_rst_n || !i_checks_on)
    $rose(i_rd_col_en) |-> committed[i_rd_col] && !converted[i_rd_col])
  else begin
    o_errors++;
    $display("ERROR %0t bunch %0d: column %0d converted while %s", $realtime, i_bunch, i_rd_col,
             !committed[i_rd_col] ? "not committed" : "already converted");
  end

  // A column on the read lines is not erased
  a_no_erase_in_read :
  assert property (@(negedge i_clk_bx) disable iff (!i_rst_n || !i_checks_on)
    i_rd_col_en |-> !i_col_erase[i_rd_col])
  else begin
    o_errors++;
    $display("ERROR %0t bunch %0d: column %0d erased while it is being converted", $realtime, i_bunch,
             i_rd_col);
  end

endmodule
