// Trigger-primitive link receiver

module tb_tp_rx (
    input  logic        i_clk_bx,
    input  logic        i_rst_n,
    input  logic        i_checks_on,
    input  int          i_bunch,
    input  logic [31:0] i_tp_data,
    output int          o_errors
);

  localparam logic [31:0] IDLE_WORD = 32'h8FFF_FFFF;
  localparam int DETAILED_REPORTS = 8;
  localparam int PROGRESS_WORDS = 10000;

  // Bunch edges after i_rst_n falls before the link must send the idle word
  localparam int RESET_GRACE = 4;

  typedef string tokens_t[$];

  // Expected words of each link bunch that does not send the idle word
  int line_described[int];
  int line_first[int];
  int line_count[int];
  int line_group[int];
  logic [31:0] line_words[$];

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
    string token = "";
    for (int index = 0; index < text.len(); index++) begin
      // Compare with the codes of space, tab, line feed and carriage return
      if (text[index] inside {8'd32, 8'd9, 8'd10, 8'd13}) begin
        if (token.len() > 0) tokens.push_back(token);
        token = "";
      end else begin
        token = {token, string'(text[index])};
      end
    end
    if (token.len() > 0) tokens.push_back(token);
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
    $display("tb_tp_rx: %0d link bunches with data, %0d groups, %0d counter reads expected", line_count.size(),
             group_kind.size(), counter_start.size());
    return line_count.size();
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
  endfunction

  // Start again after an external reset, because the stimulus is replayed from bunch 0
  function automatic void restart();
    forget();
    replay_pending = 1'b1;
  endfunction

  function automatic string expected_text(int bunch);
    string text = "";
    if (!line_count.exists(bunch)) return $sformatf("%08x (idle)", IDLE_WORD);
    for (int index = 0; index < line_count[bunch]; index++)
      text = {text, index == 0 ? "" : " or ", $sformatf("%08x", line_words[line_first[bunch]+index])};
    return text;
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
    int count = line_count.exists(bunch) ? line_count[bunch] : 1;
    bit fits[] = new[count];
    bit found = 1'b0;
    for (int index = 0; index < count; index++) begin
      logic [31:0] want = line_count.exists(bunch) ? line_words[line_first[bunch]+index] : IDLE_WORD;
      fits[index] = word === want;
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
                 line_count.exists(bunch) ? $sformatf(", describing bunch %0d", line_described[bunch]) : "");
        $display("  expected: %s", expected_text(bunch));
        $display("  seen:     %08x", word);
      end else begin
        $display("ERROR %0t bunch %0d: link word %08x differs", $realtime, bunch, word);
      end
      return;
    end
    choose(bunch, line_count.exists(bunch) ? line_group[bunch] : -1, fits);
    count_cover(bunch, word);
    if (words_checked % PROGRESS_WORDS == 0 && data_words + error_words > 0)
      $display("%0t bunch %0d: %0d link words checked, %0d data, %0d error, %0d idle", $realtime, bunch,
               words_checked, data_words, error_words, idle_words);
  endfunction

  // Count the cover points of one checked word
  function automatic void count_cover(int bunch, logic [31:0] word);
    bit alternative;
    int group;
    if (!line_count.exists(bunch)) return;
    group = line_group[bunch];
    alternative = word !== line_words[line_first[bunch]];
    if (word[31] && word[27:0] != '0 && word !== IDLE_WORD) lost_flagged++;
    for (int field = 0; field < 4; field++) if (word[7*field+:7] == 7'h5F) sum_saturated++;
    if (group >= 0 && group_kind[group] == "same") edge_window++;
    if (group >= 0 && group_kind[group] == "window" && alternative) begin
      if (word === IDLE_WORD) idle_after_reset++;
      else missing_words++;
    end
    if (line_described[bunch] <= last_described) latency_grown++;
    last_described = line_described[bunch];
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
