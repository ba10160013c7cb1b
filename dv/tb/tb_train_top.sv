// Train-build top-level testbench

module tb_train_top;
  import tb_train_pkg::*;

`ifdef GR_GATES
  localparam int RESET_BUNCHES = 4;
`else
  localparam int RESET_BUNCHES = 16;
`endif
  localparam int TAIL_BUNCHES = 100;
  localparam int PROGRESS_BUNCHES = 5000;
  localparam int COL_W = $clog2(COLUMNS);

  // Clocks and reset
  logic clk_bx = 1'b0;
  logic clk_core = 1'b0;
  logic rst_n = 1'b0;
  logic checks_on = 1'b0;
  real core_period = 2.604;
  int bunch = -1_000_000;

  // Shared pins
  logic scl;
  logic sda;
  logic [CHIPS-1:0] sda_oe;
  logic [7:0] fcmd = 8'h00;
  logic start_acq;
  logic start_conv_n;
  logic daq_token;
  logic [CHIPS-1:0] start_readout;
  logic [CHIPS-1:0] end_readout;
  logic [CHIPS-1:0] dout;
  logic [CHIPS-1:0] dout_oe;
  logic [CHIPS-1:0] chip_sat;
  logic [CHIPS-1:0] busy;
  logic [CHIPS-1:0] pwr_link;
  logic [7:0] chip_id[CHIPS];
  logic [6:0] i2c_address[CHIPS];

  // Expected output levels per chip and pin, from pins.txt
  pin_level_t pin_levels[CHIPS*PIN_COUNT][$];
  int pin_mismatches[CHIPS*PIN_COUNT];
  int pin_checks = 0;
  bit pins_on = 1'b1;

  // Per-chip stimulus lines, handed over once per bunch
  string chip_lines[CHIPS][$];
  event lines_ready;
  int chip_errors[CHIPS];
  bit restart_chips = 1'b0;

  // Pass counts of the readback feature, checked against ranges.txt
  count_range_t count_ranges[$];
  bit count_range_seen[string];
  int count_checks = 0;

  // Error counts
  int errors = 0;
  int daq_errors;
  int i2c_errors;

  // Run options
  string case_name = "";
  string stimulus_path = "";
  string model_path = "";
  int reset_at = -1;
  int watchdog_bunches = 0;
  int expected_records = 0;
  longint bunches_run = 0;

  // Stimulus file
  int stimulus_file = 0;
  int line_number = 0;
  string line = "";
  int line_bunch = -1;
  string line_key = "";
  bit have_line = 1'b0;
  bit end_seen = 1'b0;
  int end_bunch = 0;
  int drain = 0;
  string wait_for = "";
  int wait_chip = 0;
  int wait_readouts = 0;
  int wait_clocks = 0;
  int wait_limit = 100000;

  always #(BUNCH_PERIOD / 2) clk_bx = ~clk_bx;

  initial begin
    int phase;
    phase = $urandom_range(2603);
    #(phase * 1ps);
    forever #(core_period / 2) clk_core = ~clk_core;
  end

  initial
    foreach (chip_id[chip]) begin
      chip_id[chip] = 8'(8'h31 + chip);
      i2c_address[chip] = {3'b101, chip_id[chip][3:0]};
    end

  assign start_readout = {end_readout[CHIPS-2:0], daq_token};

  // Chips, each with its own front end, memory and comparators

  for (genvar chip = 0; chip < CHIPS; chip++) begin : g_chip
    logic [CHANNELS-1:0] disc;
    logic [CHANNELS-1:0] gain;
    logic ext_trig;
    logic trig_valid;
    logic noise_veto;
    logic col_sel_en;
    logic [COL_W-1:0] col_sel;
    logic [COLUMNS-1:0] col_erase;
    logic cal_pulse;
    logic pwr_analog;
    logic pwr_adc;
    logic rd_col_en;
    logic [COL_W-1:0] rd_col;
    logic rd_time;
    logic ramp_reset;
    logic ramp_start;
    logic [2:0] ramp_range;
    logic rd_dual;
    logic [CHANNELS-1:0] cmp;
    logic [CHANNELS-1:0] cmp_low;
    real cell_value[CHANNELS];
    real cell_delay[CHANNELS];
    real cell_low_value[CHANNELS];
    real cell_low_delay[CHANNELS];
    int read_bunch;
    int amem_errors;
    int cmp_errors;

    gr_train_top u_dut (
        .i_clk_bx       (clk_bx),
        .i_clk_core     (clk_core),
        .i_rst_n        (rst_n),
        .i_chip_id      (chip_id[chip]),
        .i_scl          (scl),
        .i_sda          (sda),
        .o_sda_oe       (sda_oe[chip]),
        .i_fcmd         (fcmd),
        .i_disc         (disc),
        .i_gain         (gain),
        .i_ext_trig     (ext_trig),
        .i_trig_valid   (trig_valid),
        .i_noise_veto   (noise_veto),
        .o_col_sel_en   (col_sel_en),
        .o_col_sel      (col_sel),
        .o_col_erase    (col_erase),
        .o_chip_sat     (chip_sat[chip]),
        .o_cal_pulse    (cal_pulse),
        .o_pwr_analog   (pwr_analog),
        .o_pwr_adc      (pwr_adc),
        .o_pwr_link     (pwr_link[chip]),
        .o_rd_col_en    (rd_col_en),
        .o_rd_col       (rd_col),
        .o_rd_time      (rd_time),
        .o_ramp_reset   (ramp_reset),
        .o_ramp_start   (ramp_start),
        .o_ramp_range   (ramp_range),
        .o_rd_dual      (rd_dual),
        .i_cmp          (cmp),
        .i_cmp_low      (cmp_low),
        .o_busy         (busy[chip]),
        .i_start_acq    (start_acq),
        .i_start_conv_n (start_conv_n),
        .i_start_readout(start_readout[chip]),
        .o_end_readout  (end_readout[chip]),
        .o_dout         (dout[chip]),
        .o_dout_oe      (dout_oe[chip])
    );

    tb_disc #(
        .CHANNELS(CHANNELS),
        .COLUMNS (COLUMNS)
    ) u_disc (
        .i_clk_core  (clk_core),
        .o_disc      (disc),
        .o_ext_trig  (ext_trig),
        .o_gain      (gain),
        .o_trig_valid(trig_valid),
        .o_noise_veto(noise_veto)
    );

    tb_amem #(
        .CHANNELS(CHANNELS),
        .COLUMNS (COLUMNS)
    ) u_amem (
        .i_clk_bx    (clk_bx),
        .i_clk_core  (clk_core),
        .i_rst_n     (rst_n),
        .i_checks_on (checks_on),
        .i_bunch     (bunch),
        .i_col_sel_en(col_sel_en),
        .i_col_sel   (col_sel),
        .i_col_erase (col_erase),
        .i_gain      (gain),
        .i_rd_col_en (rd_col_en),
        .i_rd_col    (rd_col),
        .i_rd_time   (rd_time),
        .i_rd_dual   (rd_dual),
        .o_value     (cell_value),
        .o_delay     (cell_delay),
        .o_low_value (cell_low_value),
        .o_low_delay (cell_low_delay),
        .o_read_bunch(read_bunch),
        .o_errors    (amem_errors)
    );

    tb_cmp #(
        .CHANNELS(CHANNELS),
        .COLUMNS (COLUMNS)
    ) u_cmp (
        .i_ramp_reset (ramp_reset),
        .i_ramp_start (ramp_start),
        .i_ramp_range (ramp_range),
        .i_rd_col_en  (rd_col_en),
        .i_rd_time    (rd_time),
        .i_rd_dual    (rd_dual),
        .i_value      (cell_value),
        .i_delay      (cell_delay),
        .i_low_value  (cell_low_value),
        .i_low_delay  (cell_low_delay),
        .i_read_bunch (read_bunch),
        .i_core_period(core_period),
        .o_cmp        (cmp),
        .o_cmp_low    (cmp_low),
        .o_errors     (cmp_errors)
    );

    assign chip_errors[chip] = amem_errors + cmp_errors;

    // Requests of the upset and flip models below
    event upset_go;
    bit upset_busy = 1'b0;
    int upset_index;
    int upset_bit;
    logic [COPIES-1:0] upset_copies;
    event deposit_go;
    int deposit_counter;
    logic [15:0] deposit_value;
    event walk_go;
    int walk_bit;
    event message_go;
    int message_bit;
    event pedestal_go;
    int pedestal_index;
    int pedestal_bit;

    // Apply this chip's lines of the coming bunch
    always @(lines_ready) begin
      while (chip_lines[chip].size() > 0) begin
        string text;
        int line_at;
        int index;
        string key;
        int channel;
        real offset;
        real width;
        logic [CHANNELS-1:0] value;
        tb_cont_pkg::cell_t values;
        string name;
        int bit_index;
        int copies;
        text = chip_lines[chip].pop_front();
        void'($sscanf(text, "%d %s", line_at, key));
        case (key)
          "disc": begin
            void'($sscanf(text, "%d %s %d %d %f %f", line_at, key, index, channel, offset, width));
            u_disc.pulse(channel, BUNCH_PERIOD / 2 + offset * 1ns, width * 1ns);
          end
          "gain": begin
            void'($sscanf(text, "%d %s %d %h", line_at, key, index, value));
            u_disc.set_gain(BUNCH_PERIOD / 2 + 1ns, value);
          end
          "veto":  u_disc.veto(BUNCH_PERIOD / 2 + 1ns, BUNCH_PERIOD - 2ns);
          "amdef", "amem": begin
            void'($sscanf(
                text,
                "%d %s %d %d %f %f %f %f",
                line_at,
                key,
                index,
                channel,
                values.charge,
                values.charge_delay,
                values.time_value,
                values.time_delay
            ));
            values.low_given = 1'b0;
            if (key == "amdef") u_amem.set_default(line_at, channel, values);
            else u_amem.set_override(line_at, channel, values);
          end
          "amdualdef", "amdual": begin
            void'($sscanf(
                text,
                "%d %s %d %d %f %f %f %f %f %f",
                line_at,
                key,
                index,
                channel,
                values.charge,
                values.charge_delay,
                values.low_charge,
                values.low_delay,
                values.time_value,
                values.time_delay
            ));
            values.low_given = 1'b1;
            if (key == "amdualdef") u_amem.set_default(line_at, channel, values);
            else u_amem.set_override(line_at, channel, values);
          end
          "upset": begin
            offset = BUNCH_PERIOD / 2 / 1ns;
            void'($sscanf(text, "%d %s %d %s %d %d %f", line_at, key, index, name, bit_index, copies, offset));
            // Pass the target as its index, because Verilator takes a string local of the fork when the process
            // starts rather than when the fork is executed
            fork
              automatic int  target = upset_target(name);
              automatic int  upset_at_bit = bit_index;
              automatic int  upset_at_copies = copies;
              automatic real upset_at_offset = offset;
              upset(target, upset_at_bit, upset_at_copies, upset_at_offset);
            join_none
          end
          "pedflip": begin
            offset = BUNCH_PERIOD / 2 / 1ns;
            void'($sscanf(text, "%d %s %d %d %d %f", line_at, key, index, channel, bit_index, offset));
            fork
              automatic int  entry = channel;
              automatic int  entry_bit = bit_index;
              automatic real entry_offset = offset;
              flip_pedestal(entry, entry_bit, entry_offset);
            join_none
          end
          "walkflip": begin
            offset = BUNCH_PERIOD / 2 / 1ns;
            void'($sscanf(text, "%d %s %d %d %f", line_at, key, index, bit_index, offset));
            fork
              automatic int  walker_bit = bit_index;
              automatic real walker_offset = offset;
              flip_walker(walker_bit, walker_offset);
            join_none
          end
          "msgflip": begin
            void'($sscanf(text, "%d %s %d %d", line_at, key, index, bit_index));
            message_bit = bit_index;
            ->message_go;
          end
          "setcount": begin
            void'($sscanf(text, "%d %s %d %s %d", line_at, key, index, name, copies));
            fork
              automatic int counter = sig_counter(name);
              automatic int count_value = copies;
              set_count(counter, count_value);
            join_none
          end
          default: ;
        endcase
      end
    end

    // Upsets, flips and deposits into this chip's state, each at its offset into the bunch. The flipped value is
    // written straight into the flop, which keeps it until its next edge, because a force on these flops slowed
    // the Verilator build of this testbench about tenfold.

    task automatic upset(int target, int bit_index, int copies, real offset);
      #(BUNCH_PERIOD / 2 + offset * 1ns);

      // Take the targets one at a time, so that two upsets at one time both land
      wait (!upset_busy);
      upset_busy = 1'b1;
      upset_index = target;
      upset_bit = bit_index;
      upset_copies = COPIES'(copies);
      if (upset_index < 0) error($sformatf("chip %0d: an upset of an unknown target", chip));
      else begin
        $display("%0t bunch %0d: chip %0d %s bit %0d upset in copies %b", $realtime, bunch, chip,
                 UPSET_TARGET_NAMES[target], bit_index, upset_copies);
        ->upset_go;
      end
      #2ps;
      upset_busy = 1'b0;
    endtask

    task automatic flip_pedestal(int index, int bit_index, real offset);
      #(BUNCH_PERIOD / 2 + offset * 1ns);
      pedestal_index = index;
      pedestal_bit   = bit_index;
      ->pedestal_go;
      $display("%0t bunch %0d: chip %0d pedestal entry %0d bit %0d flipped", $realtime, bunch, chip, index, bit_index);
    endtask

    task automatic flip_walker(int bit_index, real offset);
      #(BUNCH_PERIOD / 2 + offset * 1ns);
      walk_bit = bit_index;
      ->walk_go;
      $display("%0t bunch %0d: chip %0d register walker CRC bit %0d flipped", $realtime, bunch, chip, bit_index);
    endtask

    task automatic set_count(int counter, int value);
      #(BUNCH_PERIOD / 2 + BUNCH_PERIOD / 2);
      deposit_counter = counter;
      deposit_value   = 16'(value);
      if (deposit_counter < 0) error($sformatf("chip %0d: a deposit into an unknown counter", chip));
      else begin
        $display("%0t bunch %0d: chip %0d %s set to %0d", $realtime, bunch, chip, SIG_COUNTER_NAMES[counter], value);
        ->deposit_go;
      end
    endtask

`ifndef GR_GATES
    for (genvar field = 0; field < REG_FIELDS; field++) begin : g_field_upset
      for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
        always @(upset_go) begin
          if (upset_index == field && upset_copies[copy]) begin
            logic [255:0] value;
            value = 256'(u_dut.u_core.u_cfg.u_regs.g_field[field].u_field.g_copy[copy].u_copy.copy_r);
            value[upset_bit] = !value[upset_bit];
            u_dut.u_core.u_cfg.u_regs.g_field[field].u_field.g_copy[copy].u_copy.copy_r = value;
          end
        end
      end
    end

    for (genvar copy = 0; copy < COPIES; copy++) begin : g_shadow_upset
      always @(upset_go) begin
        if (upset_index >= REG_FIELDS && upset_copies[copy]) begin
          logic [255:0] value;
          case (upset_index)
            GAIN_TARGET: value = 256'(u_dut.u_core.u_cfg.u_regs.u_gain_field.g_copy[copy].u_copy.copy_r);
            BX_SHADOW: value = 256'(u_dut.u_core.u_cfg.u_regs.u_bx_shadow.g_copy[copy].u_copy.copy_r);
            CORE_SHADOW: value = 256'(u_dut.u_core.u_cfg.u_regs.u_core_shadow.g_copy[copy].u_copy.copy_r);
            default: value = 256'(u_dut.u_core.u_cfg.u_regs.u_ctrl_applied.g_copy[copy].u_copy.copy_r);
          endcase
          value[upset_bit] = !value[upset_bit];
          case (upset_index)
            GAIN_TARGET: u_dut.u_core.u_cfg.u_regs.u_gain_field.g_copy[copy].u_copy.copy_r = value;
            BX_SHADOW: u_dut.u_core.u_cfg.u_regs.u_bx_shadow.g_copy[copy].u_copy.copy_r = value;
            CORE_SHADOW: u_dut.u_core.u_cfg.u_regs.u_core_shadow.g_copy[copy].u_copy.copy_r = value;
            default: u_dut.u_core.u_cfg.u_regs.u_ctrl_applied.g_copy[copy].u_copy.copy_r = value;
          endcase
        end
      end
    end

    for (genvar counter = 0; counter < SIG_COUNTERS; counter++) begin : g_deposit
      always @(deposit_go) begin
        if (deposit_counter == counter) begin
          u_dut.u_core.u_cfg.u_counters.g_counter[SIG_COUNTER_FIRST+counter].value_r = deposit_value;
        end
      end
    end

    always @(pedestal_go) begin
      logic [63:0] value;
      value = u_dut.u_core.u_ped.u_table_ram.g_flops.mem[pedestal_index];
      value[pedestal_bit] = !value[pedestal_bit];
      u_dut.u_core.u_ped.u_table_ram.g_flops.mem[pedestal_index] = value;
    end

    always @(walk_go) begin
      logic [31:0] value;
      value = u_dut.u_core.u_cfg.u_sig.state_r;
      value[walk_bit] = !value[walk_bit];
      u_dut.u_core.u_cfg.u_sig.state_r = value;
    end

    // Flip a signature bit of the next message that the table crossing takes, once it holds it
    always @(message_go) begin
      logic [$bits(u_dut.u_core.u_xdom.tab_data_r)-1:0] value;
      @(u_dut.u_core.u_xdom.tab_req_r);
      #10ps;
      value = u_dut.u_core.u_xdom.tab_data_r;
      value[message_bit] = !value[message_bit];
      u_dut.u_core.u_xdom.tab_data_r = value;
      $display("%0t bunch %0d: chip %0d table message bit %0d flipped in the crossing", $realtime, bunch, chip,
               message_bit);
    end
`else
    // Refuse the upsets, flips and deposits, because a netlist has none of their flops
    always @(upset_go or pedestal_go or walk_go or message_go or deposit_go)
      error($sformatf("chip %0d: an upset, flip or deposit needs the RTL hierarchy and cannot run on a netlist",
                      chip));
`endif

    always @(posedge restart_chips) u_amem.restart();

    // Power enables, saturation and busy against the model
    always @(negedge clk_bx) begin
      if (rst_n && checks_on && pins_on && bunch >= 0) begin
        logic [PIN_COUNT-1:0] levels;
        levels = {busy[chip], chip_sat[chip], pwr_link[chip], pwr_adc, pwr_analog};
        for (int pin = 0; pin < PIN_COUNT; pin++) check_pin(chip, pin, levels[pin]);
      end
    end

    // A selected column lies within the memory and only during acquisition
    a_col_sel_known :
    assert property (@(negedge clk_bx) disable iff (!rst_n || !checks_on) !$isunknown(
        {col_sel_en, col_erase, chip_sat[chip], end_readout[chip], dout_oe[chip], sda_oe[chip]}
    ) && (!col_sel_en || start_acq || $past(
        start_acq, 3
    )))
    else error($sformatf("chip %0d: unknown output or a column selected outside acquisition", chip));

    // The line driver is powered while the chip drives the line
    a_link_powered :
    assert property (@(negedge clk_bx) disable iff (!rst_n || !checks_on) dout_oe[chip] |-> pwr_link[chip])
    else error($sformatf("chip %0d drives the line with o_pwr_link low", chip));

    // Saturation and ADC power both end with CONVERSION
    a_sat_with_adc :
    assert property (@(negedge clk_bx) disable iff (!rst_n || !checks_on) $fell(chip_sat[chip]) |-> ##[0:1] !pwr_adc)
    else error($sformatf("chip %0d: o_chip_sat fell while o_pwr_adc stayed high", chip));

    a_adc_with_sat :
    assert property (@(negedge clk_bx) disable iff (!rst_n || !checks_on) $fell(pwr_adc) |-> ##[0:1] !chip_sat[chip])
    else error($sformatf("chip %0d: o_pwr_adc fell while o_chip_sat stayed high", chip));

    // The dual pin changes only with the rise of the ramp reset. The previous
    // values are kept per chip, because Verilator shares the sampled past of
    // $changed and $rose between the instances of this loop.
    logic rd_dual_past;
    logic ramp_reset_past;

    always @(posedge clk_core) begin
      rd_dual_past <= rd_dual;
      ramp_reset_past <= ramp_reset;
    end

    a_dual_with_reset :
    assert property (@(posedge clk_core) disable iff (!rst_n || !checks_on)
      (rd_dual !== rd_dual_past) |-> (ramp_reset && !ramp_reset_past))
    else error($sformatf("chip %0d: o_rd_dual changed without a rise of o_ramp_reset", chip));

    // End-readout follows the release of the line
    a_end_after_line :
    assert property (@(negedge clk_bx) disable iff (!rst_n || !checks_on) end_readout[chip] |-> !dout_oe[chip] && $past(
        !dout_oe[chip]
    ))
    else error($sformatf("chip %0d pulsed end-readout while driving the line", chip));
  end

  // Bus-functional models shared by the chips

  tb_i2c_master #(
      .CHANNELS(CHANNELS),
      .COLUMNS (COLUMNS),
      .BIT_NS  (10000)
  ) u_i2c (
      .i_clk_bx(clk_bx),
      .i_bunch (bunch),
      .i_sda_oe(sda_oe != '0),
      .o_scl   (scl),
      .o_sda   (sda),
      .o_errors(i2c_errors)
  );

  tb_daq u_daq (
      .i_clk_bx       (clk_bx),
      .i_clk_core     (clk_core),
      .i_rst_n        (rst_n),
      .i_checks_on    (checks_on),
      .i_bunch        (bunch),
      .i_dout         (dout),
      .i_dout_oe      (dout_oe),
      .i_start_readout(start_readout),
      .i_end_readout  (end_readout),
      .i_chip_sat     (chip_sat),
      .o_start_acq    (start_acq),
      .o_start_conv_n (start_conv_n),
      .o_start_readout(daq_token),
      .o_errors       (daq_errors)
  );

  function automatic void error(string text);
    errors++;
    $display("ERROR %0t bunch %0d: %s", $realtime, bunch, text);
  endfunction

  function automatic int total_errors();
    int total = errors + daq_errors + i2c_errors;
    foreach (chip_errors[chip]) total += chip_errors[chip];
    return total;
  endfunction

  // Read pins.txt: chip, pin name, bunch and level (0, 1 or x) per line
  function automatic int load_pins(string path);
    int file;
    string line;
    int chip;
    string name;
    string level;
    pin_level_t entry;
    int count = 0;
    file = $fopen(path, "r");
    if (file == 0) return -1;
    while ($fgets(
        line, file
    ) != 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%d %s %d %s", chip, name, entry.bunch, level) != 4) continue;
      entry.level = level == "x" ? LEVEL_UNKNOWN : level.atoi();
      foreach (PIN_NAMES[pin]) begin
        if (PIN_NAMES[pin] == name) begin
          pin_levels[chip*PIN_COUNT+pin].push_back(entry);
          count++;
        end
      end
    end
    $fclose(file);
    return count;
  endfunction

  // Read ranges.txt: chip, read start, byte address, low and span of a pass count per line
  function automatic int load_ranges(string path);
    int file;
    string line;
    count_range_t entry;
    file = $fopen(path, "r");
    if (file == 0) return -1;
    count_ranges.delete();
    while ($fgets(
        line, file
    ) != 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%d %d %h %d %d", entry.chip, entry.start, entry.address, entry.low, entry.span) == 5)
        count_ranges.push_back(entry);
    end
    $fclose(file);
    return count_ranges.size();
  endfunction

  // Check each pass count of a finished read against its range, modulo 256
  always @(u_i2c.reads_done) begin
    foreach (count_ranges[item]) begin
      count_range_t entry;
      int offset;
      logic [7:0] seen;
      entry  = count_ranges[item];
      offset = int'(entry.address - u_i2c.last_read_address);
      if (entry.start != u_i2c.last_read_start || offset < 0 || offset >= u_i2c.last_read_count) continue;
      seen = u_i2c.last_read_value[8*offset+:8];
      count_checks++;
      count_range_seen[$sformatf("%0d %0d", entry.start, entry.address)] = 1'b1;
      if (8'(seen - entry.low) > entry.span)
        error($sformatf(
              "chip %0d: register %02x of the read at bunch %0d reads %0d, the model expects %0d to %0d",
              entry.chip,
              entry.address,
              entry.start,
              seen,
              entry.low % 256,
              (entry.low + entry.span) % 256
              ));
      else
        $display(
            "%0t bunch %0d: chip %0d register %02x reads %0d, within %0d to %0d",
            $realtime,
            bunch,
            entry.chip,
            entry.address,
            seen,
            entry.low % 256,
            (entry.low + entry.span) % 256
        );
    end
  end

  // Compare an output with the level the model gives for the current bunch, once the slack has passed
  function automatic void check_pin(int chip, int pin, logic seen);
    int index = chip * PIN_COUNT + pin;
    pin_level_t entry;
    bit found = 1'b0;
    for (int item = 0; item < pin_levels[index].size(); item++) begin
      if (pin_levels[index][item].bunch > bunch) break;
      entry = pin_levels[index][item];
      found = 1'b1;
    end
    if (!found || entry.level == LEVEL_UNKNOWN || bunch < entry.bunch + PIN_SLACK) return;
    pin_checks++;
    if (seen === 1'(entry.level)) return;
    pin_mismatches[index]++;
    if (pin_mismatches[index] <= 3)
      error($sformatf(
            "chip %0d: o_%s is %b, the model expects %0d from bunch %0d",
            chip,
            PIN_NAMES[pin],
            seen,
            entry.level,
            entry.bunch + PIN_SLACK
            ));
  endfunction

  // Stimulus reader

  function automatic void next_line();
    have_line = 1'b0;
    while ($fgets(
        line, stimulus_file
    ) != 0) begin
      line_number++;
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      if ($sscanf(line, "%d %s", line_bunch, line_key) != 2) begin
        error($sformatf("%s:%0d: cannot read '%s'", stimulus_path, line_number, tb_cont_pkg::chomp(line)));
        continue;
      end
      have_line = 1'b1;
      return;
    end
  endfunction

  function automatic void open_stimulus();
    if (stimulus_file != 0) $fclose(stimulus_file);
    stimulus_file = $fopen(stimulus_path, "r");
    line_number = 0;
    end_seen = 1'b0;
    wait_for = "";
    if (stimulus_file == 0) begin
      error($sformatf("cannot open %s", stimulus_path));
      return;
    end
    next_line();
  endfunction

  // Apply every line of one bunch, half a bunch before it starts; a wait line ends the bunch
  function automatic void dispatch(int target);
    while (have_line && line_bunch <= target && !end_seen && wait_for == "") begin
      int chip;
      int level;
      int count;
      int span;
      logic [7:0] address;
      logic [127:0] value;
      string text;
      if (line_bunch < target)
        error($sformatf("%s:%0d: bunch %0d out of order", stimulus_path, line_number, line_bunch));
      case (line_key)
        "build": begin
          void'($sscanf(line, "%d %s %s", line_bunch, line_key, text));
          if (text != "train")
            error($sformatf("%s:%0d: build %s is not the train build", stimulus_path, line_number, text));
        end
        "mode", "chips": ;
        "chipid": begin
          void'($sscanf(line, "%d %s %d %h", line_bunch, line_key, chip, address));
          chip_id[chip] = address;
          i2c_address[chip] = {3'b101, address[3:0]};
        end
        "acq": begin
          void'($sscanf(line, "%d %s %d", line_bunch, line_key, level));
          u_daq.set_acq(level[0]);
        end
        "conv": begin
          void'($sscanf(line, "%d %s %d", line_bunch, line_key, level));
          u_daq.set_conv(level[0]);
        end
        "fcmd": void'($sscanf(line, "%d %s %h", line_bunch, line_key, fcmd));
        "token": u_daq.token();
        "wait": begin
          void'($sscanf(line, "%d %s %s %d", line_bunch, line_key, wait_for, wait_chip));
          wait_readouts = u_daq.readouts;
        end
        "disc", "gain", "veto", "amdef", "amem", "amdualdef", "amdual", "upset", "pedflip", "walkflip", "msgflip",
            "setcount": begin
          void'($sscanf(line, "%d %s %d", line_bunch, line_key, chip));
          chip_lines[chip].push_back(line);
        end
        "wr": begin
          void'($sscanf(line, "%d %s %d %h %d %h %d", line_bunch, line_key, chip, address, count, value, span));
          u_i2c.write(target, line_number, address, count, value, span, int'(i2c_address[chip]), chip);
        end
        "rd": begin
          void'($sscanf(line, "%d %s %d %h %d %d", line_bunch, line_key, chip, address, count, span));
          u_i2c.read(target, line_number, address, count, span, int'(i2c_address[chip]), chip);
        end
        "end": begin
          void'($sscanf(line, "%d %s %d", line_bunch, line_key, drain));
          end_seen  = 1'b1;
          end_bunch = target;
        end
        default: error($sformatf("%s:%0d: unknown keyword '%s'", stimulus_path, line_number, line_key));
      endcase
      if (!end_seen) next_line();
    end
    ->lines_ready;
  endfunction

  // The stimulus holds its bunch count while it waits for the chips
  function automatic bit waiting();
    case (wait_for)
      "": return 1'b0;
      "conv": return !u_daq.converted();
      "readout": return u_daq.readouts == wait_readouts;
      "token": return !u_daq.holds_token(wait_chip);
      default: begin
        error($sformatf("unknown wait '%s'", wait_for));
        return 1'b0;
      end
    endcase
  endfunction

  // Reset in mid-train

  task automatic reset_in_traffic();
    logic [COLUMNS-1:0] erased[CHIPS];
    $display("%0t bunch %0d: i_rst_n pulled low in mid-train after %0d records", $realtime, bunch, u_daq.records);
    u_i2c.flush();
    u_i2c.restart();
    pins_on = 1'b0;
    #($urandom_range(1000, 90000) * 1ps);
    rst_n = 1'b0;
    erased[0] = g_chip[0].u_amem.take_erased();
    erased[1] = g_chip[1].u_amem.take_erased();
    erased[2] = g_chip[2].u_amem.take_erased();
    erased[3] = g_chip[3].u_amem.take_erased();
    repeat (RESET_BUNCHES) @(posedge clk_bx);
    erased[0] = g_chip[0].u_amem.take_erased();
    erased[1] = g_chip[1].u_amem.take_erased();
    erased[2] = g_chip[2].u_amem.take_erased();
    erased[3] = g_chip[3].u_amem.take_erased();
    foreach (erased[chip])
      if (erased[chip] != '1) error($sformatf("chip %0d: columns %04x not erased during i_rst_n", chip, ~erased[chip]));
    if (dout_oe != '0 || end_readout != '0) error("a chip drives the line or end-readout during i_rst_n");
    restart_chips = 1'b1;
    u_daq.restart();
    u_daq.set_acq(1'b0);
    u_daq.set_conv(1'b1);
    #($urandom_range(1000, 90000) * 1ps);
    restart_chips = 1'b0;
    rst_n = 1'b1;
    repeat (20) @(posedge clk_bx);
    $display("%0t: stimulus replayed from bunch 0", $realtime);
    open_stimulus();
    bunch   = -1;
    pins_on = 1'b1;
  endtask

  // Main sequence

  initial begin
    string model_root;
    int count;
    model_root = "build/test/train_top/model";
    $timeformat(-9, 1, " ns", 0);
    if (!$value$plusargs("case=%s", case_name)) begin
      $display("FAIL: tb_train_top needs +case=NAME");
      $fatal(1, "no case");
    end
    stimulus_path = {"dv/tests/cases/", case_name, ".stim"};
    void'($value$plusargs("stim=%s", stimulus_path));
    if ($value$plusargs("unit_work=%s", model_root)) model_root = {model_root, "/model"};
    void'($value$plusargs("model_dir=%s", model_root));
    model_path = {model_root, "/", case_name};
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("watchdog=%d", watchdog_bunches));
    void'($value$plusargs("readout_limit=%d", u_daq.readout_limit));
    void'($value$plusargs("conv_limit=%d", u_daq.conv_limit));
    void'($value$plusargs("wait_limit=%d", wait_limit));

    // Model outputs
    expected_records = u_daq.load({model_path, "/records.txt"});
    count = u_i2c.load({model_path, "/reads.txt"}, stimulus_path, 1'b1);
    if (expected_records < 0 || count < 0 || load_ranges(
            {model_path, "/ranges.txt"}
        ) < 0 || load_pins(
            {model_path, "/pins.txt"}
        ) <= 0 || g_chip[0].u_cmp.load(
            {model_path, "/columns_0.txt"}, 1'b1
        ) < 0 || g_chip[1].u_cmp.load(
            {model_path, "/columns_1.txt"}, 1'b1
        ) < 0 || g_chip[2].u_cmp.load(
            {model_path, "/columns_2.txt"}, 1'b1
        ) < 0 || g_chip[3].u_cmp.load(
            {model_path, "/columns_3.txt"}, 1'b1
        ) < 0) begin
      $display("FAIL: train_top %s: cannot read the model outputs in %s", case_name, model_path);
      $fatal(1, "no model outputs");
    end
    $display("tb_train_top: case %s, stimulus %s, model %s", case_name, stimulus_path, model_path);
    $display("tb_train_top: %0d records, %0d reads and %0d pass counts expected, core period %.4f ns",
             expected_records, count, count_ranges.size(), core_period);

    // Hold the chips' assertions off until their reset has reached every flop
    if ($test$plusargs("assert_after_reset"))
      $assertoff(0, g_chip[0].u_dut, g_chip[1].u_dut, g_chip[2].u_dut, g_chip[3].u_dut);
    open_stimulus();
    repeat (RESET_BUNCHES) @(posedge clk_bx);
    void'(g_chip[0].u_amem.take_erased());
    if ($test$plusargs("assert_after_reset")) begin
      $asserton(0, g_chip[0].u_dut, g_chip[1].u_dut, g_chip[2].u_dut, g_chip[3].u_dut);
      $display("tb_train_top: design assertions on after %0d bunch edges in reset", RESET_BUNCHES);
    end
    #($urandom_range(1000, 90000) * 1ps);
    rst_n = 1'b1;
    bunch = -1;
    checks_on = 1'b1;
    $display("%0t: i_rst_n released", $realtime);

    forever begin
      @(negedge clk_bx);
      if (reset_at >= 0 && bunch == reset_at) begin
        reset_at = -1;
        reset_in_traffic();
        continue;
      end
      if (wait_for != "" && !waiting()) wait_for = "";
      if (wait_for != "" && ++wait_clocks > wait_limit) begin
        error($sformatf("no end of the wait for %s %0d after %0d bunch clocks", wait_for, wait_chip, wait_limit));
        break;
      end
      if (wait_for == "") wait_clocks = 0;
      else if (wait_clocks % PROGRESS_BUNCHES == 0)
        $display(
            "%0t bunch %0d: waiting for %s for %0d bunch clocks, %0d records received",
            $realtime,
            bunch,
            wait_for,
            wait_clocks,
            u_daq.records
        );
      if (wait_for == "" && !end_seen) dispatch(bunch + 1);
      if (bunch > 0 && bunch % PROGRESS_BUNCHES == 0 && wait_for == "")
        $display("%0t bunch %0d: %0d records received, %0d readouts", $realtime, bunch, u_daq.records, u_daq.readouts);
      if (end_seen && bunch > end_bunch && (u_daq.records >= expected_records || bunch > end_bunch + drain)) break;
      @(posedge clk_bx);
      if (wait_for == "") bunch++;
    end
    repeat (TAIL_BUNCHES) @(posedge clk_bx);
    finish_run();
  end

  // Final checks and the result line
  function automatic void finish_run();
    if (!u_i2c.idle()) error("I2C transfers still queued at the end");
    if (u_i2c.reads_checked != u_i2c.expected_reads.size())
      error($sformatf("%0d of %0d reads checked", u_i2c.reads_checked, u_i2c.expected_reads.size()));
    if (u_daq.records != expected_records)
      error($sformatf("%0d records received, the model expects %0d", u_daq.records, expected_records));
    if (count_range_seen.size() != count_ranges.size())
      error($sformatf("%0d of %0d pass counts checked", count_range_seen.size(), count_ranges.size()));
    if (dout_oe != '0) error("a chip still drives the line at the end");
    $display("tb_train_top: %0d records, %0d map words (%0d cut), %0d readouts, %0d I2C writes, %0d reads",
             u_daq.records, u_daq.map_words, u_daq.cut_records, u_daq.readouts, u_i2c.writes_done, u_i2c.reads_done);
    if (count_checks > 0) $display("tb_train_top: %0d pass counts checked against their ranges", count_checks);
    $display("tb_train_top: %0d output levels checked against the model, %0d differ", pin_checks, pin_mismatches.sum());
    if (u_daq.longest_conversion > 0)
      $display(
          "tb_train_top: longest conversion %0d core cycles from the fall of start-conversion%s",
          u_daq.longest_conversion,
          u_daq.conv_limit > 0 ? $sformatf(
              " (limit %0d)", u_daq.conv_limit
          ) : ""
      );
    if (u_daq.longest_readout > 0)
      $display(
          "tb_train_top: longest readout %0d bunch clocks from the token to end-readout, chip %0d%s",
          u_daq.longest_readout,
          u_daq.longest_chip,
          u_daq.readout_limit > 0 ? $sformatf(
              " (limit %0d)", u_daq.readout_limit
          ) : ""
      );
    if (total_errors() == 0) begin
      $display("PASS: train_top %s", case_name);
      $finish;
      return;
    end
    $display("FAIL: train_top %s (%0d errors)", case_name, total_errors());
    $fatal(1, "train_top failed");
  endfunction

  // Stop a run that does not end
  always @(posedge clk_bx) begin
    bunches_run++;
    if (watchdog_bunches > 0 && bunches_run > longint'(watchdog_bunches)) begin
      error($sformatf(
            "watchdog: no end after %0d bunch clocks (%0d of %0d records)",
            watchdog_bunches,
            u_daq.records,
            expected_records
            ));
      finish_run();
    end
  end

endmodule
