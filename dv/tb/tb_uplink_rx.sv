// Serializer receiver and frame checker

module tb_uplink_rx
  import tb_cont_pkg::*;
(
    input  logic                       i_clk_bx,
    input  logic                       i_rst_n,
    input  logic                       i_checks_on,
    input  int                         i_bunch,
    input  logic [31:0]                i_up_data,
    input  logic                       i_col_sel_en,
    input  logic [$clog2(COLUMNS)-1:0] i_col_sel,
    input  int                         i_ecrs,
    output logic                       o_up_throttle,
    output int                         o_frames,
    output int                         o_errors
);

  localparam int DETAILED_REPORTS = 5;

  // Expected frames and their columns
  logic [31:0] expected_words[$];
  int frame_first_word[$];
  int frame_length[$];
  int frame_first_column[$];
  int column_bunch[$];
  int frame_accept[$];
  bit wanted_bunch[int];
  int expected_frames = 0;
  bit lossy = 1'b0;
  int max_lost = -1;
  int end_bunch = 0;
  int drain = 0;
  string stimulus = "";

  // Column that captured each bunch a frame refers to
  int captured_column[int];

  // Soft-reset windows of the model: frames that may be lost, and the frame that closes each window
  int window_of[int];
  int closed_by[int];
  string window_kind[$];
  int window_flags[$];
  int window_flag_frame[$];
  int window_after_skip[$];
  int window_skips[$];
  int truncated_model = 0;

  // What the chip's counters must hold after soft resets, from the frames received
  logic [23:0] uplink_expected = '0;
  bit sreset_pending = 1'b0;
  int sreset_lost = 0;
  int frames_sent = 0;
  int cut_frames = 0;

  // Cover points
  int cover_accepts_lost = 0;
  int cover_flag_after_gap = 0;
  int cover_queued_kept = 0;
  int cover_below_expected = 0;
  int cover_frame_cut = 0;

  // Receiver state
  logic [31:0] received[$];
  int received_length = 0;
  int idle_words = 0;
  int frames_in_pass = 0;
  logic [23:0] last_evnum = '0;
  logic [23:0] previous_evnum = '0;
  int ecrs_used = 0;
  int stray_words = 0;
  int mismatched_frames = 0;
  int lost = 0;
  int overflow_records = 0;
  int words_received = 0;
  int progress_every = 1;

  // Results of the last frame, for the assertions
  logic frame_done = 1'b0;
  logic frame_evnum_ok = 1'b1;
  logic frame_codes_ok = 1'b1;
  logic frame_crc_ok = 1'b1;

  // Throttle from the stimulus and from the random pattern
  logic stimulus_throttle = 1'b0;
  logic random_throttle = 1'b0;
  int random_percent = 0;

  initial begin
    o_up_throttle = 1'b0;
    o_frames = 0;
    o_errors = 0;
  end

  function automatic void error(string text);
    o_errors++;
    $display("ERROR %0t bunch %0d: %s", $realtime, i_bunch, text);
  endfunction

  // Read the model outputs of one case
  function automatic int load(string directory, string stimulus_path);
    int file;
    string line;
    string key;
    int value;
    int frame;
    int bunch;
    int resolution;
    logic [31:0] word;
    int index;
    stimulus = stimulus_path;

    file = $fopen({directory, "/frames.txt"}, "r");
    if (file == 0) return -1;
    while ($fgets(line, file) != 0) begin
      if ($sscanf(line, "%h", word) == 1) expected_words.push_back(word);
    end
    $fclose(file);

    // Split the words into frames by the header word count
    index = 0;
    while (index + 1 < expected_words.size()) begin
      int length = int'(expected_words[index+1][8:0]);
      if (expected_words[index][31:28] != 4'hA || length < 4) return -1;
      frame_first_word.push_back(index);
      frame_length.push_back(length);
      index += length;
    end

    file = $fopen({directory, "/columns.txt"}, "r");
    if (file == 0) return -1;
    foreach (frame_length[frame_index]) frame_first_column.push_back(-1);
    while ($fgets(line, file) != 0) begin
      if ($sscanf(line, "%d %d %d", frame, bunch, resolution) != 3) continue;
      if (frame < 0 || frame >= frame_length.size()) return -1;
      if (frame_first_column[frame] < 0) frame_first_column[frame] = column_bunch.size();
      column_bunch.push_back(bunch);
      wanted_bunch[bunch] = 1'b1;
    end
    $fclose(file);

    file = $fopen({directory, "/events.txt"}, "r");
    if (file == 0) return -1;
    while ($fgets(line, file) != 0) begin
      int evnum;
      int accept;
      if ($sscanf(line, "%d %d %d", frame, evnum, accept) == 3) frame_accept.push_back(accept);
    end
    $fclose(file);

    file = $fopen({directory, "/check.txt"}, "r");
    if (file == 0) return -1;
    while ($fgets(line, file) != 0) begin
      int last;
      string kind;
      if ($sscanf(line, "%s %d", key, value) != 2) continue;
      if (key == "window") begin
        if ($sscanf(line, "%s %d %d %s", key, value, last, kind) != 4 || last < value) return -1;
        for (int index = value; index <= last; index++) window_of[index] = window_kind.size();
        closed_by[last+1] = window_kind.size();
        window_kind.push_back(kind);
        window_flags.push_back(0);
        window_flag_frame.push_back(-1);
        window_after_skip.push_back(-1);
        window_skips.push_back(0);
        continue;
      end
      case (key)
        "frames": expected_frames = value;
        "truncated": truncated_model = value;
        "lossy": lossy = value != 0;
        "max_lost": max_lost = value;
        "end": end_bunch = value;
        "drain": drain = value;
        default: ;
      endcase
    end
    $fclose(file);
    if (expected_frames != frame_length.size() || frame_accept.size() != expected_frames) return -1;
    progress_every = expected_frames > 200 ? 100 : 1;
    return expected_frames;
  endfunction

  // Stimulus line of a bunch and keyword, for the mismatch report
  function automatic string stimulus_line(int bunch, string keyword);
    int file = $fopen(stimulus, "r");
    string line;
    int line_bunch;
    string line_key;
    int number = 0;
    if (file == 0) return $sformatf("%s: (cannot open)", stimulus);
    while ($fgets(line, file) != 0) begin
      number++;
      if ($sscanf(line, "%d %s", line_bunch, line_key) != 2) continue;
      if (line_bunch == bunch && line_key == keyword) begin
        $fclose(file);
        return $sformatf("%s:%0d: %s", stimulus, number, chomp(line));
      end
      if (line_bunch > bunch) break;
    end
    $fclose(file);
    return $sformatf("%s: no %s line at bunch %0d", stimulus, keyword, bunch);
  endfunction

  function automatic string word_name(logic [31:0] expected, int index, int length);
    if (index == 0) return "header 0";
    if (index == 1) return "header 1";
    if (index == length - 1) return "CRC";
    if (index == length - 2) return "end of event";
    if (expected[31:28] == 4'hC) return "column word";
    return $sformatf("channel word of channel %0d", expected[31:26]);
  endfunction

  // Index of the first word up to body_end that differs from the model, or -1; header 1 is compared under mask
  function automatic int compare_frame(int frame, output string reason, output bit codes_ok,
                                       input logic [31:0] header_mask = '1, input int body_end = -1);
    int first = frame_first_word[frame];
    int length = frame_length[frame];
    int column = frame_first_column[frame];
    int resolution = int'(expected_words[first][26:24]) + 8;
    int tolerance = 1 << (CODE_BITS - resolution);
    int index = 2;
    codes_ok = 1'b1;
    reason = "";
    if (body_end < 0) body_end = length - 2;
    if (received[0] !== expected_words[first]) return 0;
    if (!header_ok(frame, expected_words[first+1], received[1], header_mask)) return 1;
    if (received.size() != length) begin
      reason = "frame length differs";
      return 1;
    end
    while (index < body_end) begin
      logic [31:0] want = expected_words[first+index];
      logic [31:0] seen = received[index];
      int kept = int'(want[6:0]);
      int bunch = column >= 0 ? column_bunch[column] : -1;
      if ((seen & ~32'h001F_0000) !== (want & ~32'h001F_0000)) return index;
      if (column < 0) begin
        reason = "columns.txt lists no column for this frame";
        return index;
      end
      if (!captured_column.exists(bunch)) begin
        reason = $sformatf("no column captured bunch %0d", bunch);
        return index;
      end
      if (int'(seen[20:16]) != captured_column[bunch]) begin
        reason = $sformatf("column %0d captured bunch %0d", captured_column[bunch], bunch);
        return index;
      end
      index++;
      column++;
      for (int channel = 0; channel < kept && index < body_end; channel++) begin
        int charge_difference;
        int time_difference;
        want = expected_words[first+index];
        seen = received[index];
        charge_difference = int'(seen[23:12]) - int'(want[23:12]);
        time_difference = int'(seen[11:0]) - int'(want[11:0]);
        if (seen[31:24] !== want[31:24]) return index;
        if (charge_difference > tolerance || charge_difference < -tolerance
            || !time_field_ok(frame, index, expected_words[first], want[11:0], seen[11:0], tolerance)) begin
          codes_ok = 1'b0;
          reason = $sformatf("code off by more than %0d (charge %0d, time %0d), or a stamp off by more than %0d",
                             tolerance, charge_difference, time_difference, STAMP_TOLERANCE);
          return index;
        end
        index++;
      end
    end
    if (body_end == length - 2 && received[length-2] !== expected_words[first+length-2]) return length - 2;
    return -1;
  endfunction

  // A frame cut by a core reset: the words sent before the cut, FILL_WORD up to the end-of-event word, and
  // an end-of-event word with only the truncated bit and the event number
  function automatic bit cut_frame(int frame);
    int length = frame_length[frame];
    logic [31:0] end_word = {4'hE, 9'd0, 1'b1, 2'b00, received[0][15:0]};
    int fill = length - 2;
    string reason;
    bit codes_ok;
    if (received.size() != length || received[length-2] !== end_word) return 1'b0;
    while (fill > 2 && received[fill-1] === FILL_WORD) fill--;
    return compare_frame(frame, reason, codes_ok, ~(32'd1 << FLAG_SOFT_RESET), fill) < 0;
  endfunction

  // Frames of a soft-reset window that the chip did not send: the count up to the frame received, or 0
  function automatic int window_skip(int frame);
    logic [31:0] header_mask = ~(32'd1 << FLAG_SOFT_RESET);
    if (!window_of.exists(frame)) return 0;
    for (int next = frame; window_of.exists(next) || closed_by.exists(next); next++) begin
      int first = frame_first_word[next];
      if (received[0] === expected_words[first] && header_ok(next, expected_words[first+1], received[1], header_mask))
        return next - frame;
      if (closed_by.exists(next)) break;
    end
    return 0;
  endfunction

  // The flag goes on the first frame after the last frame lost in a window, or on one frame if none was lost
  function automatic void check_window_flag(int window);
    int wanted = window_after_skip[window];
    if (window_flags[window] == 1 && (window_skips[window] == 0 || window_flag_frame[window] == wanted)) return;
    if (window_skips[window] == 0)
      error($sformatf("soft-reset window %0d lost no frame and flagged %0d frames, not one", window,
                      window_flags[window]));
    else
      error($sformatf("soft-reset window %0d: soft_reset on %0d frames from frame %0d, expected on frame %0d only",
                      window, window_flags[window], window_flag_frame[window], wanted));
  endfunction

  // The uplink's lost count: each frame sent while a soft reset is pending adds its gap, or its own number
  // when it lies below the expected one. A window stays pending up to its closing frame, whatever frame the
  // chip flags, because the frames after the last lost one add nothing.
  function automatic void count_lost(logic [23:0] evnum, bit ends);
    logic [23:0] gap = evnum - uplink_expected;
    int amount = gap >= 24'h80_0000 ? int'(evnum) : int'(gap);
    if (sreset_pending) begin
      if (gap >= 24'h80_0000) cover_below_expected++;
      if (amount > 65535) amount = 65535;
      sreset_lost = sreset_lost + amount > 65535 ? 65535 : sreset_lost + amount;
      if (ends) sreset_pending = 1'b0;
    end
    uplink_expected = evnum + 24'd1;
    frames_sent++;
  endfunction

  // The STOP of a SOFT_RESET write: frames from here on count until one carries the flag
  function automatic void soft_reset_written();
    sreset_pending = 1'b1;
  endfunction

  function automatic int window_count();
    return window_kind.size();
  endfunction

  // Report the first difference of a frame
  function automatic void report_mismatch(int frame, int index, string reason);
    int first = frame_first_word[frame];
    int length = frame_length[frame];
    logic [31:0] want = index < length ? expected_words[first+index] : 32'h0;
    logic [31:0] seen = index < received.size() ? received[index] : 32'h0;
    mismatched_frames++;
    o_errors++;
    if (mismatched_frames > DETAILED_REPORTS) begin
      $display("ERROR %0t bunch %0d: frame %0d differs at word %0d", $realtime, i_bunch, frame, index);
      return;
    end
    $display("ERROR %0t bunch %0d: frame %0d (event %0d) differs from the model at word %0d, %s%s", $realtime,
             i_bunch, frame, expected_words[first][23:0], index, word_name(want, index, length),
             reason == "" ? "" : {": ", reason});
    $display("  stimulus: %s", stimulus_line(frame_accept[frame], "fcmd"));
    $display("  expected: %08x", want);
    $display("  seen:     %08x", seen);
  endfunction

  // A lossy frame with data_lost and a subset of the columns
  function automatic bit lost_data_frame(int frame);
    int first = frame_first_word[frame];
    int column = frame_first_column[frame];
    int index = 2;
    if (received[1][FLAG_DATA_LOST] !== 1'b1 || expected_words[first+1][FLAG_DATA_LOST] !== 1'b0) return 1'b0;
    if (received[0] !== expected_words[first]) return 1'b0;
    if (received[1][31:20] !== expected_words[first+1][31:20]) return 1'b0;
    while (index < received.size() - 2) begin
      int kept = int'(received[index][6:0]);
      bit found = 1'b0;
      if (received[index][31:28] != 4'hC) return 1'b0;
      for (int offset = 0; column >= 0 && column + offset < column_bunch.size(); offset++) begin
        int bunch = column_bunch[column+offset];
        if (offset >= 4) break;
        if (captured_column.exists(bunch) && captured_column[bunch] == int'(received[index][20:16])) found = 1'b1;
      end
      if (!found) return 1'b0;
      index += 1 + kept;
    end
    return 1'b1;
  endfunction

  // An overflow record of the expected event
  function automatic bit overflow_record(int frame);
    int first = frame_first_word[frame];
    if (received.size() != 4 || received[1][FLAG_OVERFLOW] !== 1'b1) return 1'b0;
    if (received[0][23:0] !== expected_words[first][23:0]) return 1'b0;
    if (received[1][31:20] === expected_words[first+1][31:20]) return 1'b1;
    return received[1][31:20] === 12'd0 && received[1][FLAG_BCID_UNKNOWN] === 1'b1;
  endfunction

  // Event numbers follow accept order, with gaps only after ECR or a soft reset
  function automatic bit evnum_in_order(logic [23:0] evnum, logic soft_reset);
    logic [23:0] next = last_evnum + 24'd1;
    if (frames_in_pass == 0) return evnum == 24'd0 || soft_reset;
    if (evnum == next) return 1'b1;
    if (soft_reset && (evnum - next) < 24'h80_0000) return 1'b1;
    if ((evnum == 24'd0 || soft_reset) && i_ecrs > ecrs_used) begin
      ecrs_used++;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Check one complete frame
  function automatic void check_frame();
    int frame = o_frames;
    logic [31:0] crc = 32'hFFFF_FFFF;
    logic [23:0] evnum = received[0][23:0];
    logic [31:0] header_mask = '1;
    string reason;
    bit codes_ok;
    int index;
    bit is_lost = 1'b0;
    int skip = frame < expected_frames ? window_skip(frame) : 0;
    int window = -1;
    for (int word = 0; word < received.size() - 1; word++) crc = crc32_word(crc, received[word]);
    crc = ~crc;
    frame_done = 1'b1;
    frame_crc_ok = crc === received[received.size()-1];
    frame_evnum_ok = evnum_in_order(evnum, received[1][FLAG_SOFT_RESET]) || skip > 0;
    frame_codes_ok = 1'b1;
    previous_evnum = last_evnum;
    last_evnum = evnum;
    frames_in_pass++;

    // Frames of a soft-reset window that the chip lost
    if (skip > 0) begin
      window = window_of[frame];
      $display("%0t bunch %0d: frames %0d to %0d (events %0d to %0d) lost to a soft reset", $realtime, i_bunch,
               frame, frame + skip - 1, expected_words[frame_first_word[frame]][23:0],
               expected_words[frame_first_word[frame+skip-1]][23:0]);

      // Frames received between two gaps were queued before the handshake and kept
      if (window_skips[window] > 0) cover_queued_kept += frame - window_after_skip[window];
      window_skips[window] += skip;
      window_after_skip[window] = frame + skip;
      cover_accepts_lost += skip;
      frame += skip;
    end
    o_frames = frame + 1;
    count_lost(evnum, closed_by.exists(frame) || received[1][FLAG_SOFT_RESET] && !window_of.exists(frame));
    if (closed_by.exists(frame)) window = closed_by[frame];
    if (window >= 0) begin
      header_mask[FLAG_SOFT_RESET] = 1'b0;
      if (received[1][FLAG_SOFT_RESET]) begin
        if (window_flags[window] == 0) window_flag_frame[window] = frame;
        window_flags[window]++;
        if (frame == window_after_skip[window]) cover_flag_after_gap++;
      end
    end
    if (frame >= expected_frames) begin
      error($sformatf("frame %0d (event %0d, %0d words) arrived after the %0d frames the model expects", frame,
                      evnum, received.size(), expected_frames));
      return;
    end
    if (!frame_crc_ok) begin
      o_errors++;
      $display("ERROR %0t bunch %0d: frame %0d (event %0d) has a bad CRC", $realtime, i_bunch, frame, evnum);
      $display("  stimulus: %s", stimulus_line(frame_accept[frame], "fcmd"));
      $display("  expected: %08x", crc);
      $display("  seen:     %08x", received[received.size()-1]);
    end
    if (lossy && overflow_record(frame)) begin
      overflow_records++;
      is_lost = 1'b1;
    end else if (lossy && lost_data_frame(frame)) begin
      is_lost = 1'b1;
    end else begin
      index = compare_frame(frame, reason, codes_ok, header_mask);
      frame_codes_ok = codes_ok;
      if (index >= 0 && window_of.exists(frame) && window_kind[window_of[frame]] == "core" && cut_frame(frame)) begin
        $display("%0t bunch %0d: frame %0d event %0d cut by the core soft reset", $realtime, i_bunch, frame, evnum);
        cut_frames++;
        cover_frame_cut++;
        frame_codes_ok = 1'b1;
      end else if (index >= 0) begin
        report_mismatch(frame, index, reason);
      end
    end
    if (closed_by.exists(frame)) check_window_flag(closed_by[frame]);
    if (is_lost) begin
      lost++;
      $display("%0t bunch %0d: frame %0d event %0d lost (%s)", $realtime, i_bunch, frame, evnum,
               received[1][FLAG_OVERFLOW] ? "overflow record" : "data_lost");
    end else if (frame % progress_every == 0 || frame == expected_frames - 1) begin
      $display("%0t bunch %0d: frame %0d event %0d, %0d words, checked", $realtime, i_bunch, frame, evnum,
               received.size());
    end
  endfunction

  // Set the throttle level of the stimulus
  function automatic void set_throttle(logic level);
    stimulus_throttle = level;
    o_up_throttle = stimulus_throttle | random_throttle;
  endfunction

  // Throttle randomly for this share of the bunches, in bursts
  function automatic void random_throttle_percent(int percent);
    random_percent = percent > 90 ? 90 : percent;
  endfunction

  // Forget the frame in progress and the captures after an external reset
  function automatic void restart();
    $display("%0t bunch %0d: %0d frames checked before the reset", $realtime, i_bunch, o_frames);
    received.delete();
    received_length = 0;
    captured_column.delete();
    frames_in_pass = 0;
    o_frames = 0;
    ecrs_used = 0;
    last_evnum = '0;
    uplink_expected = '0;
    sreset_pending = 1'b0;
    sreset_lost = 0;
    frames_sent = 0;
    cut_frames = 0;
    foreach (window_kind[window]) begin
      window_flags[window] = 0;
      window_flag_frame[window] = -1;
      window_after_skip[window] = -1;
      window_skips[window] = 0;
    end
  endfunction

  // Receive one word per bunch
  always @(negedge i_clk_bx) begin
    logic [31:0] word;
    word = i_up_data;
    frame_done = 1'b0;

    // Record the columns that captured bunches of interest
    if (i_col_sel_en === 1'b1 && wanted_bunch.exists(i_bunch)) captured_column[i_bunch] = int'(i_col_sel);

    // Throttle in bursts of about 16 bunches
    if (random_percent > 0) begin
      if (random_throttle) random_throttle = $urandom_range(99) >= 6;
      else random_throttle = $urandom_range(99) < (6 * random_percent) / (100 - random_percent);
      o_up_throttle = stimulus_throttle | random_throttle;
    end

    if (!i_rst_n) begin
      if (received.size() != 0)
        $display("%0t bunch %0d: frame in progress cut by i_rst_n after %0d words", $realtime, i_bunch,
                 received.size());
      received.delete();
      idle_words = 1;
    end else if ($isunknown(word)) begin
      error($sformatf("unknown bits on o_up_data: %08x", word));
    end else if (received.size() == 0) begin
      if (word == IDLE_WORD) begin
        idle_words++;
      end else if (word[31:28] == 4'hA) begin
        if (idle_words == 0) error("frame started without an idle word after the previous one");
        received.push_back(word);
      end else begin
        stray_words++;
        if (stray_words <= DETAILED_REPORTS) error($sformatf("word %08x between frames", word));
        else o_errors++;
      end
    end else begin
      received.push_back(word);
      if (received.size() == 2) begin
        received_length = int'(word[8:0]);
        if (received_length < 4) begin
          error($sformatf("frame with word count %0d", received_length));
          received.delete();
        end
      end else if (received.size() == received_length) begin
        words_received += received_length;
        check_frame();
        received.delete();
        idle_words = 0;
      end
    end
  end

  final begin
    $display("  cover sreset_accepts_lost: %0d", cover_accepts_lost);
    $display("  cover sreset_flag_after_gap: %0d", cover_flag_after_gap);
    $display("  cover sreset_queued_kept: %0d", cover_queued_kept);
    $display("  cover sreset_below_expected: %0d", cover_below_expected);
    $display("  cover sreset_frame_cut: %0d", cover_frame_cut);
  end

  // Assertions

  // Events arrive in accept order with consecutive numbers
  a_evnum_order :
  assert property (@(negedge i_clk_bx) disable iff (!i_checks_on) frame_done |-> frame_evnum_ok)
  else begin
    o_errors++;
    $display("ERROR %0t bunch %0d: event %0d out of order after event %0d", $realtime, i_bunch, last_evnum,
             previous_evnum);
  end

  // Codes are within one LSB of the model
  a_codes_lsb :
  assert property (@(negedge i_clk_bx) disable iff (!i_checks_on) frame_done |-> frame_codes_ok)
  else $display("%0t bunch %0d: frame %0d has a code beyond one LSB", $realtime, i_bunch, o_frames - 1);

  // Every frame carries a good CRC
  a_frame_crc :
  assert property (@(negedge i_clk_bx) disable iff (!i_checks_on) frame_done |-> frame_crc_ok)
  else $display("%0t bunch %0d: frame %0d has a bad CRC", $realtime, i_bunch, o_frames - 1);

endmodule
