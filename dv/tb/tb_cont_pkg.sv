// Top-level testbench helpers

package tb_cont_pkg;

  localparam int CHANNELS = 64;
  localparam int COLUMNS = 32;
  localparam int CODE_BITS = 12;
  localparam realtime BUNCH_PERIOD = 25.0ns;
  localparam logic [31:0] IDLE_WORD = 32'hBCBC_BCBC;
  localparam logic [31:0] FILL_WORD = 32'hF1F1_F1F1;

  // Fraction of a core period from a core clock edge to each edge of a 'tot' pulse
  localparam real TOT_PHASE = 0.5;

  // Decoded fast command data
  localparam int CMD_IDLE = 0;
  localparam int CMD_BC0 = 1;
  localparam int CMD_ACCEPT = 2;
  localparam int CMD_ACCEPT_BC0 = 3;
  localparam int CMD_RESYNC = 5;
  localparam int CMD_ECR = 6;

  // Header 1 flag bits
  localparam int FLAG_DATA_LOST = 9;
  localparam int FLAG_OVERFLOW = 10;
  localparam int FLAG_SOFT_RESET = 15;
  localparam int FLAG_BCID_UNKNOWN = 18;
  localparam int FLAG_NO_STAMP = 19;

  // Interpolator time fields
  localparam int TIME_SRC_BIT = 27;
  localparam logic [11:0] NO_STAMP = 12'h800;
  localparam int STAMP_TOLERANCE = 1;
  localparam int BUNCH_UNITS = 308;
  localparam int FINE_REGS = 65;
  localparam int FINE_REF = 64;

  // Samples stored in one channel, each with its comparator delay: the high-gain charge, the time and the
  // low-gain charge, which an amem or amdef line (low_given clear) sets equal to the high-gain one
  typedef struct {
    real charge;
    real charge_delay;
    real time_value;
    real time_delay;
    real low_charge;
    real low_delay;
    bit  low_given;
  } cell_t;

  // Values of a channel that no stimulus line sets
  localparam cell_t EMPTY_CELL = '{
      charge: 0.0,
      charge_delay: 0.5,
      time_value: 0.0,
      time_delay: 0.5,
      low_charge: 0.0,
      low_delay: 0.5,
      low_given: 1'b1
  };

  // Give a single-sample cell its low-gain sample
  function automatic cell_t both_gains(cell_t values);
    cell_t samples = values;
    if (!samples.low_given) begin
      samples.low_charge = samples.charge;
      samples.low_delay  = samples.charge_delay;
      samples.low_given  = 1'b1;
    end
    return samples;
  endfunction

  // Advance a zlib CRC-32 over one word, most significant byte first
  function automatic logic [31:0] crc32_word(logic [31:0] crc, logic [31:0] word);
    logic [31:0] next = crc;
    for (int byte_index = 3; byte_index >= 0; byte_index--) begin
      next ^= 32'(word[8*byte_index+:8]);
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        next = next[0] ? (next >> 1) ^ 32'hEDB8_8320 : next >> 1;
      end
    end
    return next;
  endfunction

  // Decode a fast command, with status 0 clean, 1 corrected and 2 dropped
  function automatic void fcmd_decode(input logic [7:0] code, output int data, output int status);
    logic [7:0] bits = code;
    logic [2:0] syndrome;
    syndrome[0] = bits[0] ^ bits[2] ^ bits[4] ^ bits[6];
    syndrome[1] = bits[1] ^ bits[2] ^ bits[5] ^ bits[6];
    syndrome[2] = bits[3] ^ bits[4] ^ bits[5] ^ bits[6];
    status = 0;
    if (^bits) begin
      status = 1;
      if (syndrome == 0) bits[7] = ~bits[7];
      else bits[syndrome-1] = ~bits[syndrome-1];
    end else if (syndrome != 0) begin
      status = 2;
      data = CMD_IDLE;
      return;
    end
    data = {28'd0, bits[6], bits[5], bits[4], bits[2]};
  endfunction

  // Value of one hexadecimal digit, or -1
  function automatic int hex_digit(byte character);
    if (character >= "0" && character <= "9") return int'(character) - int'("0");
    if (character >= "a" && character <= "f") return int'(character) - int'("a") + 10;
    if (character >= "A" && character <= "F") return int'(character) - int'("A") + 10;
    return -1;
  endfunction

  // Bytes of a hexadecimal string whose byte i sits in bits 8i+7:8i
  function automatic void hex_bytes(input string text, input int count, output byte unsigned bytes[]);
    bytes = new[count];
    foreach (bytes[index]) bytes[index] = 0;
    for (int position = 0; position < text.len(); position++) begin
      int nibble = (text.len() - 1 - position);
      int digit = hex_digit(text[position]);
      if (digit < 0 || nibble / 2 >= count) continue;
      bytes[nibble/2] |= byte'(digit << (4 * (nibble % 2)));
    end
  endfunction

  // Hexadecimal text of a byte array, highest byte first
  function automatic string bytes_hex(byte unsigned bytes[]);
    string text = "";
    for (int index = bytes.size() - 1; index >= 0; index--) text = {text, $sformatf("%02x", bytes[index])};
    return text;
  endfunction

  // Four fields that make every conversion of a fine.txt line succeed
  localparam string FIELD_PADDING = " 0 0 0 0";

  // Time fields and header words of fine.txt besides the model's own, and the counter bounds at each read
  logic [11:0] fine_fields[longint][$];
  logic [31:0] fine_headers[int][$];
  int fine_counter_start[$];
  int fine_counter_address[$];
  int fine_counter_low[$];
  int fine_counter_high[$];
  bit fine_counter_checked[$];

  // Stamps compared, for the cover points
  int fine_stamps_exact = 0;
  int fine_stamps_near = 0;
  int fine_stamps_before = 0;
  int fine_stamps_beyond = 0;
  int fine_open_fields = 0;
  int fine_source_rises = 0;
  int fine_source_falls = 0;
  int fine_last_frame = -1;
  logic fine_last_source = 1'b0;

  function automatic longint fine_key(int frame, int word);
    return longint'(frame) * 1024 + longint'(word);
  endfunction

  // Read fine.txt of one case; every line must parse
  function automatic int fine_load(string directory);
    int file = $fopen({directory, "/fine.txt"}, "r");
    string line;
    string key;
    int frame;
    int word;
    int count;
    int found;
    logic [31:0] values[4];
    int number = 0;
    if (file == 0) return -1;
    while ($fgets(line, file) != 0) begin
      number++;
      if ($sscanf(line, "%s", key) != 1 || key[0] == "#" || key == "clocks") continue;
      if (key == "time" || key == "header") begin
        // Pad the line, because $sscanf may answer end of input for the conversions left over
        word = -1;
        if (key == "time")
          found = $sscanf({chomp(line), FIELD_PADDING}, "%s %d %d %d %h %h %h %h", key, frame, word, count, values[0],
                          values[1], values[2], values[3]) - 4;
        else
          found = $sscanf({chomp(line), FIELD_PADDING}, "%s %d %d %h %h %h %h", key, frame, count, values[0], values[1],
                          values[2], values[3]) - 3;
        if (found != 4 || count < 2 || count > 4) return -number - 1;
        for (int index = 0; index < count; index++) begin
          if (key == "time") fine_fields[fine_key(frame, word)].push_back(values[index][11:0]);
          else fine_headers[frame].push_back(values[index]);
        end
      end else if (key == "counter") begin
        int low;
        int high;
        if ($sscanf(line, "%s %d %h %d %d", key, frame, word, low, high) != 5) return -number - 1;
        fine_counter_start.push_back(frame);
        fine_counter_address.push_back(word);
        fine_counter_low.push_back(low);
        fine_counter_high.push_back(high);
        fine_counter_checked.push_back(1'b0);
      end else begin
        return -number - 1;
      end
    end
    $fclose(file);
    return fine_fields.size();
  endfunction

  // A received time field against one accepted field: a stamp within one unit, 0x800 exactly
  function automatic bit stamp_matches(logic [11:0] want, logic [11:0] seen);
    int difference = int'(signed'(seen)) - int'(signed'(want));
    if (want == NO_STAMP || seen == NO_STAMP) return seen == want;
    return difference <= STAMP_TOLERANCE && difference >= -STAMP_TOLERANCE;
  endfunction

  // Time field of a channel word: a Wilkinson code within the tolerance, or one of the accepted stamp fields
  function automatic bit time_field_ok(int frame, int word, logic [31:0] header0, logic [11:0] want,
                                       logic [11:0] seen, int tolerance);
    logic [11:0] accepted[$];
    int difference = int'(seen) - int'(want);
    if (frame > fine_last_frame) begin
      if (fine_last_frame >= 0 && header0[TIME_SRC_BIT] && !fine_last_source) fine_source_rises++;
      if (fine_last_frame >= 0 && !header0[TIME_SRC_BIT] && fine_last_source) fine_source_falls++;
      fine_last_frame = frame;
      fine_last_source = header0[TIME_SRC_BIT];
    end
    if (!header0[TIME_SRC_BIT]) return difference <= tolerance && difference >= -tolerance;
    accepted.push_back(want);
    if (fine_fields.exists(fine_key(frame, word))) begin
      accepted = fine_fields[fine_key(frame, word)];
      fine_open_fields++;
    end
    foreach (accepted[index]) begin
      if (!stamp_matches(accepted[index], seen)) continue;
      if (seen != NO_STAMP) begin
        if (seen == accepted[index]) fine_stamps_exact++;
        else fine_stamps_near++;
        if (signed'(seen) < 0) fine_stamps_before++;
        if (signed'(seen) >= BUNCH_UNITS) fine_stamps_beyond++;
      end
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Header 1 under a mask: the model's word or one of the words fine.txt accepts
  function automatic bit header_ok(int frame, logic [31:0] want, logic [31:0] seen, logic [31:0] mask);
    logic [31:0] accepted[$];
    if (((seen ^ want) & mask) === '0) return 1'b1;
    if (!fine_headers.exists(frame)) return 1'b0;
    accepted = fine_headers[frame];
    foreach (accepted[index]) if (((seen ^ accepted[index]) & mask) === '0) return 1'b1;
    return 1'b0;
  endfunction

  // Check the counters of fine.txt that a completed read covers; returns the number of errors
  function automatic int fine_check_read(int start, logic [7:0] address, int count, logic [511:0] value);
    int failures = 0;
    foreach (fine_counter_start[index]) begin
      int offset = fine_counter_address[index] - int'(address);
      int seen;
      if (fine_counter_start[index] != start || offset < 0 || offset + 2 > count) continue;
      seen = int'(value[8*offset+:16]);
      fine_counter_checked[index] = 1'b1;
      if (seen < fine_counter_low[index] || seen > fine_counter_high[index]) begin
        failures++;
        $display("ERROR %0t: counter at %02x reads %0d, the model allows %0d to %0d", $realtime,
                 fine_counter_address[index], seen, fine_counter_low[index], fine_counter_high[index]);
      end else begin
        $display("%0t: counter at %02x reads %0d, within %0d to %0d", $realtime, fine_counter_address[index], seen,
                 fine_counter_low[index], fine_counter_high[index]);
      end
    end
    return failures;
  endfunction

  // Forget the time-source history after the stimulus is replayed
  function automatic void fine_restart();
    fine_last_frame = -1;
    foreach (fine_counter_checked[index]) fine_counter_checked[index] = 1'b0;
  endfunction

  // Ranges of sig.txt: the field of sig_bytes bytes that a read starting at sig_start returns from sig_address
  int sig_start[$];
  int sig_address[$];
  int sig_bytes[$];
  int sig_low[$];
  int sig_span[$];
  bit sig_checked[$];

  // Advances of sig.txt: the pass count at sig_advance_address from the read at sig_advance_first to the read at
  // sig_advance_second, with the value seen at the first read (-1 until it completes)
  int sig_advance_first[$];
  int sig_advance_second[$];
  int sig_advance_address[$];
  int sig_advance_low[$];
  int sig_advance_span[$];
  int sig_advance_seen[$];
  bit sig_advance_checked[$];

  // Bunch clocks of a register pass and of a table pass, shortest and longest
  int sig_register_pass = 0;
  int sig_table_short = 0;
  int sig_table_long = 0;

  // Read sig.txt of one case; every line must parse
  function automatic int sig_load(string directory);
    int file = $fopen({directory, "/sig.txt"}, "r");
    string line;
    string key;
    int start;
    int address;
    int count;
    int low;
    int span;
    int second;
    int number = 0;
    if (file == 0) return -1;
    while ($fgets(line, file) != 0) begin
      number++;
      if ($sscanf(line, "%s", key) != 1 || key[0] == "#") continue;
      if (key == "passes") begin
        if ($sscanf(line, "%s %d %d %d", key, sig_register_pass, sig_table_short, sig_table_long) != 4
            || sig_register_pass < 1 || sig_table_short < 1 || sig_table_long < sig_table_short)
          return -number - 1;
        continue;
      end
      if (key == "advance") begin
        if ($sscanf(line, "%s %d %h %d %d %d", key, start, address, second, low, span) != 6 || second <= start
            || low < 0 || low > 255 || span < 0 || span > 254)
          return -number - 1;
        sig_advance_first.push_back(start);
        sig_advance_second.push_back(second);
        sig_advance_address.push_back(address);
        sig_advance_low.push_back(low);
        sig_advance_span.push_back(span);
        sig_advance_seen.push_back(-1);
        sig_advance_checked.push_back(1'b0);
        continue;
      end
      if (key != "range" || $sscanf(line, "%s %d %h %d %d %d", key, start, address, count, low, span) != 6
          || count < 1 || count > 2)
        return -number - 1;
      sig_start.push_back(start);
      sig_address.push_back(address);
      sig_bytes.push_back(count);
      sig_low.push_back(low);
      sig_span.push_back(span);
      sig_checked.push_back(1'b0);
    end
    $fclose(file);
    return sig_start.size();
  endfunction

  // Forget the checked ranges after the stimulus is replayed, and widen the pass counts by the passes made in
  // the bunches from the release of i_rst_n to the replayed bunch 0, which the stimulus does not describe
  function automatic int sig_restart(int bunches);
    int failures = 0;
    foreach (sig_advance_seen[index]) begin
      sig_advance_seen[index] = -1;
      sig_advance_checked[index] = 1'b0;
    end
    foreach (sig_checked[index]) begin
      sig_checked[index] = 1'b0;
      if (sig_bytes[index] != 1 || sig_register_pass == 0) continue;
      if (sig_address[index] == 8'h90) begin
        sig_low[index] = (sig_low[index] + bunches / sig_register_pass - 1) % 256;
        sig_span[index] += 2;
      end else begin
        sig_low[index] = (sig_low[index] + bunches / sig_table_long - 1) % 256;
        sig_span[index] += bunches / sig_table_short - bunches / sig_table_long + 2;
      end
      if (sig_span[index] > 254) begin
        failures++;
        $display("ERROR: pass count at %02x read at bunch %0d widened past 255 by %0d bunches", sig_address[index],
                 sig_start[index], bunches);
      end
    end
    return failures;
  endfunction

  // Check the fields of sig.txt that a completed read covers; returns the number of errors
  function automatic int sig_check_read(int start, logic [7:0] address, int count, logic [511:0] value);
    int failures = 0;
    foreach (sig_start[index]) begin
      int offset = sig_address[index] - int'(address);
      int modulus = 1 << (8 * sig_bytes[index]);
      int seen;
      if (sig_start[index] != start || offset < 0 || offset + sig_bytes[index] > count) continue;
      seen = sig_bytes[index] == 1 ? int'(value[8*offset+:8]) : int'(value[8*offset+:16]);
      sig_checked[index] = 1'b1;
      failures += sig_report($sformatf("register at %02x reads", sig_address[index]), seen, sig_low[index],
                             sig_span[index], modulus);
    end
    failures += sig_check_advance(start, address, count, value);
    return failures;
  endfunction

  // Print a value with the model's range, modulo its size; returns 1 when it falls outside
  function automatic int sig_report(string what, int seen, int low, int span, int modulus);
    if ((seen - low + modulus) % modulus > span) begin
      $display("ERROR %0t: %s %0d, the model allows %0d to %0d modulo %0d", $realtime, what, seen, low, low + span,
               modulus);
      return 1;
    end
    $display("%0t: %s %0d, within %0d to %0d modulo %0d", $realtime, what, seen, low, low + span, modulus);
    return 0;
  endfunction

  // Check the advance of a pass count from its earlier read to this one; returns the number of errors
  function automatic int sig_check_advance(int start, logic [7:0] address, int count, logic [511:0] value);
    int failures = 0;
    foreach (sig_advance_first[index]) begin
      int offset = sig_advance_address[index] - int'(address);
      int seen;
      int advance;
      if (offset < 0 || offset >= count) continue;
      seen = int'(value[8*offset+:8]);
      if (sig_advance_first[index] == start) sig_advance_seen[index] = seen;
      if (sig_advance_second[index] != start) continue;
      sig_advance_checked[index] = 1'b1;
      if (sig_advance_seen[index] < 0) begin
        failures++;
        $display("ERROR %0t: pass count at %02x read at bunch %0d before its read at bunch %0d", $realtime,
                 sig_advance_address[index], start, sig_advance_first[index]);
        continue;
      end
      advance = (seen - sig_advance_seen[index] + 256) % 256;
      failures += sig_report($sformatf("pass count at %02x from bunch %0d to bunch %0d advanced by",
                                       sig_advance_address[index], sig_advance_first[index], start),
                             advance, sig_advance_low[index], sig_advance_span[index], 256);
    end
    return failures;
  endfunction

  // Trim a line read with $fgets
  function automatic string chomp(string text);
    int last = text.len() - 1;
    while (last >= 0 && (text[last] == "\n" || text[last] == "\r" || text[last] == " ")) last--;
    return text.substr(0, last);
  endfunction

endpackage
