// Train map testbench

`timescale 1ps / 1ps

module tb_evb_map #(
    parameter int CHANNELS = gr_pkg::TRAIN_CHANNELS,
    parameter int COLUMNS  = gr_pkg::TRAIN_COLUMNS
);
  import gr_pkg::*;

  localparam int PERIOD = 2604;

  // Words the map reader may hold in flight, and the word that ends a cut map
  localparam int BUFFER_DEPTH = 4;
  localparam upw_t END_WORD = '{sof: 1'b0, eof: 1'b1, data: '0};

  // Longest wait of the writer after a cut map has left
  localparam int NEXT_MAP_BOUND = 16;

  // Reader state when the drop rises: the cycle that starts a map, each item
  // being issued, the issue of the map's eof or its last word held back by a
  // full buffer, the end word of a cut map still to issue, the wait for the
  // eof to leave, and no map at all
  typedef enum int {
    AT_START,
    AT_HEADER,
    AT_EOE,
    AT_BCID,
    AT_TIME,
    AT_CHARGE,
    AT_LAST,
    AT_LAST_HELD,
    AT_ENDING,
    AT_AFTER_EOF,
    AT_IDLE,
    AT_COUNT
  } drop_point_e;

  // Trains of the edge sizes, sent first in every run
  localparam int EDGE_TRAINS = 4;
  localparam int EDGE_NCOL[EDGE_TRAINS] = '{0, 1, 7, 16};

  // Stream entry with what the model needs to know about it
  typedef struct {
    core_ent_t entry;
    int train;
    bit last;
    bit has_ret;
    ret_t ret;
  } stim_t;

  typedef struct {
    upw_t word;
    int   train;
  } expect_t;

  typedef struct {
    ret_t ret;
    int   train;
  } ret_expect_t;

  // DUT ports
  logic clk;
  logic rst_n;
  logic c_valid;
  logic c_ready;
  core_ent_t c_data;
  logic abort;
  logic drop;
  logic room;
  logic r_valid;
  logic r_ready;
  ret_t r_data;
  logic u_valid;
  logic u_ready;
  upw_t u_data;
  logic derand_hw;
  logic evt_built;
  logic evt_truncated;

  gr_evb #(
      .BUILD   (BUILD_TRAIN),
      .CHANNELS(CHANNELS),
      .COLUMNS (COLUMNS)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_c_valid      (c_valid),
      .o_c_ready      (c_ready),
      .i_c_data       (c_data),
      .i_abort        (abort),
      .i_drop         (drop),
      .o_room         (room),
      .o_r_valid      (r_valid),
      .i_r_ready      (r_ready),
      .o_r_data       (r_data),
      .o_u_valid      (u_valid),
      .i_u_ready      (u_ready),
      .o_u_data       (u_data),
      .o_derand_hw    (derand_hw),
      .o_evt_built    (evt_built),
      .o_evt_truncated(evt_truncated)
  );

  // Core clock
  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // Settings

  int trains_target;
  int valid_percent;
  int uready_percent;
  int rready_percent;
  int suppress_percent;
  bit trunc_mode;
  bit abort_mode;
  bit stall_mode;
  bit full_mode;
  bit drop_mode;
  int max_cycles;

  // ---------------------------------------------------------------------------
  // Model state

  stim_t stim_q[$];
  expect_t expect_q[$];
  ret_expect_t ret_q[$];
  int complete_at[int];
  int predecessor[int];
  bit eof_seen[int];

  chmask_t model_mask;
  gain_mode_e model_gain_mode;
  evnum_t model_evnum;
  int trains_made;
  int last_train;
  bit config_needed;

  int cycle;
  int errors;

  // Statistics
  int maps_received;
  int words_received;
  int maps_by_size[int];
  int masked_words;
  int suppressed_words;
  int fault_maps;
  int stale_maps;
  int clean_maps;
  bit eoe_next;
  int built_count;
  int trains_completed;
  int aborts_mid_conversion;
  int aborts_mid_readout;
  int stall_cycles;
  int longest_stall;
  int maps_by_mode[4];
  int gains_from_entry;
  int drops_by_point[AT_COUNT];
  int cut_maps;
  int maps_after_cut;
  int longest_next_wait;

  // Drop state: trains whose map must end cut, with the words taken since the
  // rise, and the train after the last cut map
  int cut_words[int];
  int after_cut_train;

  function automatic void fail(string message);
    errors++;
    $error("tb_evb_map: cycle %0d: %s", cycle, message);
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus and expected record, from the specification

  function automatic void add_entry(core_tag_e tag, logic [PAYLOAD_W-1:0] payload, int train,
                                    bit last, bit has_ret, ret_t ret);
    stim_t stim;
    stim.entry.tag = tag;
    stim.entry.payload = payload;
    stim.train = train;
    stim.last = last;
    stim.has_ret = has_ret;
    stim.ret = ret;
    stim_q.push_back(stim);
  endfunction

  function automatic void add_expect(word_t word, bit sof, bit eof, int train);
    expect_t item;
    item.word  = '{sof: sof, eof: eof, data: word};
    item.train = train;
    expect_q.push_back(item);
  endfunction

  // Draw a channel mask: none, a few or every channel masked. Masks cover a few
  // channels until the run has a masked slot, so that a short run has one with any seed.
  function automatic chmask_t draw_mask();
    chmask_t mask;
    int kind;
    mask = '0;
    kind = (masked_words == 0) ? 5 : $urandom_range(9);
    case (kind)
      0, 1, 2: mask = '0;
      3: mask = chmask_t'({$urandom, $urandom});
      4: mask = chmask_t'((65'(1) << CHANNELS) - 1);
      default: begin
        repeat ($urandom_range(4, 1)) mask[$urandom_range(CHANNELS-1)] = 1'b1;
      end
    endcase
    mask[CH_MAX-1:CHANNELS] = '1;
    return mask;
  endfunction

  function automatic void add_config();
    core_cfg_t   cfg;
    ent_config_t entry;
    cfg = core_cfg_t'(CORE_CFG_W'({$urandom, $urandom, $urandom, $urandom}));
    model_mask = draw_mask();
    cfg.ch_mask = model_mask;
    if (trunc_mode) cfg.trunc_limit = wcnt_t'($urandom_range(40, 4));
    cfg.derand_high_water = wcnt_t'($urandom_range(20));
    model_gain_mode = cfg.gain_mode;
    entry = '{pad: '0, cfg: cfg};
    add_entry(CORE_CONFIG, PAYLOAD_W'(entry), -1, 1'b0, 1'b0, '0);
  endfunction

  function automatic int draw_ncol();
    if (trains_made < EDGE_TRAINS) return EDGE_NCOL[trains_made];
    if (full_mode) return chance(80) ? COLUMNS : $urandom_range(COLUMNS);
    case ($urandom_range(
        9
    ))
      0: return 0;
      1: return COLUMNS;
      2: return 1;
      default: return $urandom_range(COLUMNS);
    endcase
  endfunction

  function automatic void add_train();
    ent_event_t event_entry;
    int ncol;
    int train;
    int hits;
    bit used_col[COLUMNS];
    ent_column_t columns[$];
    logic [CHANNELS-1:0][1:0] hit_gain[$];
    code_t charge[$][CHANNELS];
    code_t time_code[$][CHANNELS];
    bit written[$][CHANNELS];
    chain_header_t header;
    chain_eoe_t eoe;
    logic [FLAGS_W-1:0] flags_bits;
    int channel_fault_percent;
    int end_fault_percent;
    bit conv_fault;
    bit ped_stale;

    // Settings for this train
    if (config_needed || chance(30)) add_config();
    config_needed = 1'b0;
    maps_by_mode[int'(model_gain_mode)]++;

    train = trains_made;
    ncol  = draw_ncol();
    trains_made++;
    predecessor[train] = last_train;
    last_train = train;

    // Train event: train number in the low bits of the event number
    if (chance(20)) model_evnum += evnum_t'($urandom_range(50, 1));
    flags_bits = '0;
    for (int bit_index = 0; bit_index < FLAGS_W; bit_index++) flags_bits[bit_index] = chance(25);
    event_entry = '0;
    event_entry.ncol = ncol_t'(ncol);
    event_entry.evnum = model_evnum;
    event_entry.bcid = bcid_t'($urandom);
    event_entry.flags = flags_t'(flags_bits);
    model_evnum++;
    add_entry(CORE_EVENT, PAYLOAD_W'(event_entry), train, ncol == 0, 1'b0, '0);

    // Fault flags in most trains, on channel entries, column ends or both
    channel_fault_percent = chance(50) ? 0 : $urandom_range(2, 1);
    end_fault_percent = chance(50) ? 0 : $urandom_range(20, 5);
    conv_fault = 1'b0;
    ped_stale = 1'b0;

    // Columns in capture order, each with its unmasked channels in channel order
    hits = 0;
    used_col = '{default: 1'b0};
    for (int column = 0; column < ncol; column++) begin
      ent_column_t column_entry;
      logic [PAYLOAD_W-1:0] end_payload;
      code_t charge_row[CHANNELS];
      code_t time_row[CHANNELS];
      bit written_row[CHANNELS];
      logic [CHANNELS-1:0][1:0] hit_gain_row;
      int col;

      do col = $urandom_range(COLUMNS - 1); while (used_col[col]);
      used_col[col] = 1'b1;
      column_entry = '0;
      column_entry.col = col_t'(col);
      column_entry.bcid = bcid_t'($urandom);
      column_entry.wrap = wrap_t'($urandom);
      column_entry.offset = offset_t'($urandom);
      column_entry.last = column == ncol - 1;
      column_entry.hit = chmask_t'({$urandom, $urandom});
      column_entry.gain = chmask_t'({$urandom, $urandom});
      add_entry(CORE_COLUMN, PAYLOAD_W'(column_entry), train, 1'b0, 1'b0, '0);

      for (int channel = 0; channel < CHANNELS; channel++) begin
        core_channel_t entry;
        written_row[channel] = 1'b0;
        charge_row[channel] = '0;
        time_row[channel] = '0;
        hit_gain_row[channel] = '0;
        if (model_mask[channel]) continue;

        // A channel suppressed by gr_ped arrives with zero codes, hit clear and its gain. The
        // drained gain is drawn apart from the COLUMN entry's bit, which the map never carries.
        entry.ch = ch_t'(channel);
        entry.hit = column_entry.hit[channel];
        entry.gain = 1'($urandom);
        entry.other_code = code_t'($urandom);
        gains_from_entry += int'(entry.gain != column_entry.gain[channel]);
        entry.charge = code_t'($urandom);
        entry.time_code = code_t'($urandom);
        if (chance(suppress_percent)) begin
          entry.hit = 1'b0;
          entry.charge = '0;
          entry.time_code = '0;
          suppressed_words += 2;
        end
        entry.timeout = chance(channel_fault_percent);
        entry.stuck = chance(channel_fault_percent);
        entry.ped_stale = chance(channel_fault_percent);
        conv_fault |= entry.timeout || entry.stuck;
        ped_stale |= entry.ped_stale;
        add_entry(CORE_CHANNEL, PAYLOAD_W'(entry), train, 1'b0, 1'b0, '0);
        written_row[channel] = 1'b1;
        charge_row[channel] = entry.charge;
        time_row[channel] = entry.time_code;
        hit_gain_row[channel] = {entry.hit, entry.gain};
        hits += entry.hit;
      end

      end_payload = '0;
      end_payload[COL_W-1:0] = column_entry.col;
      end_payload[COL_END_TIMEOUT] = chance(end_fault_percent);
      end_payload[COL_END_STUCK] = chance(end_fault_percent);
      end_payload[COL_END_STALE] = chance(end_fault_percent);
      conv_fault |= end_payload[COL_END_TIMEOUT] || end_payload[COL_END_STUCK];
      ped_stale |= end_payload[COL_END_STALE];
      add_entry(CORE_COL_END, end_payload, train, column == ncol - 1, 1'b1,
                '{kind: RET_COLUMN, col: column_entry.col});
      columns.push_back(column_entry);
      charge.push_back(charge_row);
      time_code.push_back(time_row);
      written.push_back(written_row);
      hit_gain.push_back(hit_gain_row);
    end

    // Record in FIFO order: header, end of event, BCID words, time then charge words.
    // The fault flags come from the columns only, whatever the EVENT entry's flags say.
    // Every time and charge word carries the train's gain mode, a masked slot's as well.
    header = '{marker: CHAIN_START_MARKER, ncol: CHAIN_NCOL_W'(ncol), chip_id: 8'h00};
    eoe = '{
        marker: CHAIN_EOE_MARKER,
        conv_fault: conv_fault,
        ped_stale: ped_stale,
        truncated: 1'b0,
        no_map: 1'b0,
        soft_reset: event_entry.flags.soft_reset,
        saturated: event_entry.flags.data_lost,
        hit_count: MAP_HITCNT_W'(hits),
        train: event_entry.evnum[TRAIN_NUM_W-1:0]
    };
    add_expect(word_t'(header), 1'b1, 1'b0, train);
    add_expect(word_t'(eoe), 1'b0, ncol == 0, train);
    foreach (columns[k]) begin
      chain_bcid_t bcid_word;
      bcid_word = '{wrap: columns[k].wrap, bcid: columns[k].bcid};
      add_expect(word_t'(bcid_word), 1'b0, 1'b0, train);
    end
    foreach (columns[k]) begin
      for (int pass = 0; pass < 2; pass++) begin
        for (int channel = 0; channel < CHANNELS; channel++) begin
          chain_data_t data;
          data = '0;
          data.gain_mode = model_gain_mode;
          if (written[k][channel]) begin
            data.hit  = hit_gain[k][channel][1];
            data.gain = hit_gain[k][channel][0];
            data.code = (pass == 0) ? time_code[k][channel] : charge[k][channel];
          end else begin
            masked_words++;
          end
          add_expect(word_t'(data), 1'b0, k == ncol - 1 && pass == 1 && channel == CHANNELS - 1,
                     train);
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Checks of the DUT outputs

  // End a cut map: its remaining words are never sent
  function automatic void take_cut_end(int train);
    if (cut_words[train] > BUFFER_DEPTH) begin
      fail($sformatf("train %0d: %0d words after the drop, at most %0d", train, cut_words[train],
                     BUFFER_DEPTH));
    end
    while (expect_q.size() > 0 && expect_q[0].train == train) void'(expect_q.pop_front());
    cut_words.delete(train);
    complete_at.delete(train);
    eof_seen[train] = 1'b1;
    eoe_next = 1'b0;
    maps_received++;
    words_received++;
    cut_maps++;
    after_cut_train = train + 1;
  endfunction

  function automatic void take_uplink(upw_t word);
    expect_t item;
    if (expect_q.size() == 0) begin
      fail($sformatf("unexpected uplink word %09h", word));
      return;
    end
    if (cut_words.exists(expect_q[0].train) && word === END_WORD) begin
      take_cut_end(expect_q[0].train);
      return;
    end
    item = expect_q.pop_front();
    words_received++;
    if (cut_words.exists(item.train)) begin
      cut_words[item.train]++;
      if (item.word.eof) fail($sformatf("train %0d: whole map sent after the drop", item.train));
    end
    if (item.word.eof && item.train == after_cut_train) maps_after_cut++;
    if (word !== item.word) begin
      fail($sformatf("train %0d: uplink word %09h, expected %09h", item.train, word, item.word));
    end

    // Count the fault flags of each end-of-event word, which follows its header
    if (eoe_next && !item.word.sof) begin
      chain_eoe_t eoe;
      eoe = chain_eoe_t'(item.word.data[CHAIN_EOE_W-1:0]);
      if (eoe.conv_fault) fault_maps++;
      if (eoe.ped_stale) stale_maps++;
      if (!eoe.conv_fault && !eoe.ped_stale) clean_maps++;
    end
    eoe_next = item.word.sof;

    if (item.word.sof) begin
      chain_header_t header;
      header = chain_header_t'(item.word.data[CHAIN_WORD_W-1:0]);
      maps_by_size[int'(header.ncol)]++;
      if (!complete_at.exists(item.train)) begin
        fail($sformatf("train %0d: map left before its last entry was taken", item.train));
      end else if (complete_at[item.train] >= cycle) begin
        fail($sformatf("train %0d: map left in the cycle its last entry was taken", item.train));
      end
    end
    if (item.word.eof) begin
      maps_received++;
      eof_seen[item.train] = 1'b1;
      complete_at.delete(item.train);
      if (maps_received % 20 == 0) begin
        $display("tb_evb_map: %0d maps checked, %0d words, %0d masked and %0d suppressed words",
                 maps_received, words_received, masked_words, suppressed_words);
      end
    end
  endfunction

  // A train's map starts only once the previous map has left
  function automatic void take_return(ret_t ret);
    ret_expect_t expected;
    int previous;
    if (ret_q.size() == 0) begin
      fail($sformatf("unexpected return entry kind %0d column %0d", ret.kind, ret.col));
      return;
    end
    expected = ret_q.pop_front();
    if (ret !== expected.ret) begin
      fail($sformatf(
           "train %0d: return entry kind %0d column %0d, expected kind %0d column %0d",
           expected.train,
           ret.kind,
           ret.col,
           expected.ret.kind,
           expected.ret.col
           ));
    end
    previous = predecessor[expected.train];
    if (previous >= 0 && !eof_seen.exists(previous)) begin
      fail($sformatf(
           "train %0d: map written before the eof of train %0d left", expected.train, previous));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Main loop: check and drive on the falling edge

  bit   accept_pending;
  bit   uplink_pending;
  upw_t uplink_word;
  bit   return_pending;
  ret_t return_word;
  int   abort_left;
  int   next_abort;
  bit   abort_in_readout;
  bit   flush_pending;
  bit   blocked;
  int   block_switch_at;
  int   stall_run;
  int   taken_of_train;
  int   current_train;
  drop_point_e drop_target;
  int   drop_left;
  int   drop_gap;
  int   drop_idle;
  int   next_wait;
  bit   next_waiting;

  // Reader state of the coming edge, read inside the DUT to place the drop.
  // The item codes follow the reader's item_e.
  function automatic drop_point_e reader_point();
    int item;
    bit issue;
    bit issue_eof;
    item = int'(u_dut.g_train.u_map_reader.item_r);
    issue = u_dut.g_train.u_map_reader.issue;
    issue_eof = u_dut.g_train.u_map_reader.issue_eof;
    if (u_dut.g_train.map_done) return AT_START;
    if (item == 0) return u_dut.g_train.map_busy ? AT_AFTER_EOF : AT_IDLE;
    if (item == 6) return AT_ENDING;
    if (issue_eof) return issue ? AT_LAST : AT_LAST_HELD;
    case (item)
      1: return AT_HEADER;
      2: return AT_EOE;
      3: return AT_BCID;
      4: return AT_TIME;
      5: return AT_CHARGE;
      default: return AT_COUNT;
    endcase
  endfunction

  // A rise cuts the map being issued unless its eof goes out in the same cycle
  task automatic drive_drop();
    drop_point_e point;
    if (drop) begin
      drop_left--;
      if (drop_left == 0) begin
        drop = 1'b0;
        drop_gap = (drop_target == AT_ENDING) ? 0 : $urandom_range(40, 1);
      end
      return;
    end
    if (drop_gap > 0) begin
      drop_gap--;
      return;
    end

    // Draw another point when this one does not come
    point = reader_point();
    drop_idle++;
    if (drop_idle > 20000) begin
      drop_target = drop_point_e'($urandom_range(AT_COUNT - 1));
      drop_idle = 0;
    end
    if (point != drop_target || point == AT_COUNT) return;
    if (point inside {AT_TIME, AT_CHARGE, AT_BCID, AT_IDLE, AT_AFTER_EOF} && !chance(10)) return;
    drop = 1'b1;
    drop_idle = 0;
    drops_by_point[point]++;
    if (point inside {AT_HEADER, AT_EOE, AT_BCID, AT_TIME, AT_CHARGE, AT_LAST_HELD}) begin
      cut_words[expect_q[0].train] = 0;
    end

    // Hold it from a cycle to beyond the start of the next map. A rise while
    // the end word waits needs the drop low again at once after a cut.
    drop_target = drop_point_e'($urandom_range(AT_COUNT - 1));
    case ($urandom_range(9))
      0, 1, 2, 3, 4: drop_left = $urandom_range(20, 1);
      5, 6, 7, 8: drop_left = $urandom_range(400, 20);
      default: drop_left = $urandom_range(6000, 400);
    endcase
    if (drop_target == AT_ENDING) drop_left = 1;
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;

      // Transfers at the rising edge
      if (accept_pending) begin
        stim_t stim;
        stim = stim_q.pop_front();
        taken_of_train = (stim.entry.tag == CORE_EVENT) ? 1 : taken_of_train + 1;
        if (stim.train >= 0) current_train = stim.train;
        if (stim.has_ret) ret_q.push_back('{ret: stim.ret, train: stim.train});
        if (stim.last) begin
          complete_at[stim.train] = cycle;
          trains_completed++;
          ret_q.push_back('{ret: '{kind: RET_EVENT_END, col: '0}, train: stim.train});
          taken_of_train = 0;
        end
      end
      if (uplink_pending) begin
        int cuts_before;
        cuts_before = cut_maps;
        take_uplink(uplink_word);
        if (cut_maps != cuts_before) begin
          next_waiting = 1'b1;
          next_wait = 0;
        end
      end
      if (return_pending) take_return(return_word);
      if (evt_built) built_count++;

      // Outputs the train build keeps constant
      if (cycle > 2 && !room) fail("o_room low in the train build");
      if (derand_hw) fail("o_derand_hw in the train build");
      if (evt_truncated) fail("o_evt_truncated in the train build");

      // Drop everything once the DUT has seen the abort
      if (flush_pending) begin
        flush_pending = 1'b0;
        stim_q.delete();
        expect_q.delete();
        ret_q.delete();
        complete_at.delete();
        eoe_next = 1'b0;
        last_train = -1;
        taken_of_train = 0;
      end else if (abort && (uplink_pending || return_pending)) begin
        fail("output transfer during an abort");
      end

      // Abort now and then, in conversion or in readout
      if (abort_left > 0) begin
        abort_left--;
        if (abort_left == 0) begin
          abort = 1'b0;
          config_needed = 1'b1;
        end
      end else if (abort_mode && cycle >= next_abort && trains_made < trains_target) begin
        bit converting;
        bit reading;
        converting = taken_of_train > 0 && (expect_q.size() == 0 || expect_q[0].train == current_train);
        reading = expect_q.size() > 0 && !expect_q[0].word.sof;
        if ((abort_in_readout ? reading : converting) && chance(2)) begin
          abort = 1'b1;
          abort_left = $urandom_range(10, 2);
          flush_pending = 1'b1;
          if (reading) aborts_mid_readout++;
          else aborts_mid_conversion++;
          next_abort = cycle + $urandom_range(6000, 500);
          abort_in_readout = chance(50);
        end
      end

      // Keep a few trains queued, so they follow back to back
      if (!abort) begin
        while (stim_q.size() < 700 && trains_made < trains_target) add_train();
      end

      // Stream input
      c_valid = !abort && stim_q.size() > 0 && chance(valid_percent);
      c_data  = (stim_q.size() > 0) ? stim_q[0].entry : core_ent_t'('0);

      // Block the uplink for long stretches in the stall run
      if (stall_mode && cycle >= block_switch_at) begin
        blocked = !blocked;
        block_switch_at = cycle +
            (blocked ? $urandom_range(8000, 2000) : $urandom_range(3000, 200));
      end

      r_ready = chance(rready_percent);
      u_ready = !blocked && chance(uready_percent);

      // Sample the handshakes once the inputs settle
      #1;
      accept_pending = c_valid && c_ready;
      uplink_pending = u_valid && u_ready;
      uplink_word = u_data;
      return_pending = r_valid && r_ready;
      return_word = r_data;

      // Raise the drop at the reader state drawn, and lower it after a while
      if (drop_mode) drive_drop();

      // The writer takes the next map soon after a cut map has left
      if (next_waiting) begin
        if (c_ready || stim_q.size() == 0) begin
          next_waiting = 1'b0;
        end else begin
          next_wait++;
          if (next_wait > longest_next_wait) longest_next_wait = next_wait;
          if (next_wait == NEXT_MAP_BOUND) begin
            fail($sformatf("writer still waits %0d cycles after a cut map left", next_wait));
          end
        end
      end

      // Count cycles of a writer waiting for the reader
      if (!abort && stim_q.size() > 0 && !c_ready) stall_run++;
      else stall_run = 0;
      if (stall_run > 0) stall_cycles++;
      if (stall_run > longest_stall) longest_stall = stall_run;
    end
  end

  // ---------------------------------------------------------------------------
  // Test sequence

  initial begin
    if (!$value$plusargs("trains=%d", trains_target)) trains_target = 60;
    if (!$value$plusargs("valid=%d", valid_percent)) valid_percent = 100;
    if (!$value$plusargs("uready=%d", uready_percent)) uready_percent = 90;
    if (!$value$plusargs("rready=%d", rready_percent)) rready_percent = 90;
    if (!$value$plusargs("suppress=%d", suppress_percent)) suppress_percent = 20;
    trunc_mode = $test$plusargs("trunc");
    abort_mode = $test$plusargs("abort");
    stall_mode = $test$plusargs("stall");
    full_mode  = $test$plusargs("full");
    drop_mode  = $test$plusargs("drop");
    max_cycles = trains_target * 60000 + 50000;
    $display("tb_evb_map: %0d channels, %0d columns, %0d trains, valid %0d%%, ready %0d%% uplink,",
             CHANNELS, COLUMNS, trains_target, valid_percent, uready_percent);
    $display("tb_evb_map: %0d%% return, suppression %0d%%, truncation %0d, abort %0d, stall %0d",
             rready_percent, suppress_percent, trunc_mode, abort_mode, stall_mode);
    $display("tb_evb_map: drop %0d", drop_mode);

    errors = 0;
    cycle = 0;
    trains_made = 0;
    last_train = -1;
    config_needed = 1'b1;
    model_evnum = evnum_t'($urandom);
    model_mask = '0;
    model_gain_mode = CORE_CFG_RESET.gain_mode;
    maps_by_mode = '{default: 0};
    drops_by_point = '{default: 0};
    cut_maps = 0;
    maps_after_cut = 0;
    longest_next_wait = 0;
    after_cut_train = -1;
    drop_target = drop_point_e'($urandom_range(AT_COUNT - 1));
    drop_left = 0;
    drop_gap = 0;
    drop_idle = 0;
    next_wait = 0;
    next_waiting = 1'b0;
    gains_from_entry = 0;
    accept_pending = 1'b0;
    uplink_pending = 1'b0;
    return_pending = 1'b0;
    flush_pending = 1'b0;
    abort_left = 0;
    next_abort = $urandom_range(3000, 500);
    abort_in_readout = 1'b0;
    blocked = 1'b0;
    block_switch_at = $urandom_range(3000, 500);
    stall_run = 0;
    taken_of_train = 0;
    current_train = -1;

    // Reset with quiet inputs
    rst_n = 1'b0;
    c_valid = 1'b0;
    c_data = '0;
    abort = 1'b0;
    drop = 1'b0;
    r_ready = 1'b0;
    u_ready = 1'b0;
    repeat (5) @(posedge clk);
    #(PERIOD / 4);
    rst_n = 1'b1;

    // Run until every map has left
    while (!(trains_made >= trains_target && stim_q.size() == 0 && expect_q.size() == 0 &&
             ret_q.size() == 0 && !abort) && cycle < max_cycles) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);

    // Final accounting
    if (cycle >= max_cycles) begin
      fail($sformatf(
           "watchdog: %0d stream entries, %0d words and %0d returns left",
           stim_q.size(),
           expect_q.size(),
           ret_q.size()
           ));
    end
    if (expect_q.size() != 0 || ret_q.size() != 0) fail("output missing at the end");
    if (!abort_mode && maps_received != trains_completed) begin
      fail($sformatf("%0d maps for %0d trains", maps_received, trains_completed));
    end
    if (built_count < maps_received || built_count > trains_completed) begin
      fail($sformatf(
           "%0d map pulses outside %0d to %0d", built_count, maps_received, trains_completed));
    end
    foreach (EDGE_NCOL[index]) begin
      if (!abort_mode && !maps_by_size.exists(EDGE_NCOL[index])) begin
        fail($sformatf("no map of %0d columns checked", EDGE_NCOL[index]));
      end
    end
    if (maps_received == 0) fail("no map checked");
    if (masked_words == 0 || suppressed_words == 0) fail("no masked or no suppressed channel");
    if (fault_maps == 0 || stale_maps == 0 || clean_maps == 0) begin
      fail($sformatf(
           "maps with conversion fault %0d, stale pedestal %0d, neither %0d",
           fault_maps,
           stale_maps,
           clean_maps
           ));
    end
    if (abort_mode && (aborts_mid_conversion == 0 || aborts_mid_readout == 0)) begin
      fail($sformatf(
           "aborts: %0d in conversion and %0d in readout", aborts_mid_conversion, aborts_mid_readout
           ));
    end
    if (gains_from_entry == 0) fail("no channel whose drained gain differs from its COLUMN bit");
    if (drop_mode) begin
      string counts;
      drop_point_e point;
      counts = "";
      point  = point.first();
      while (point != AT_COUNT) begin
        if (drops_by_point[point] == 0) fail($sformatf("no drop at %s", point.name()));
        counts = {counts, $sformatf(" %s %0d", point.name(), drops_by_point[point])};
        point  = point.next();
      end
      if (cut_maps == 0 || maps_after_cut == 0) begin
        fail($sformatf("%0d cut maps, %0d whole maps right after one", cut_maps, maps_after_cut));
      end
      if (cut_words.size() != 0) fail("cut map without its end word");
      $display("tb_evb_map: drops by reader point:%s", counts);
      $display("tb_evb_map: %0d cut maps, %0d whole maps right after one, longest writer wait %0d",
               cut_maps, maps_after_cut, longest_next_wait);
    end
    if (stall_mode && longest_stall < 1000) begin
      fail($sformatf("longest wait for the reader %0d cycles in the stall run", longest_stall));
    end

    $display("tb_evb_map: %0d maps (%0d of 16 columns), %0d words, %0d masked, %0d suppressed",
             maps_received, maps_by_size.exists(COLUMNS) ? maps_by_size[COLUMNS] : 0,
             words_received, masked_words, suppressed_words);
    $display("tb_evb_map: %0d aborts in conversion, %0d in readout, longest wait %0d cycles",
             aborts_mid_conversion, aborts_mid_readout, longest_stall);
    $display("tb_evb_map: %0d maps with a conversion fault, %0d with a stale pedestal, %0d clean",
             fault_maps, stale_maps, clean_maps);
    $display("tb_evb_map: maps by gain mode: %0d EXTERNAL, %0d AUTO, %0d HIGH, %0d LOW",
             maps_by_mode[0], maps_by_mode[1], maps_by_mode[2], maps_by_mode[3]);
    if (errors == 0) $display("PASS: tb_evb_map");
    else $display("FAIL: tb_evb_map, %0d errors", errors);
    $finish;
  end

endmodule
