// DAQ of the train chain

module tb_daq
  import tb_train_pkg::*;
(
    input  logic             i_clk_bx,
    input  logic             i_clk_core,
    input  logic             i_rst_n,
    input  logic             i_checks_on,
    input  int               i_bunch,
    input  logic [CHIPS-1:0] i_dout,
    input  logic [CHIPS-1:0] i_dout_oe,
    input  logic [CHIPS-1:0] i_start_readout,
    input  logic [CHIPS-1:0] i_end_readout,
    input  logic [CHIPS-1:0] i_chip_sat,
    output logic             o_start_acq,
    output logic             o_start_conv_n,
    output logic             o_start_readout,
    output int               o_errors
);

  // Expected records in line order, and the records received
  record_t expected[$];
  int next_record = 0;
  int records = 0;
  int readouts = 0;
  int map_words = 0;
  int cut_records = 0;

  // Bits of the record on the line, and the length of each chip's last record
  logic bits[$];
  int driver = -1;
  int record_bits[CHIPS];

  // Measurements
  int readout_limit = 0;
  longint conv_limit = 0;
  int longest_readout = 0;
  int longest_chip = -1;
  longint conv_start_cycle = -1;
  longint core_cycle = 0;
  longint longest_conversion = 0;
  logic [CHIPS-1:0] sat_seen = '0;
  logic [CHIPS-1:0] sat_last = '0;
  int token_hold = 0;

  initial begin
    o_start_acq = 1'b0;
    o_start_conv_n = 1'b1;
    o_start_readout = 1'b0;
    o_errors = 0;
  end

  function automatic void error(string text);
    o_errors++;
    $display("ERROR %0t bunch %0d: DAQ %s", $realtime, i_bunch, text);
  endfunction

  // Read records.txt: a record line, then one map word per line
  function automatic int load(string path);
    int file;
    string line;
    string key;
    record_t record;
    logic [15:0] word;
    bit open = 1'b0;
    expected.delete();
    file = $fopen(path, "r");
    if (file == 0) return -1;
    while ($fgets(
        line, file
    ) != 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if (line.substr(0, 5) == "record") begin
        if (open) expected.push_back(record);
        record.map.delete();
        void'($sscanf(
            line,
            "%s %d %d %d %d %d %h %h",
            key,
            record.chip,
            record.words,
            record.cut_low,
            record.cut_high,
            record.resolution,
            record.header,
            record.eoe
        ));
        open = 1'b1;
      end else if ($sscanf(line, "%h", word) == 1) begin
        record.map.push_back(word);
      end
    end
    if (open) expected.push_back(record);
    $fclose(file);
    return expected.size();
  endfunction

  // Forget the line and start over after an external reset
  function automatic void restart();
    next_record = 0;
    records = 0;
    readouts = 0;
    bits.delete();
    driver = -1;
    conv_start_cycle = -1;
    sat_seen = '0;
  endfunction

  // Handshake levels, driven half a bunch ahead of the edge that samples them

  function automatic void set_acq(logic level);
    o_start_acq = level;
  endfunction

  function automatic void set_conv(logic level);
    o_start_conv_n = level;
    if (!level) begin
      conv_start_cycle = core_cycle;
      sat_seen = '0;
    end
  endfunction

  function automatic void token();
    o_start_readout = 1'b1;
    token_hold = TOKEN_BUNCHES;
  endfunction

  function automatic bit converted();
    return i_chip_sat == '0;
  endfunction

  function automatic bit holds_token(int chip);
    return i_dout_oe[chip] === 1'b1;
  endfunction

  // Name the end-of-event fields that differ
  function automatic string eoe_fields(logic [31:0] seen, logic [31:0] model);
    string text = "";
    for (int field = 0; field < EOE_FIELDS; field++) begin
      int high = EOE_FIELD_HIGH[field];
      int low = EOE_FIELD_LOW[field];
      logic [31:0] mask = ((32'd1 << (high - low + 1)) - 1) << low;
      if (((seen ^ model) & mask) !== '0)
        text = {text, text == "" ? "" : ", ", $sformatf("%s %0h, expected %0h", EOE_FIELD_NAMES[field],
                                                        (seen & mask) >> low, (model & mask) >> low)};
    end
    return text;
  endfunction

  // Compare one received record with the next expected one
  function automatic void check_record(int chip);
    record_t record;
    int length = bits.size();
    int words = (length - HEADER_BITS - EOE_BITS) / WORD_BITS;
    logic [15:0] header = '0;
    logic [31:0] eoe = '0;
    int wrong = 0;
    int errors_before = o_errors;
    records++;
    record_bits[chip] = length;
    if (length < HEADER_BITS + EOE_BITS || (length - HEADER_BITS - EOE_BITS) % WORD_BITS != 0) begin
      error($sformatf("chip %0d sent %0d bits, not a header, whole words and an end-of-event word", chip, length));
      return;
    end
    for (int index = 0; index < HEADER_BITS; index++) header = {header[14:0], bits[index]};
    for (int index = length - EOE_BITS; index < length; index++) eoe = {eoe[30:0], bits[index]};
    if (next_record >= expected.size()) begin
      error($sformatf(
            "chip %0d sent record %0d (header %04x, end %08x), the model expects %0d",
            chip,
            records,
            header,
            eoe,
            expected.size()
            ));
      return;
    end
    record = expected[next_record++];
    if (record.chip != chip)
      error($sformatf("record %0d came from chip %0d, expected chip %0d", records, chip, record.chip));
    if (header !== record.header)
      error($sformatf("chip %0d record %0d: header %04x, expected %04x", chip, records, header, record.header));
    if (eoe !== record.eoe)
      error($sformatf("chip %0d record %0d: end-of-event word %08x, expected %08x (%s)", chip, records, eoe,
                      record.eoe, eoe_fields(eoe, record.eoe)));
    if (words < record.cut_low || words > record.cut_high)
      error($sformatf(
            "chip %0d record %0d: %0d map words, expected %0d to %0d of %0d",
            chip,
            records,
            words,
            record.cut_low,
            record.cut_high,
            record.words
            ));
    if (record.cut_low != record.words) cut_records++;
    for (int index = 0; index < words && index < record.map.size(); index++) begin
      logic [15:0] word = '0;
      logic [15:0] model = record.map[index];
      int columns = int'(record.header[12:8]);
      int step = 1 << (CODE_BITS - record.resolution);
      int difference;
      for (int position = 0; position < WORD_BITS; position++)
      word = {word[14:0], bits[HEADER_BITS+WORD_BITS*index+position]};
      map_words++;
      if (index < columns) begin
        if (word !== model) begin
          wrong++;
          if (wrong <= 8)
            error($sformatf(
                  "chip %0d record %0d: BCID word %0d is %04x, expected %04x", chip, records, index, word, model));
        end
        continue;
      end
      difference = int'(word[11:0]) - int'(model[11:0]);
      if (word[15:12] !== model[15:12] || difference > step || difference < -step || $isunknown(word)) begin
        wrong++;
        if (wrong <= 8)
          error($sformatf(
                "chip %0d record %0d: map word %0d (column %0d, %s word of channel %0d) is %04x, expected %04x",
                chip,
                records,
                index,
                (index - columns) / (2 * CHANNELS),
                (index - columns) % (2 * CHANNELS) < CHANNELS ? "time" : "charge",
                (index - columns) % CHANNELS,
                word,
                model
                ));
      end
    end
    if (wrong > 8) error($sformatf("chip %0d record %0d: %0d words differ in all", chip, records, wrong));
    if (o_errors == errors_before)
      $display(
          "%0t bunch %0d: chip %0d record %0d matches the model (%0d columns, %0d map words%s)",
          $realtime,
          i_bunch,
          chip,
          records,
          int'(header[12:8]),
          words,
          words < record.words ? ", cut" : ""
      );
  endfunction

  // Sample the line in the middle of each bunch
  always @(negedge i_clk_bx) begin
    int drivers;
    int chip;
    drivers = 0;
    chip = -1;
    if (!i_rst_n || !i_checks_on) begin
      bits.delete();
      driver = -1;
    end else begin
      for (int index = 0; index < CHIPS; index++) begin
        if (i_dout_oe[index] !== 1'b0) begin
          drivers++;
          chip = index;
        end
      end
      if (driver >= 0 && chip != driver) begin
        check_record(driver);
        bits.delete();
      end
      driver = drivers == 1 ? chip : -1;
      if (drivers == 1) bits.push_back(i_dout[chip]);
    end

    // Drop the token after a few bunch clocks
    if (token_hold > 0) begin
      token_hold--;
      if (token_hold == 0) o_start_readout = 1'b0;
    end
  end

  // Bunch clocks from each chip's token to its end-readout
  longint bunch_clocks = 0;
  longint token_clock[CHIPS];
  logic [CHIPS-1:0] token_last = '0;
  logic [CHIPS-1:0] holding = '0;

  always @(posedge i_clk_bx) begin
    bunch_clocks++;
    for (int chip = 0; chip < CHIPS; chip++) begin
      if (!i_rst_n || !i_checks_on) begin
        holding[chip] = 1'b0;
      end else if (i_start_readout[chip] === 1'b1 && token_last[chip] !== 1'b1 && !holding[chip]) begin
        token_clock[chip] = bunch_clocks;
        holding[chip] = 1'b1;
      end else if (i_end_readout[chip] === 1'b1 && holding[chip]) begin
        longint clocks;
        // The pulse is seen here one edge after the edge that drives it
        clocks = bunch_clocks - token_clock[chip] - 1;
        holding[chip] = 1'b0;
        $display("%0t: chip %0d read out in %0d bunch clocks from its token to end-readout", $realtime, chip, clocks);
        if (clocks != record_bits[chip] + 2)
          error($sformatf("chip %0d pulsed end-readout at edge %0d after its token, not at edge %0d for its %0d bits",
                          chip, clocks, record_bits[chip] + 2, record_bits[chip]));
        if (clocks > longest_readout) begin
          longest_readout = int'(clocks);
          longest_chip = chip;
        end
        if (readout_limit > 0 && clocks > readout_limit)
          error(
              $sformatf(
              "chip %0d took %0d bunch clocks from its token to end-readout, more than %0d", chip, clocks, readout_limit
              ));
        if (chip == CHIPS - 1) readouts++;
      end
      token_last[chip] = i_start_readout[chip];
    end
  end

  // Conversion time from the fall of start-conversion to the fall of each chip's saturation
  always @(posedge i_clk_core) begin
    core_cycle++;
    if (conv_start_cycle >= 0 && i_rst_n && i_checks_on) begin
      for (int chip = 0; chip < CHIPS; chip++) begin
        if (i_chip_sat[chip] === 1'b1) sat_seen[chip] = 1'b1;
        if (sat_seen[chip] && sat_last[chip] === 1'b1 && i_chip_sat[chip] === 1'b0) begin
          longint cycles;
          cycles = core_cycle - conv_start_cycle;
          $display(
              "%0t: chip %0d converted in %0d core cycles from the fall of start-conversion to the fall of o_chip_sat",
              $realtime, chip, cycles);
          if (cycles > longest_conversion) longest_conversion = cycles;
          if (conv_limit > 0 && cycles > conv_limit)
            error($sformatf("chip %0d took %0d core cycles to convert, more than %0d", chip, cycles, conv_limit));
          sat_seen[chip] = 1'b0;
        end
      end
    end
    sat_last = i_chip_sat;
  end

  // At most one chip drives the line in every bunch clock
  a_one_driver :
  assert property (@(negedge i_clk_bx) disable iff (!i_rst_n || !i_checks_on) $onehot0(i_dout_oe))
  else error($sformatf("chips %b drive the line together", i_dout_oe));

  // The line is driven to a known level
  a_line_known :
  assert property (@(negedge i_clk_bx) disable iff (!i_rst_n || !i_checks_on) !$isunknown(
      i_dout_oe
  ) && (i_dout_oe == '0 || !$isunknown(
      i_dout & i_dout_oe
  )))
  else error("unknown level on the chain line");

endmodule
