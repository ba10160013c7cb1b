// Chain readout testbench

`timescale 1ns / 1ps

module tb_dchain;
  import gr_pkg::*;

  localparam int FIFO_DEPTH = UPLINK_FIFO_DEPTH;
  localparam int SYNC_DELAY = 2;
  localparam int WORDS_PER_COLUMN = 1 + 2 * TRAIN_CHANNELS;
  localparam int FULL_BITS = 18736;
  localparam int LIMIT_4MS = 20000;
  localparam int SHORTEST = CHAIN_WORD_W + CHAIN_EOE_W + 2;
  localparam int DROP_BOUND = 24;
  localparam int READ_BUFFER = 4;
  localparam logic [7:0] CHIP_ID = 8'h5A;

  // DUT ports
  logic clk;
  logic rst_n;
  logic hard_rst_n;
  logic start_readout;
  logic map_valid;
  logic map_lost;
  train_num_t train_num;
  logic [15:0] hold_limit;
  logic hold;
  logic cut;
  logic sreset_done;
  logic u_valid;
  logic u_ready;
  upw_t u_data;
  logic dout;
  logic dout_oe;
  logic end_readout;
  logic token;
  logic token_wrong;
  logic idle;
  logic dropping;
  logic cnt_trunc;
  logic cnt_lost_valid;
  logic [15:0] cnt_lost_count;

  gr_dchain u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_hard_rst_n    (hard_rst_n),
      .i_chip_id       (CHIP_ID),
      .i_start_readout (start_readout),
      .i_map_valid     (map_valid),
      .i_map_lost      (map_lost),
      .i_train_num     (train_num),
      .i_hold_limit    (hold_limit),
      .i_hold          (hold),
      .i_cut           (cut),
      .i_sreset_done   (sreset_done),
      .i_u_valid       (u_valid),
      .o_u_ready       (u_ready),
      .i_u_data        (u_data),
      .o_dout          (dout),
      .o_dout_oe       (dout_oe),
      .o_end_readout   (end_readout),
      .o_token         (token),
      .o_token_wrong   (token_wrong),
      .o_idle          (idle),
      .o_dropping      (dropping),
      .o_cnt_trunc     (cnt_trunc),
      .o_cnt_lost_valid(cnt_lost_valid),
      .o_cnt_lost_count(cnt_lost_count)
  );

  // Bunch clock, 5 MHz
  initial begin
    clk = 1'b0;
    forever #100 clk = !clk;
  end

  int errors;
  int cycle;
  string test;

  function automatic void fail(string message);
    errors++;
    $error("tb_dchain: cycle %0d: %s", cycle, message);
  endfunction

  // ---------------------------------------------------------------------------
  // Map written by the core, and the uplink FIFO between them

  upw_t map_words[$];
  int map_ncol;
  gain_mode_e map_mode;
  chain_eoe_t map_eoe;
  int maps_made;
  int produce_from;
  int produced;
  int produce_limit;
  bit producing;
  upw_t fifo[$];
  int fifo_time[$];
  bit quiesce;
  int popped;
  int header_written;
  upw_t last_popped;
  int last_pop_edge;
  int drop_pops;

  // ---------------------------------------------------------------------------
  // End of a cut map in the core. With mend set, the core sees o_dropping
  // through two flops. At its rise it issues no further map word and places
  // one short eof word behind the words already issued, which are those in the
  // FIFO and up to READ_BUFFER more. A rise once the map's own eof is issued
  // changes nothing. Words held back by produce_limit were never read, so they
  // are not in the read buffer.

  typedef enum {
    END_NONE,
    END_SHORT,
    END_KEPT,
    END_IDLE
  } map_end_e;

  localparam upw_t SHORT_EOF = '{sof: 1'b0, eof: 1'b1, data: '0};

  bit mend;
  bit [2:0] drop_sync;
  map_end_e map_end;
  upw_t map_end_word;
  int map_end_issued;

  // Cut the map being written, keeping the read buffer ahead of the short word
  function automatic void end_cut_map();
    int issued;
    if (!producing || cycle < produce_from) begin
      map_end = END_IDLE;
      return;
    end
    issued = produced + READ_BUFFER;
    if (issued > produce_limit) issued = produce_limit;
    map_end_issued = issued;
    if (issued >= map_words.size()) begin
      map_end = END_KEPT;
      map_end_word = map_words[map_words.size()-1];
      return;
    end
    while (map_words.size() > issued) void'(map_words.pop_back());
    map_words.push_back(SHORT_EOF);
    produce_limit = map_words.size();
    map_end = END_SHORT;
    map_end_word = SHORT_EOF;
  endfunction

  // Build a map of ncol columns in the order of the FIFO table
  function automatic void make_map(int ncol);
    chain_header_t header;
    chain_bcid_t bcid;
    chain_data_t data;
    upw_t word;
    int words;
    map_words.delete();
    map_ncol = ncol;
    header = '{marker: CHAIN_START_MARKER, ncol: CHAIN_NCOL_W'(ncol), chip_id: 8'h00};

    // Set one or both fault flags in every map, so a record closed early shows them cleared
    map_eoe = '{
        marker: CHAIN_EOE_MARKER,
        conv_fault: maps_made % 3 != 2,
        ped_stale: maps_made % 3 != 1,
        truncated: 1'b0,
        no_map: 1'b0,
        soft_reset: 1'b0,
        saturated: 1'($urandom_range(0, 1)),
        hit_count: MAP_HITCNT_W'($urandom),
        train: train_num
    };
    word = '{sof: 1'b1, eof: 1'b0, data: word_t'(header)};
    map_words.push_back(word);
    word = '{sof: 1'b0, eof: ncol == 0, data: word_t'(map_eoe)};
    map_words.push_back(word);
    for (int column = 0; column < ncol; column++) begin
      bcid = '{wrap: WRAP_W'($urandom), bcid: BCID_W'($urandom)};
      map_words.push_back('{sof: 1'b0, eof: 1'b0, data: word_t'(bcid)});
    end

    // Give each map the next gain mode, which its time and charge words carry to the line. The
    // first map takes LOW, so that a run with a single map sets both bits.
    map_mode = gain_mode_e'((maps_made + 3) % 4);
    words = ncol * 2 * TRAIN_CHANNELS;
    for (int index = 0; index < words; index++) begin
      data = '{
          gain_mode: map_mode,
          hit: 1'($urandom),
          gain: 1'($urandom),
          code: CODE_W'($urandom)
      };
      map_words.push_back('{sof: 1'b0, eof: index == words - 1, data: word_t'(data)});
    end
    produced = 0;
    produce_limit = map_words.size();
    maps_made++;
  endfunction

  // Map word k of the record (BCIDs first, then the column data)
  function automatic logic [CHAIN_WORD_W-1:0] map_word(int index);
    return map_words[2+index].data[CHAIN_WORD_W-1:0];
  endfunction

  function automatic int visible_count();
    int count = 0;
    foreach (fifo_time[index]) if (cycle - fifo_time[index] >= SYNC_DELAY) count++;
    return count;
  endfunction

  // Drive the FIFO read side between edges
  always @(negedge clk) begin
    u_valid = !quiesce && visible_count() > 0;
    u_data  = (fifo.size() > 0) ? fifo[0] : '0;
  end

  // Pop and refill at each edge; the core fills four words per bunch clock
  always @(posedge clk) begin
    sample_drop_inputs();
    cycle <= cycle + 1;
    if (u_ready) begin
      if (!u_valid) fail("read from an empty FIFO");
      else begin
        last_popped   = fifo[0];
        last_pop_edge = cycle + 1;
        if (dropping) drop_pops++;
        void'(fifo.pop_front());
        void'(fifo_time.pop_front());
        popped++;
      end
    end

    // Core sight of the drop
    drop_sync = {drop_sync[1:0], dropping};
    if (mend && drop_sync[1] && !drop_sync[2]) end_cut_map();

    if (cut) begin
      fifo.delete();
      fifo_time.delete();
      producing = 1'b0;
    end else if (producing && cycle >= produce_from) begin
      for (int count = 0; count < 4; count++) begin
        if (fifo.size() < FIFO_DEPTH && produced < produce_limit) begin
          if (produced == 0) header_written = cycle;
          fifo.push_back(map_words[produced]);
          fifo_time.push_back(cycle);
          produced++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Train sequencer: the map is valid until the token takes it or a soft
  // reset loses it. As at the end of CONVERSION, the map is offered from the
  // bunch clock after the first one without a drop.

  bit map_present;
  bit map_converted;

  always @(posedge clk) begin
    if (token && map_valid) map_present <= 1'b0;
    if (sreset_done && map_present) begin
      map_present <= 1'b0;
      map_lost <= 1'b1;
    end
    map_converted <= map_present && (map_converted || !dropping);
  end

  always @(negedge clk) map_valid = map_present && map_converted;

  // ---------------------------------------------------------------------------
  // Soft-reset handshake with the phases of the crossings

  int hold_at;

  task automatic soft_reset(bit bunch, bit now);
    if (!now) @(negedge clk);
    hold = 1'b1;
    hold_at = cycle;
    if (bunch) begin
      do @(negedge clk); while (!idle);
    end
    quiesce = 1'b1;
    repeat (2) @(negedge clk);
    cut = 1'b1;
    if (bunch) rst_n = 1'b0;
    repeat (2) @(negedge clk);
    cut = 1'b0;
    quiesce = 1'b0;
    rst_n = 1'b1;
    hold = 1'b0;
    sreset_done = 1'b1;
    @(negedge clk);
    sreset_done = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Expected drop of a cut map
  // A drop starts as the line of a map record is released before the word with
  // eof was read. It ends with the read of that word, at the next header once
  // the cut map's own header has been read, or with a soft reset. A soft reset
  // during the record has already cleared the rest of the map, header
  // included, so no drop starts then.

  bit drop_expected;
  bit drop_header;
  bit drop_mismatch;
  bit record_map;
  bit record_header;
  bit record_eof;
  bit record_cleared;
  bit cycle_token;
  bit cycle_map;
  bit cycle_clear;
  bit cycle_head;
  bit cycle_pop_sof;
  bit cycle_pop_eof;
  int drops_seen;
  int drop_release;
  int drop_end_edge;
  bit drop_end_popped;
  upw_t drop_end_word;
  bit last_dropping;

  // Take the inputs of the cycle that the edge ends, before the FIFO moves
  function automatic void sample_drop_inputs();
    cycle_token = token;
    cycle_map = map_valid;
    cycle_clear = cut || !rst_n;
    cycle_head = u_valid && u_data.sof;
    cycle_pop_sof = u_ready && u_valid && u_data.sof;
    cycle_pop_eof = u_ready && u_valid && u_data.eof;
  endfunction

  // Step the expected drop over one edge
  function automatic void drop_step(bit released);
    bit active;
    active = drop_expected;
    if (cycle_token) begin
      record_map = cycle_map;
      record_header = 1'b0;
      record_eof = 1'b0;
      record_cleared = 1'b0;
    end
    if (active) begin
      if (cycle_clear || cycle_pop_eof || (cycle_head && drop_header)) drop_expected = 1'b0;
      if (cycle_pop_sof) drop_header = 1'b1;
    end else begin
      if (cycle_pop_sof) record_header = 1'b1;
      if (cycle_pop_eof) record_eof = 1'b1;
      if (cycle_clear) record_cleared = 1'b1;
      if (released && record_map && !record_eof && !record_cleared && !cycle_clear) begin
        drop_expected = 1'b1;
        drop_header   = record_header;
        drops_seen++;
        drop_release = cycle;
        drop_end_edge = -1;
        drop_pops = 0;
      end
    end
  endfunction

  // Compare the drop output, once per stretch of mismatch
  function automatic void check_dropping_output();
    if (dropping !== drop_expected) begin
      if (!drop_mismatch) fail($sformatf("o_dropping is %b, expected %b", dropping, drop_expected));
      drop_mismatch = 1'b1;
    end else begin
      drop_mismatch = 1'b0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Line monitor

  bit line_bits[$];
  int token_edge;
  int end_edge;
  int release_edge;
  int records;
  int wrong_tokens;
  int trunc_pulses;
  int lost_pulses;
  int trunc_edge;
  int lost_edge;
  bit last_oe;

  always @(posedge clk) begin
    #1;
    if (dout_oe) line_bits.push_back(dout);
    if (last_oe && !dout_oe) release_edge = cycle;
    if (end_readout) begin
      if (end_edge >= 0) fail("second end-readout for one token");
      end_edge = cycle;
      if (dout_oe) fail("end-readout while driving");
      if (release_edge != cycle - 1) fail("end-readout not one bunch clock after the release");
    end
    if (token_wrong) wrong_tokens++;
    if (cnt_trunc) begin
      trunc_pulses++;
      trunc_edge = cycle;
    end
    if (cnt_lost_valid) begin
      lost_pulses++;
      lost_edge = cycle;
      if (cnt_lost_count !== 16'd1)
        fail($sformatf("lost-map count %0d, expected 1", cnt_lost_count));
    end
    drop_step(last_oe && !dout_oe);
    check_dropping_output();
    if (last_dropping && !dropping) begin
      drop_end_edge = cycle;
      drop_end_popped = last_pop_edge == cycle;
      drop_end_word = last_popped;
    end
    last_dropping = dropping;
    last_oe = dout_oe;
  end

  // The token pulse is seen before the edge that ends its cycle
  always @(posedge clk) begin
    if (token && token_edge < 0) token_edge = cycle;
  end

  // ---------------------------------------------------------------------------
  // Expected record from the specification

  bit expect_bits  [$];
  bit expect_trunc;
  bit expect_lost;

  task automatic push_word(logic [31:0] word, int width);
    for (int index = width - 1; index >= 0; index--) expect_bits.push_back(word[index]);
  endtask

  // sent map words, header read in time, end of event read, flags
  task automatic expect_record(bit nomap, bit head_ok, int sent, bit eoe_ok, bit soft_flag);
    chain_header_t header;
    chain_eoe_t eoe;
    int total;
    expect_bits.delete();
    total = nomap ? 0 : map_ncol * WORDS_PER_COLUMN;
    header = '{
        marker: CHAIN_START_MARKER,
        ncol: (nomap || !head_ok) ? '0 : CHAIN_NCOL_W'(map_ncol),
        chip_id: CHIP_ID
    };
    push_word(32'(header), CHAIN_WORD_W);
    for (int index = 0; index < sent; index++) push_word(32'(map_word(index)), CHAIN_WORD_W);
    if (!nomap && eoe_ok) eoe = map_eoe;
    else
      eoe = '{
          marker: CHAIN_EOE_MARKER,
          conv_fault: 1'b0,
          ped_stale: 1'b0,
          truncated: 1'b0,
          no_map: nomap,
          soft_reset: 1'b0,
          saturated: 1'b0,
          hit_count: '0,
          train: train_num
      };
    eoe.truncated  = !nomap && (!head_ok || sent < total);
    eoe.soft_reset = eoe.soft_reset || soft_flag;
    push_word(32'(eoe), CHAIN_EOE_W);

    // CNT_TRUNCATED and CNT_SRESET_LOST pulses, at the release of the line
    expect_trunc = eoe.truncated;
    expect_lost  = eoe.no_map && eoe.soft_reset;
  endtask

  // Map words that the hold limit lets out: word k starts at 17 + 16 k and
  // needs 49 more bunch clocks to the end-readout pulse
  function automatic int fit_words(int limit, int total);
    int count = 0;
    if (limit < SHORTEST) limit = SHORTEST;
    while (count < total && 17 + CHAIN_WORD_W * count + 49 <= limit) count++;
    return count;
  endfunction

  // Map words sent before a soft reset seen H bunch clocks after the token
  function automatic int words_before(int seen, int total);
    int count = 0;
    while (count < total && seen >= CHAIN_WORD_W + CHAIN_WORD_W * count) count++;
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // One readout

  task automatic give_token();
    token_edge = -1;
    end_edge = -1;
    release_edge = -1;
    trunc_pulses = 0;
    lost_pulses = 0;
    trunc_edge = -1;
    lost_edge = -1;
    line_bits.delete();
    @(negedge clk);
    start_readout = 1'b1;
    @(negedge clk);
    @(negedge clk);
    start_readout = 1'b0;
  endtask

  task automatic wait_end(int timeout);
    int waited = 0;
    while (end_edge < 0 && waited < timeout) begin
      @(posedge clk);
      waited++;
    end
    #2;
    if (end_edge < 0) fail($sformatf("no end-readout within %0d bunch clocks", timeout));
  endtask

  task automatic compare(string what);
    int length;
    length = line_bits.size();
    if (length != expect_bits.size())
      fail($sformatf("%s: record of %0d bits, expected %0d", what, length, expect_bits.size()));
    for (int index = 0; index < length && index < expect_bits.size(); index++) begin
      if (line_bits[index] !== expect_bits[index]) begin
        fail($sformatf(
             "%s: bit %0d is %b, expected %b", what, index, line_bits[index], expect_bits[index]));
        break;
      end
    end
    check_pulse(what, "truncated", trunc_pulses, trunc_edge, expect_trunc);
    check_pulse(what, "lost-map", lost_pulses, lost_edge, expect_lost);
    records++;
    $display("tb_dchain: %s: %0d bits, gain mode %0d, end-readout %0d bunch clocks after the token",
             what, length, map_mode, end_edge - token_edge);
  endtask

  // One counter pulse per record that needs it, in the bunch clock the line is released
  task automatic check_pulse(string what, string name, int pulses, int edge_seen, bit expected);
    if (pulses != int'(expected))
      fail($sformatf("%s: %0d %s pulses, expected %0d", what, pulses, name, expected));
    else if (expected && edge_seen != release_edge)
      fail($sformatf(
           "%s: %s pulse at %0d, line released at %0d", what, name, edge_seen, release_edge));
  endtask

  // Let the unit drop what is left of a cut map, then check the FIFO is empty
  task automatic check_drained(string what);
    int waited = 0;
    while ((fifo.size() != 0 || (producing && produced < map_words.size())) &&
           waited < map_words.size() + 100) begin
      @(posedge clk);
      waited++;
    end
    repeat (4) @(posedge clk);
    #2;
    if (producing && produced < map_words.size())
      fail($sformatf("%s: the core could not finish writing the map", what));
    if (fifo.size() != 0) fail($sformatf("%s: %0d words left in the FIFO", what, fifo.size()));
  endtask

  task automatic load_map(int ncol, int late);
    make_map(ncol);
    fifo.delete();
    fifo_time.delete();
    producing = 1'b1;
    produce_from = cycle + late;
    map_present = 1'b1;
    map_lost = 1'b0;
    if (late == 0) repeat (4) @(negedge clk);
  endtask

  // Map record with an optional hold limit and soft reset
  task automatic map_case(string what, int ncol, int limit, int reset_kind, int reset_at);
    int total;
    int sent;
    int seen;
    bit soft_flag;
    total = ncol * WORDS_PER_COLUMN;
    hold_limit = 16'(limit);
    load_map(ncol, 0);
    seen = 1 << 30;
    fork
      give_token();
      if (reset_kind != 0) begin
        wait (token_edge >= 0);
        @(negedge clk);
        while (cycle < token_edge + reset_at) @(negedge clk);
        soft_reset(reset_kind == 1, 1'b1);
        seen = hold_at - token_edge;
      end
    join
    wait_end(LIMIT_4MS + 100);
    sent = fit_words(limit, total);
    if (words_before(seen, total) < sent) sent = words_before(seen, total);
    soft_flag = seen < 17 + CHAIN_WORD_W * sent;
    expect_record(1'b0, 1'b1, sent, seen > 1, soft_flag);
    compare(what);
    if (end_edge - token_edge > ((limit < SHORTEST) ? SHORTEST : limit))
      fail($sformatf("%s: end-readout after the hold limit", what));
    check_drained(what);
  endtask

  // ---------------------------------------------------------------------------
  // Cases

  task automatic full_map();
    int length;
    map_case("full map", TRAIN_COLUMNS, LIMIT_4MS, 0, 0);
    length = line_bits.size();
    if (length != FULL_BITS)
      fail($sformatf("full map is %0d bits, expected %0d", length, FULL_BITS));
    if (end_edge - token_edge > LIMIT_4MS)
      fail($sformatf("full map takes %0d bunch clocks, above 4 ms", end_edge - token_edge));
    $display(
        "tb_dchain: full map %0d bits, token to end-readout %0d bunch clocks (%0.3f ms at 5 MHz)",
        length, end_edge - token_edge, (end_edge - token_edge) / 5000.0);
  endtask

  // No-map record, with a core soft reset reset_at bunch clocks after the token unless negative
  task automatic no_map_case(string what, bit lost, int reset_at);
    int seen;
    load_map(0, 0);
    producing = 1'b0;
    fifo.delete();
    fifo_time.delete();
    map_present = 1'b0;
    map_lost = lost;
    seen = 1 << 30;
    fork
      give_token();
      if (reset_at >= 0) begin
        wait (token_edge >= 0);
        @(negedge clk);
        while (cycle < token_edge + reset_at) @(negedge clk);
        soft_reset(1'b0, 1'b1);
        seen = hold_at - token_edge;
      end
    join
    wait_end(200);
    expect_record(1'b1, 1'b0, 0, 1'b0, lost || seen < 17);
    compare(what);
  endtask

  // Soft reset raised with the token: the token waits for the handshake and
  // finds the map lost
  task automatic reset_at_token(string what, bit bunch);
    load_map(2, 0);
    fork
      give_token();
      soft_reset(bunch, 1'b0);
    join
    wait_end(400);
    expect_record(1'b1, 1'b0, 0, 1'b0, 1'b1);
    compare(what);
    if (popped != 0)
      fail($sformatf("%s: %0d words read from a map lost to the reset", what, popped));
  endtask

  // The map reaches the FIFO read side a few bunch clocks after the token
  task automatic late_case(string what, int late, bit head_ok);
    int sent;
    hold_limit = 16'(LIMIT_4MS);
    make_map(1);
    fifo.delete();
    fifo_time.delete();
    map_present = 1'b1;
    map_lost = 1'b0;
    producing = 1'b1;
    produce_from = cycle + late - 1;
    give_token();
    wait_end(3000);
    sent = head_ok ? WORDS_PER_COLUMN : 0;
    expect_record(1'b0, head_ok, sent, head_ok, 1'b0);
    compare(what);
    check_drained(what);
  endtask

  // Hold map word `sent` back until `resume` bunch clocks after it was due.
  // The record closes as at the hold limit, and the rest of the map is dropped.
  task automatic underrun_case(string what, int ncol, int sent, int resume);
    int due;
    hold_limit = 16'(LIMIT_4MS);
    make_map(ncol);
    produce_limit = 2 + sent;
    fifo.delete();
    fifo_time.delete();
    map_present = 1'b1;
    map_lost = 1'b0;
    producing = 1'b1;
    produce_from = cycle;
    repeat (4) @(negedge clk);
    fork
      give_token();
      begin
        wait (token_edge >= 0);
        due = token_edge + 17 + CHAIN_WORD_W * sent;
        @(negedge clk);
        while (cycle < due + resume) @(negedge clk);
        produce_limit = map_words.size();
      end
    join
    wait_end(LIMIT_4MS + 100);
    expect_record(1'b0, 1'b1, sent, 1'b1, 1'b0);
    compare(what);
    if (end_edge - token_edge != line_bits.size() + 2)
      fail($sformatf("%s: end-readout %0d bunch clocks after the token for %0d bits", what,
                     end_edge - token_edge, line_bits.size()));
    check_drained(what);
  endtask

  // A second rise of the token while the record goes out
  task automatic token_while_holding();
    int wrong_before;
    wrong_before = wrong_tokens;
    hold_limit   = 16'(LIMIT_4MS);
    load_map(1, 0);
    fork
      give_token();
      begin
        repeat (40) @(negedge clk);
        start_readout = 1'b1;
        repeat (2) @(negedge clk);
        start_readout = 1'b0;
      end
    join
    wait_end(3000);
    expect_record(1'b0, 1'b1, WORDS_PER_COLUMN, 1'b1, 1'b0);
    compare("token while holding");
    if (wrong_tokens != wrong_before + 1)
      fail($sformatf("%0d wrong tokens counted, expected 1", wrong_tokens - wrong_before));
  endtask

  // ---------------------------------------------------------------------------
  // Tokens while the rest of a cut map is dropped

  // Map record closed by the hold limit, which leaves most of the map to drop
  task automatic cut_map(string what, int ncol, int limit);
    int total;
    int sent;
    total = ncol * WORDS_PER_COLUMN;
    hold_limit = 16'(limit);
    load_map(ncol, 0);
    give_token();
    wait_end(LIMIT_4MS + 100);
    sent = fit_words(limit, total);
    expect_record(1'b0, 1'b1, sent, 1'b1, 1'b0);
    compare(what);
    if (sent >= total) fail($sformatf("%s: the hold limit leaves the map whole", what));
  endtask

  // Check that words of the cut map are still to be read, as the case needs
  task automatic check_dropping(string what);
    if (produced >= map_words.size())
      fail($sformatf("%s: the cut map is no longer dropped", what));
  endtask

  // No-map record of a chip without a converted map
  task automatic no_map_token(string what, bit lost);
    check_dropping(what);
    map_present = 1'b0;
    map_lost = lost;
    give_token();
    wait_end(200);
    expect_record(1'b1, 1'b0, 0, 1'b0, lost);
    compare(what);
  endtask

  // No-map record of a token kept through a soft-reset handshake, which
  // empties the FIFO and ends the drop
  task automatic kept_token(string what, bit bunch);
    check_dropping(what);
    map_present = 1'b0;
    map_lost = 1'b0;
    fork
      give_token();
      soft_reset(bunch, 1'b0);
    join
    wait_end(400);
    expect_record(1'b1, 1'b0, 0, 1'b0, 1'b0);
    compare(what);
  endtask

  // Write the next map behind the previous one, which the core must have
  // written whole first
  task automatic queue_map(string what, int ncol);
    int waited = 0;
    while (producing && produced < map_words.size() && waited < map_words.size() + 100) begin
      @(negedge clk);
      waited++;
    end
    if (producing && produced < map_words.size()) begin
      fail($sformatf(
           "%s: the core could not finish writing the cut map (%0d of %0d words, %0d in the FIFO)",
           what, produced, map_words.size(), fifo.size()));
      fifo.delete();
      fifo_time.delete();
    end
    hold_limit = 16'(LIMIT_4MS);
    make_map(ncol);
    producing = 1'b1;
    produce_from = cycle;
    map_present = 1'b1;
    map_lost = 1'b0;
  endtask

  // Number of words ahead of the next map's header in the FIFO
  function automatic int words_ahead();
    foreach (fifo[index]) if (fifo[index].sof) return index;
    return fifo.size();
  endfunction

  // Token once the next map's header is at the read side; the map goes out whole
  task automatic whole_map(string what);
    int waited = 0;
    hold_limit = 16'(LIMIT_4MS);
    while (!(visible_count() > 0 && fifo[0].sof) && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    if (!(visible_count() > 0 && fifo[0].sof))
      fail($sformatf("%s: the header never reached the read side (%0d words ahead of it)", what,
                     words_ahead()));
    give_token();
    wait_end(LIMIT_4MS + 100);
    expect_record(1'b0, 1'b1, map_ncol * WORDS_PER_COLUMN, 1'b1, 1'b0);
    compare(what);
    check_drained(what);
  endtask

  // Next map written while the tail of the cut one is still ahead of its
  // header. The map is offered only once the drop has ended, and the token
  // comes at once; the header is then the next word and the map goes out whole.
  task automatic map_behind_drop(string what);
    int ahead;
    int waited = 0;
    hold_limit = 16'(LIMIT_4MS);
    ahead = words_ahead();
    if (ahead < 8) fail($sformatf("%s: only %0d words ahead of the header", what, ahead));
    if (!dropping) fail($sformatf("%s: no drop in progress", what));
    while (!map_valid && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    if (!map_valid) fail($sformatf("%s: the map was never offered", what));
    else if (words_ahead() != 0)
      fail($sformatf("%s: map offered with %0d words ahead of its header", what, words_ahead()));
    $display("tb_dchain: %s: map offered %0d bunch clocks after the core wrote it", what, waited);
    give_token();
    wait_end(LIMIT_4MS + 100);
    expect_record(1'b0, 1'b1, map_ncol * WORDS_PER_COLUMN, 1'b1, 1'b0);
    compare(what);
    check_drained(what);
  endtask

  // Token in CONVERSION while the cut map is dropped: the next map is not yet
  // offered, so the record has no map, and the map is offered after the drop
  task automatic token_before_offer(string what);
    if (!dropping) fail($sformatf("%s: no drop in progress", what));
    if (map_valid) fail($sformatf("%s: map offered during the drop", what));
    give_token();
    wait_end(200);
    expect_record(1'b1, 1'b0, 0, 1'b0, 1'b0);
    compare(what);
    if (!map_valid) fail($sformatf("%s: map not offered after the drop", what));
  endtask

  // ---------------------------------------------------------------------------
  // Drops that the core ends with a short eof word

  // Clear the result of the last drop before a new record
  function automatic void clear_drop_end();
    map_end = END_NONE;
    drop_release = -1;
    drop_end_edge = -1;
    drop_end_popped = 1'b0;
  endfunction

  // Wait until the core has seen the drop and ended the cut map
  task automatic wait_map_end(string what);
    int waited = 0;
    while (map_end == END_NONE && waited < 10) begin
      @(negedge clk);
      waited++;
    end
    if (map_end == END_NONE) fail($sformatf("%s: the core never saw the drop", what));
  endtask

  // Map record cut by the hold limit, with the core ending the map
  task automatic short_cut(string what, int ncol, int limit);
    clear_drop_end();
    cut_map(what, ncol, limit);
    wait_map_end(what);
  endtask

  // Map record whose header reaches the read side at edge `late`. Start just
  // after a rising edge, as the late-word cases do, so that the write lands at
  // the edge intended.
  task automatic short_late(string what, int ncol, int late);
    int arrival;
    clear_drop_end();
    hold_limit = 16'(LIMIT_4MS);
    @(posedge clk);
    #2;
    make_map(ncol);
    fifo.delete();
    fifo_time.delete();
    map_present = 1'b1;
    map_lost = 1'b0;
    producing = 1'b1;
    produce_from = cycle + late - 1;
    header_written = -1;
    give_token();
    wait_end(3000);
    arrival = header_written + SYNC_DELAY - token_edge;
    if (arrival != late)
      fail($sformatf("%s: header at the read side at edge %0d, expected %0d", what, arrival, late));
    expect_record(1'b0, 1'b0, 0, 1'b0, 1'b0);
    compare(what);
    wait_map_end(what);
  endtask

  // No-map record while the cut map is dropped
  task automatic short_no_map(string what, bit lost);
    if (!dropping) fail($sformatf("%s: no drop in progress", what));
    map_present = 1'b0;
    map_lost = lost;
    give_token();
    wait_end(200);
    expect_record(1'b1, 1'b0, 0, 1'b0, lost);
    compare(what);
  endtask

  // Check that the drop ended at the last word the core wrote for the cut map,
  // within the bound after the release, and left the next header first
  task automatic check_short_drop(string what, map_end_e expected);
    int waited = 0;
    while (dropping && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    if (map_end != expected)
      fail($sformatf("%s: the core ended the map as %s, expected %s", what, map_end.name(),
                     expected.name()));
    if (drop_release < 0) fail($sformatf("%s: no drop started", what));
    else if (drop_end_edge < 0) fail($sformatf("%s: the drop never ended", what));
    else begin
      if (drop_end_edge - drop_release > DROP_BOUND)
        fail($sformatf("%s: drop ended %0d bunch clocks after the release, bound %0d", what,
                       drop_end_edge - drop_release, DROP_BOUND));
      if (!drop_end_popped || drop_end_word !== map_end_word)
        fail($sformatf("%s: drop ended at word %h, expected %h", what, drop_end_word,
                       map_end_word));
    end
    if (words_ahead() != 0)
      fail($sformatf("%s: %0d words left ahead of the next header", what, words_ahead()));
    $display("tb_dchain: %s: %s after %0d words, %0d words dropped, drop over at release + %0d",
             what, map_end.name(), map_end_issued, drop_pops, drop_end_edge - drop_release);
  endtask

  // Next map written behind the cut one, offered after the drop and sent whole
  task automatic map_after_short(string what, map_end_e expected, int ncol);
    queue_map(what, ncol);
    check_short_drop(what, expected);
    offered_map(what);
  endtask

  // ---------------------------------------------------------------------------
  // Core soft reset of a map record whose header has not been read

  // Offer a map of four columns and start writing its words into the FIFO
  // `late` bunch clocks from now
  task automatic late_map(int late);
    hold_limit = 16'(LIMIT_4MS);
    @(negedge clk);
    make_map(4);
    fifo.delete();
    fifo_time.delete();
    map_present = 1'b1;
    map_lost = 1'b0;
    producing = 1'b1;
    produce_from = cycle + late;
    header_written = -1;
  endtask

  // Write the header to reach the read side `late` bunch clocks after edge 0,
  // and raise the hold of a core soft reset in the bunch clock after edge 0,
  // which closes the record before it can take the header. The token is taken
  // at the second edge after the first negedge here.
  task automatic reset_before_header(string what, int late);
    int arrival;
    late_map(late);
    fork
      give_token();
      begin
        wait (token_edge >= 0);
        @(negedge clk);
        soft_reset(1'b0, 1'b1);
      end
    join
    wait_end(400);
    arrival = header_written + SYNC_DELAY - token_edge;
    $display("tb_dchain: %s: header at the read side at edge %0d, hold seen at edge %0d", what,
             arrival, hold_at - token_edge);
    if (arrival != late)
      fail($sformatf("%s: header at the read side at edge %0d, expected %0d", what, arrival, late));
    if (hold_at - token_edge != 1)
      fail($sformatf("%s: hold seen at edge %0d, expected 1", what, hold_at - token_edge));
    expect_record(1'b0, 1'b0, 0, 1'b0, 1'b1);
    compare(what);
    check_drained(what);
  endtask

  // Write the header three bunch clocks late, so that the record closes
  // without it, and raise a core soft reset during the end-of-event word,
  // which that word ignores
  task automatic reset_in_late_eoe(string what, int reset_at);
    int arrival;
    late_map(3);
    fork
      give_token();
      begin
        wait (token_edge >= 0);
        @(negedge clk);
        while (cycle < token_edge + reset_at) @(negedge clk);
        soft_reset(1'b0, 1'b1);
      end
    join
    wait_end(400);
    arrival = header_written + SYNC_DELAY - token_edge;
    if (arrival != 3)
      fail($sformatf("%s: header at the read side at edge %0d, expected 3", what, arrival));
    expect_record(1'b0, 1'b0, 0, 1'b0, 1'b0);
    compare(what);
    check_drained(what);
  endtask

  // Run a core soft reset with the chip idle, which ends any drop in progress
  task automatic idle_reset();
    soft_reset(1'b0, 1'b0);
    repeat (2) @(negedge clk);
    if (dropping) fail("drop still in progress after a core soft reset");
  endtask

  // Give the token once the map is offered and its header is at the read side
  task automatic offered_map(string what);
    int waited = 0;
    int popped_before;
    popped_before = popped;
    while (!map_valid && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    if (!map_valid) fail($sformatf("%s: the map was never offered", what));
    if (popped != popped_before)
      fail($sformatf("%s: %0d of %0d map words read before the token", what, popped - popped_before,
                     map_words.size()));
    whole_map(what);
  endtask

  // ---------------------------------------------------------------------------
  // Run

  int watchdog;

  initial begin
    errors = 0;
    records = 0;
    wrong_tokens = 0;
    trunc_pulses = 0;
    lost_pulses = 0;
    maps_made = 0;
    popped = 0;
    drops_seen = 0;
    drop_expected = 1'b0;
    mend = 1'b0;
    last_dropping = 1'b0;
    clear_drop_end();
    record_map = 1'b0;
    record_cleared = 1'b0;
    cycle = 0;
    rst_n = 1'b0;
    hard_rst_n = 1'b0;
    start_readout = 1'b0;
    map_present = 1'b0;
    map_lost = 1'b0;
    train_num = TRAIN_NUM_W'(14'h2A5);
    hold_limit = 16'(LIMIT_4MS);
    hold = 1'b0;
    cut = 1'b0;
    sreset_done = 1'b0;
    quiesce = 1'b0;
    producing = 1'b0;
    last_oe = 1'b0;
    if (!$value$plusargs("case=%s", test)) test = "smoke";
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    hard_rst_n = 1'b1;
    repeat (2) @(negedge clk);
    $display("tb_dchain: case %s", test);

    case (test)
      "full_map": full_map();
      "empty_train": map_case("empty train", 0, LIMIT_4MS, 0, 0);
      "no_map": begin
        no_map_case("no map", 1'b0, -1);
        no_map_case("map lost", 1'b1, -1);
        no_map_case("core reset in a no-map header", 1'b0, 5);
        no_map_case("core reset in a no-map end of event", 1'b0, 25);
      end
      "hold_limit": begin
        map_case("hold limit 300", TRAIN_COLUMNS, 300, 0, 0);
        map_case("hold limit 20", 1, 20, 0, 0);
        map_case("hold limit at one word", 1, 17 + CHAIN_WORD_W + 49, 0, 0);
        map_case("hold limit one short of a word", 1, 17 + CHAIN_WORD_W + 48, 0, 0);
      end
      "reset_token": begin
        reset_at_token("bunch reset at the token", 1'b1);
        reset_at_token("core reset at the token", 1'b0);
      end
      "reset_mid": begin
        map_case("bunch reset mid-record", 2, LIMIT_4MS, 1, 700);
        map_case("core reset mid-record", 2, LIMIT_4MS, 2, 700);
        map_case("bunch reset in the header", 2, LIMIT_4MS, 1, 1);
        map_case("core reset in the header", 2, LIMIT_4MS, 2, 5);
      end
      "reset_last": begin
        map_case("bunch reset in the last word", 1, LIMIT_4MS, 1, 17 + 16 * 72 + 3);
        map_case("core reset in the last word", 1, LIMIT_4MS, 2, 17 + 16 * 72 + 3);
        map_case("core reset in the end of event", 1, LIMIT_4MS, 2, 17 + 16 * 73 + 5);
      end
      "token_phases": begin
        no_map_case("token wrong_before conversion", 1'b0, -1);
        map_case("token with a map", 1, LIMIT_4MS, 0, 0);
        map_present = 1'b0;
        no_map_case("token after readout", 1'b0, -1);
        token_while_holding();
      end
      "underrun": begin
        underrun_case("first map word missing", 2, 0, 60);
        underrun_case("map word 37 missing", 2, 37, 1);
        underrun_case("last map word missing", 1, WORDS_PER_COLUMN - 1, 40);
        map_case("full map after an underrun", 1, LIMIT_4MS, 0, 0);
      end
      "late_words": begin
        late_case("header one bunch clock late", 1, 1'b1);
        late_case("header two bunch clocks late", 2, 1'b1);
        late_case("header three bunch clocks late", 3, 1'b0);
      end
      "drop_no_map": begin
        cut_map("map cut by the hold limit", 8, 532);
        repeat (3) @(negedge clk);
        no_map_token("token in DONE while dropping", 1'b0);
        queue_map("next map after a token in DONE", 3);
        whole_map("next map after a token in DONE");
        cut_map("second map cut by the hold limit", 8, 532);
        no_map_token("two tokens in DONE while dropping", 1'b0);
        no_map_token("token in ACQUISITION while dropping", 1'b0);
        no_map_token("token in CONVERSION while dropping", 1'b0);
        no_map_token("token after a lost map while dropping", 1'b1);
        queue_map("next map after four tokens", 2);
        whole_map("next map after four tokens");
      end
      "drop_map": begin
        cut_map("map cut by the hold limit", 8, 532);
        queue_map("map behind a drop", 3);
        map_behind_drop("map behind a drop");
        cut_map("five columns cut by the hold limit", 5, 1300);
        queue_map("one column behind a drop", 1);
        map_behind_drop("one column behind a drop");
        cut_map("map cut before a token in CONVERSION", 8, 532);
        queue_map("map converted during a no-map record", 2);
        token_before_offer("token in CONVERSION while dropping");
        whole_map("map converted during a no-map record");
        if (drops_seen != 3) fail($sformatf("%0d drops seen, expected 3", drops_seen));
      end
      "drop_reset": begin
        cut_map("map cut before a core reset", 8, 532);
        kept_token("token kept through a core reset while dropping", 1'b0);
        load_map(3, 0);
        whole_map("map after a core reset");
        cut_map("map cut before a bunch reset", 8, 532);
        kept_token("token kept through a bunch reset while dropping", 1'b1);
        load_map(3, 0);
        whole_map("map after a bunch reset");
      end
      "reset_before_header": begin
        reset_before_header("core reset before a header one bunch clock late", 1);
        queue_map("first map after a reset before the header", 3);
        offered_map("first map after a reset before the header");
        queue_map("second map after a reset before the header", 2);
        offered_map("second map after a reset before the header");
        idle_reset();
        reset_before_header("core reset before a header two bunch clocks late", 2);
        queue_map("map after a reset before a late header", 3);
        offered_map("map after a reset before a late header");
        idle_reset();
        reset_in_late_eoe("core reset in the end of event after a late header", 22);
        queue_map("first map after a reset in the end of event", 3);
        offered_map("first map after a reset in the end of event");
        queue_map("second map after a reset in the end of event", 2);
        offered_map("second map after a reset in the end of event");
      end
      "drop_short": begin
        mend = 1'b1;
        short_cut("map cut before its first map word", 8, 60);
        map_after_short("map after a cut before the first map word", END_SHORT, 2);
        short_cut("map cut in the BCID words", 8, 100);
        map_after_short("map after a cut in the BCID words", END_SHORT, 3);
        short_cut("map cut in mid column", 8, 2000);
        map_after_short("map after a cut in mid column", END_SHORT, 1);
        short_cut("map cut before the core reads its last word", 1, 17 + 16 * 50 + 49);
        map_after_short("map after a short word in place of the last", END_SHORT, 2);
        short_cut("map cut with its eof in the read buffer", 1, 17 + 16 * 53 + 49);
        map_after_short("map after a cut with the eof in the read buffer", END_KEPT, 2);
        short_cut("map cut one word short", 1, 17 + 16 * 71 + 49);
        map_after_short("map after a cut one word short", END_KEPT, 3);
        if (drops_seen != 6) fail($sformatf("%0d drops seen, expected 6", drops_seen));
      end
      "drop_short_late": begin
        mend = 1'b1;
        short_late("header three bunch clocks late", 2, 3);
        map_after_short("map after a late header", END_SHORT, 3);
        short_late("header at the end of event", 8, 20);
        map_after_short("map after a header at the end of event", END_SHORT, 1);
        short_late("header after the release", 2, 50);
        map_after_short("map after a header after the release", END_SHORT, 2);
        short_late("late header of an empty train", 0, 3);
        map_after_short("map after a late empty train", END_KEPT, 2);
        if (drops_seen != 4) fail($sformatf("%0d drops seen, expected 4", drops_seen));
      end
      "drop_short_underrun": begin
        mend = 1'b1;
        clear_drop_end();
        underrun_case("first map word missing", 2, 0, 60);
        map_after_short("map after a missing first word", END_SHORT, 2);
        clear_drop_end();
        underrun_case("map word 37 missing", 2, 37, 1);
        map_after_short("map after a missing word 37", END_SHORT, 1);
        clear_drop_end();
        underrun_case("last map word missing", 1, WORDS_PER_COLUMN - 1, 40);
        map_after_short("map after a missing last word", END_SHORT, 3);
        if (drops_seen != 3) fail($sformatf("%0d drops seen, expected 3", drops_seen));
      end
      "drop_short_no_map": begin
        mend = 1'b1;
        short_cut("map cut before a token in DONE", 8, 532);
        repeat (3) @(negedge clk);
        short_no_map("token in DONE during a short drop", 1'b0);
        map_after_short("map after a token in DONE", END_SHORT, 3);
        short_cut("map cut before a lost-map token", 8, 532);
        short_no_map("token after a lost map during a short drop", 1'b1);
        map_after_short("map after a lost-map token", END_SHORT, 2);
        short_cut("map cut before a token in CONVERSION", 8, 532);
        queue_map("map converted during a short drop", 2);
        token_before_offer("token in CONVERSION during a short drop");
        check_short_drop("map converted during a short drop", END_SHORT);
        offered_map("map converted during a short drop");
        if (drops_seen != 3) fail($sformatf("%0d drops seen, expected 3", drops_seen));
      end
      default: fail($sformatf("unknown case %s", test));
    endcase

    repeat (10) @(negedge clk);
    if (records == 0) fail("no record checked");
    $display("tb_dchain: %0d drops of a cut map", drops_seen);
    if (errors == 0) $display("PASS: tb_dchain %s (%0d records)", test, records);
    else $display("FAIL: tb_dchain %s (%0d errors)", test, errors);
    $finish;
  end

  // Stop a run that hangs
  initial begin
    watchdog = 200000;
    repeat (watchdog) @(posedge clk);
    $display("FAIL: tb_dchain watchdog expired");
    $finish;
  end

endmodule
