// Trigger-primitive link receiver

module tb_tp_rx
  import tb_cont_pkg::*;
(
    input  logic                i_clk_bx,
    input  logic                i_rst_n,
    input  logic                i_checks_on,
    input  int                  i_bunch,
    input  logic [CHANNELS-1:0] i_disc,
    input  logic [        31:0] i_tp_data,
    output int                  o_errors
);

  localparam logic [31:0] IDLE_WORD = 32'h8FFF_FFFF;
  localparam int DETAILED_REPORTS = 8;
  localparam int PROGRESS_WORDS = 100000;

  // Bunch edges after i_rst_n falls before the link must send the idle word
  localparam int RESET_GRACE = 4;

  // TP_CTRL after i_rst_n, the clamp of its latency, and the bunches from a RESYNC to the new setting
  localparam logic [15:0] CTRL_RESET = 16'h2800;
  localparam int LATENCY_MIN = 38;
  localparam int LATENCY_MAX = 63;
  localparam int CTRL_DELAY = 2;

  // A leading edge this close to a rising bunch edge may take either bunch: one core period and a margin
  localparam realtime TAG_WINDOW = 2.904ns;

  // Leading edges older than this many bunches are forgotten
  localparam int EDGE_HISTORY = 256;

  localparam logic [7:0] ADDRESS_LOST = 8'h6E;

  typedef string tokens_t[$];

  // Expected words of each link bunch that does not send the idle word
  int line_described[int];
  int line_first[int];
  int line_count[int];
  int line_group[int];
  logic [31:0] line_words[$];

  // Runs of link bunches that send empty data words with consecutive BCIDs
  int span_first[$];
  int span_last[$];
  int span_described[$];
  logic [31:0] span_word[$];
  int span_index = 0;

  // Groups of lines whose alternatives are tied together
  string group_kind[int];
  int group_min_run[int];
  int group_choice[int];
  int group_state[int];
  int group_run[int];
  int group_alternatives[int];
  int group_lines[int];

  // Counter reads judged here
  int counter_start[$];
  int counter_address[$];
  int counter_low[$];
  int counter_high[$];
  string counter_groups[$];
  bit counter_checked[$];

  // Receiver state and totals
  int reset_bunches = 0;
  int mismatches = 0;
  int words_checked = 0;
  int idle_words = 0;
  int data_words = 0;
  int error_words = 0;
  int alternative_words = 0;
  int counters_checked = 0;
  int last_described = -1;
  bit replay_pending = 1'b0;

  // Latency in force, from the TP_CTRL writes and the phase boundaries
  logic [15:0] ctrl_written = CTRL_RESET;
  int latency = LATENCY_MIN + 2;
  int change_bunch[$];
  int change_latency[$];

  // Measured latency: every described word, and the words with sums from the bunch of their leading edges
  int described_words = 0;
  int distance_min = 0;
  int distance_max = 0;
  int hit_words = 0;
  int hit_distance_min = 0;
  int hit_distance_max = 0;
  int latency_min = 0;
  int latency_max = 0;

  // Leading edges seen on i_disc, by bunch
  bit edge_bunches[int];
  realtime bunch_edge_time = 0;
  logic [CHANNELS-1:0] disc_last = '0;

  // Last CNT_TP_LOST read, -1 before the first
  int lost_read = -1;

  // Cover points
  int lost_flagged = 0;
  int sum_saturated = 0;
  int missing_words = 0;
  int idle_after_reset = 0;
  int latency_grown = 0;
  int edge_window = 0;

  initial o_errors = 0;

  function automatic void error(string text);
    o_errors++;
    $display("ERROR %0t bunch %0d: %s", $realtime, i_bunch, text);
  endfunction

  function automatic tokens_t split(string text);
    tokens_t tokens;
    int start = -1;
    for (int index = 0; index <= text.len(); index++) begin
      // Compare with the codes of space, tab, line feed and carriage return
      if (index == text.len() || text[index] inside {8'd32, 8'd9, 8'd10, 8'd13}) begin
        if (start >= 0) tokens.push_back(text.substr(start, index - 1));
        start = -1;
      end else if (start < 0) begin
        start = index;
      end
    end
    return tokens;
  endfunction

  // Read tp.txt of one case; every line must parse
  function automatic int load(string directory);
    int file;
    string line;
    tokens_t tokens;
    int number = 0;
    file = $fopen({directory, "/tp.txt"}, "r");
    if (file == 0) return -1;
    while ($fgets(line, file) != 0) begin
      tokens = split(line);
      number++;
      if (tokens.size() == 0 || tokens[0][0] == "#") continue;
      if (tokens[0] == "group" && tokens.size() == 4) begin
        int group;
        group = tokens[1].atoi();
        group_kind[group] = tokens[2];
        group_min_run[group] = tokens[3].atoi();
        group_lines[group] = 0;
      end else if (tokens[0] == "counter" && tokens.size() >= 6) begin
        string groups;
        groups = "";
        for (int index = 5; index < tokens.size(); index++) groups = {groups, " ", tokens[index]};
        counter_start.push_back(tokens[1].atoi());
        counter_address.push_back(tokens[2].atohex());
        counter_low.push_back(tokens[3].atoi());
        counter_high.push_back(tokens[4].atoi());
        counter_groups.push_back(groups);
        counter_checked.push_back(1'b0);
      end else if (tokens[0] == "span" && tokens.size() == 5) begin
        span_first.push_back(tokens[1].atoi());
        span_last.push_back(tokens[2].atoi());
        span_described.push_back(tokens[3].atoi());
        span_word.push_back(32'(tokens[4].atohex()));
      end else if (tokens.size() >= 5 && tokens.size() == 4 + tokens[2].atoi()) begin
        int bunch;
        int count;
        bunch = tokens[0].atoi();
        count = tokens[2].atoi();
        line_described[bunch] = tokens[1].atoi();
        line_first[bunch] = line_words.size();
        line_count[bunch] = count;
        line_group[bunch] = tokens[3+count] == "-" ? -1 : tokens[3+count].atoi();
        for (int index = 0; index < count; index++) line_words.push_back(32'(tokens[3+index].atohex()));
        if (line_group[bunch] >= 0) begin
          if (!group_kind.exists(line_group[bunch])) begin
            $fclose(file);
            $display("tb_tp_rx: %s/tp.txt:%0d: group %0d not declared", directory, number, line_group[bunch]);
            return -1;
          end
          group_lines[line_group[bunch]]++;
        end
      end else begin
        $fclose(file);
        $display("tb_tp_rx: %s/tp.txt:%0d: cannot read '%s'", directory, number, line);
        return -1;
      end
    end
    $fclose(file);
    forget();
    $display("tb_tp_rx: %0d link bunches with data, %0d spans of empty words, %0d groups, %0d counter reads expected",
             line_count.size(), span_first.size(), group_kind.size(), counter_start.size());
    return line_count.size() + span_first.size();
  endfunction

  // Forget the group choices and counter checks
  function automatic void forget();
    foreach (group_kind[group]) begin
      group_choice[group] = -1;
      group_state[group] = 0;
      group_run[group] = 0;
      group_alternatives[group] = 0;
    end
    foreach (counter_checked[index]) counter_checked[index] = 1'b0;
    last_described = -1;
    span_index = 0;
  endfunction

  // Start again after an external reset, because the stimulus is replayed from bunch 0
  function automatic void restart();
    forget();
    replay_pending = 1'b1;
    ctrl_written = CTRL_RESET;
    latency = clamp(CTRL_RESET);
    change_bunch.delete();
    change_latency.delete();
    edge_bunches.delete();
  endfunction

  // Expected words of one link bunch, the bunch they describe and their group; the idle word if none
  function automatic bit lookup(int bunch, output int described, output int group, output logic [31:0] words[$]);
    logic [31:0] first;
    words = {};
    described = -1;
    group = -1;
    if (line_count.exists(bunch)) begin
      described = line_described[bunch];
      group = line_group[bunch];
      for (int index = 0; index < line_count[bunch]; index++) words.push_back(line_words[line_first[bunch]+index]);
      return 1'b1;
    end
    while (span_index > 0 && span_first[span_index] > bunch) span_index--;
    while (span_index < span_first.size() && span_last[span_index] < bunch) span_index++;
    if (span_index < span_first.size() && span_first[span_index] <= bunch) begin
      described = span_described[span_index] + bunch - span_first[span_index];
      first = span_word[span_index];
      words.push_back({first[31], 3'(int'(first[30:28]) + bunch - span_first[span_index]), first[27:0]});
      return 1'b1;
    end
    words.push_back(IDLE_WORD);
    return 1'b0;
  endfunction

  function automatic string expected_text(bit listed, logic [31:0] words[$]);
    string text = "";
    if (!listed) return $sformatf("%08x (idle)", IDLE_WORD);
    foreach (words[index]) text = {text, index == 0 ? "" : " or ", $sformatf("%08x", words[index])};
    return text;
  endfunction

  // Latency of a TP_CTRL value
  function automatic int clamp(logic [15:0] ctrl);
    int value = int'(ctrl[13:8]);
    return value < LATENCY_MIN ? LATENCY_MIN : value > LATENCY_MAX ? LATENCY_MAX : value;
  endfunction

  // Take one byte of a TP_CTRL write at its STOP
  function automatic void ctrl_byte(int index, logic [7:0] data);
    ctrl_written[8*index+:8] = data;
  endfunction

  // Load the written TP_CTRL at a phase boundary, in force two link bunches later
  function automatic void boundary(int bunch);
    change_bunch.push_back(bunch + CTRL_DELAY);
    change_latency.push_back(clamp(ctrl_written));
  endfunction

  // Check the distance from a described bunch to the link bunch that sends it against the latency in force
  function automatic void measure(int bunch, int described, logic [31:0] word);
    int distance = bunch - described;
    while (change_bunch.size() > 0 && change_bunch[0] <= bunch) begin
      void'(change_bunch.pop_front());
      latency = change_latency.pop_front();
    end
    if (distance != latency)
      error($sformatf("link word %08x describes bunch %0d, %0d bunches back, with the latency %0d in force", word,
                      described, distance, latency));
    if (described_words == 0 || distance < distance_min) distance_min = distance;
    if (described_words == 0 || distance > distance_max) distance_max = distance;
    if (described_words == 0 || latency < latency_min) latency_min = latency;
    if (described_words == 0 || latency > latency_max) latency_max = latency;
    described_words++;
    if (word[31] || word[27:0] == '0) return;

    // A word with sums describes a bunch in which a leading edge arrived
    if (!edge_bunches.exists(described))
      error($sformatf("link word %08x has sums for bunch %0d, in which no leading edge arrived", word, described));
    if (hit_words == 0 || distance < hit_distance_min) hit_distance_min = distance;
    if (hit_words == 0 || distance > hit_distance_max) hit_distance_max = distance;
    hit_words++;
  endfunction

  // Apply one choice to its group
  function automatic void choose(int bunch, int group, bit fits[]);
    int index = 0;
    while (!fits[index]) index++;
    if (group < 0) begin
      if (index != 0) alternative_words++;
      return;
    end
    case (group_kind[group])
      "same": begin
        if (group_choice[group] >= 0) begin
          if (!fits[group_choice[group]])
            error($sformatf("link word of bunch %0d takes alternative %0d, another bunch of group %0d took %0d",
                            bunch, index, group, group_choice[group]));
          index = group_choice[group];
        end
        group_choice[group] = index;
      end
      "window": begin
        if (index != 0) begin
          if (group_state[group] == 2) error($sformatf("second run of alternative words in group %0d", group));
          group_state[group] = 1;
          group_run[group]++;
        end else if (group_state[group] == 1) begin
          group_state[group] = 2;
          if (group_run[group] < group_min_run[group])
            error($sformatf("group %0d: run of %0d alternative words, fewer than %0d", group, group_run[group],
                            group_min_run[group]));
        end
      end
      default: ;
    endcase
    if (index != 0) begin
      group_alternatives[group]++;
      alternative_words++;
    end
  endfunction

  // Check the word of one bunch
  function automatic void check_word(logic [31:0] word);
    int bunch = i_bunch;
    int described;
    int group;
    logic [31:0] words[$];
    bit listed;
    bit fits[];
    bit found = 1'b0;
    listed = lookup(bunch, described, group, words);
    fits = new[words.size()];
    foreach (words[index]) begin
      fits[index] = word === words[index];
      found |= fits[index];
    end
    words_checked++;
    if (word === IDLE_WORD) idle_words++;
    else if (word[31] === 1'b1) error_words++;
    else data_words++;
    if (!found) begin
      mismatches++;
      o_errors++;
      if (mismatches <= DETAILED_REPORTS) begin
        $display("ERROR %0t bunch %0d: link word differs from the model%s", $realtime, bunch,
                 listed ? $sformatf(", describing bunch %0d", described) : "");
        $display("  expected: %s", expected_text(listed, words));
        $display("  seen:     %08x", word);
      end else begin
        $display("ERROR %0t bunch %0d: link word %08x differs", $realtime, bunch, word);
      end
      return;
    end
    choose(bunch, group, fits);
    if (listed && word !== IDLE_WORD) measure(bunch, described, word);
    if (listed) count_cover(described, group, word, words[0]);
    forget_edges(bunch);
    if (words_checked % PROGRESS_WORDS == 0 && data_words + error_words > 0)
      $display("%0t bunch %0d: %0d link words checked, %0d data, %0d error, %0d idle", $realtime, bunch,
               words_checked, data_words, error_words, idle_words);
  endfunction

  // Count the cover points of one checked word
  function automatic void count_cover(int described, int group, logic [31:0] word, logic [31:0] first);
    bit alternative = word !== first;
    if (word[31] && word[27:0] != '0 && word !== IDLE_WORD) lost_flagged++;
    for (int field = 0; field < 4; field++) if (word[7*field+:7] == 7'h5F) sum_saturated++;
    if (group >= 0 && group_kind[group] == "same") edge_window++;
    if (group >= 0 && group_kind[group] == "window" && alternative) begin
      if (word === IDLE_WORD) idle_after_reset++;
      else missing_words++;
    end
    if (described <= last_described) latency_grown++;
    last_described = described;
  endfunction

  // Record the bunch of each leading edge, and the neighbour too for an edge in the tagging window
  always @(posedge i_clk_bx) bunch_edge_time = $realtime;

  always @(i_disc) begin
    logic [CHANNELS-1:0] rising;
    realtime phase;
    rising = i_disc & ~disc_last;
    disc_last = i_disc;
    if (rising != '0 && i_rst_n) begin
      phase = $realtime - bunch_edge_time;
      edge_bunches[i_bunch] = 1'b1;
      if (phase < TAG_WINDOW) edge_bunches[i_bunch-1] = 1'b1;
      if (phase > BUNCH_PERIOD - TAG_WINDOW) edge_bunches[i_bunch+1] = 1'b1;
    end
  end

  // Forget the leading edges that no word can describe any more
  function automatic void forget_edges(int bunch);
    int oldest;
    while (edge_bunches.first(oldest) && oldest < bunch - EDGE_HISTORY) edge_bunches.delete(oldest);
  endfunction

  final begin
    $display("  cover tp_lost_flagged: %0d", lost_flagged);
    $display("  cover tp_sum_saturated: %0d", sum_saturated);
    $display("  cover tp_missing_words: %0d", missing_words);
    $display("  cover tp_idle_after_reset: %0d", idle_after_reset);
    $display("  cover tp_latency_grown: %0d", latency_grown);
    $display("  cover tp_edge_window: %0d", edge_window);
  end

  // Judge the counters of a completed read against their bounds and the alternatives seen
  function automatic void check_read(int start, logic [7:0] address, int count, logic [511:0] value);
    foreach (counter_start[index]) begin
      int offset;
      int seen;
      int extra;
      tokens_t groups;
      offset = counter_address[index] - int'(address);
      extra = 0;
      if (counter_start[index] != start || offset < 0 || offset + 1 >= count) continue;
      seen = int'({value[8*(offset+1)+:8], value[8*offset+:8]});
      groups = split(counter_groups[index]);
      foreach (groups[position]) begin
        if (groups[position] != "-") extra += group_alternatives[groups[position].atoi()];
      end
      counter_checked[index] = 1'b1;
      counters_checked++;
      if (counter_address[index] == ADDRESS_LOST) lost_read = seen;
      if (seen < counter_low[index] + extra || seen > counter_high[index] + extra)
        error($sformatf("counter %02x reads %0d, expected %0d to %0d (%0d alternative words seen)",
                        counter_address[index], seen, counter_low[index] + extra, counter_high[index] + extra,
                        extra));
      else
        $display("%0t bunch %0d: counter %02x reads %0d, within %0d to %0d", $realtime, i_bunch,
                 counter_address[index], seen, counter_low[index] + extra, counter_high[index] + extra);
    end
  endfunction

  // Final checks of the groups and counters
  function automatic void finish();
    foreach (group_kind[group]) begin
      if (group_kind[group] != "window" || group_state[group] == 2) continue;
      if (group_run[group] < group_min_run[group])
        error($sformatf("group %0d: run of %0d alternative words, fewer than %0d", group, group_run[group],
                        group_min_run[group]));
    end
    foreach (counter_checked[index])
      if (!counter_checked[index])
        error($sformatf("counter %02x of the read at bunch %0d never read", counter_address[index],
                        counter_start[index]));
    $display("tb_tp_rx: %0d link words, %0d data, %0d error, %0d idle, %0d alternatives taken, %0d counters checked",
             words_checked, data_words, error_words, idle_words, alternative_words, counters_checked);
    if (described_words > 0) begin
      $display("tb_tp_rx: latency %0d to %0d bunches over %0d described words, L in force %0d to %0d", distance_min,
               distance_max, described_words, latency_min, latency_max);
      $display("tb_tp_rx: latency %0d to %0d bunches from the leading edges of %0d words with sums", hit_distance_min,
               hit_distance_max, hit_words);
    end else begin
      $display("tb_tp_rx: latency not measured, no word described a bunch");
    end
    $display("tb_tp_rx: CNT_TP_LOST %s at the last read, %0d words with a lost closure, %0d mismatching words",
             lost_read < 0 ? "unread" : $sformatf("%0d", lost_read), lost_flagged, mismatches);
  endfunction

  // Receive one word per bunch
  always @(negedge i_clk_bx) begin
    logic [31:0] word;
    word = i_tp_data;
    if (!i_rst_n) begin
      reset_bunches++;
      if (reset_bunches > RESET_GRACE && word !== IDLE_WORD)
        error($sformatf("link word %08x during i_rst_n, not the idle word", word));
    end else begin
      reset_bunches = 0;
      if (replay_pending && i_bunch < 0) replay_pending = 1'b0;
      if ($isunknown(word)) error($sformatf("unknown bits on o_tp_data: %08x", word));
      else if (replay_pending && word !== IDLE_WORD)
        error($sformatf("link word %08x after i_rst_n before the link is enabled", word));
      else if (i_checks_on && i_bunch >= 0 && !replay_pending) check_word(word);
    end
  end

endmodule
