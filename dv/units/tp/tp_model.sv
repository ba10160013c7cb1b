// Trigger-primitive reference model

package tp_model_pkg;

  import gr_pkg::*;

  localparam int TP_CH = CONT_CHANNELS;
  localparam int TS_COUNT = 1 << TS_W;
  localparam int HISTORY = 1024;
  localparam int LOST_PENDING_MAX = 65535;

  // Core-cycle pipeline of gr_tp. Each figure counts clock edges from the edge
  // that samples the input named first. The raw sample of an edge is i_disc as
  // the first synchronizer flop takes it there.
  typedef struct {
    int tag;            // first high raw sample to the edge whose i_ts tags the pulse
    int judge;          // closing raw sample to the edge whose i_mask and settings judge it
    int push;           // closing raw sample to the edge that pushes it into its queue
    int request;        // push to the first edge at which the cell may grant it
    int add;            // grant to the edge at which the sum holds the energy
    int apply;          // step to the first edge that uses a setting loaded at the step
    int final_read;     // step to the edge that reads the slot
    int write;          // step to the edge that samples o_res_valid high
    int lost;           // push edge of a lost closure to its first o_cnt_lost sample
    int answer;         // request to the answer of a read or an error
    int write_answer;   // step that loads a write to its answer
    bit push_sees_pop;  // a grant frees its queue entry for a push at the same edge
  } latency_t;

  typedef enum int {
    CH_IDLE,
    CH_HIGH,
    CH_WAIT
  } channel_state_e;

  typedef struct {
    int tag;
    int energy;
    longint ready;
  } closure_t;

  typedef struct {
    int channel;
    longint due;
    longint lead;
    int tot;
    int tag;
    int energy;
  } pending_t;

  typedef struct {
    longint due;
    int cell_number;
    int tag;
    int energy;
    int channel;
  } add_t;

  typedef struct {
    longint due;
    int tag;
  } final_t;

  typedef struct {
    longint cycle;
    tp_slot_t slot;
    tp_entry_t data;
  } write_t;

  class tp_model;

    latency_t lat;

    // Settings: the table behind the window and the copy in force
    tp_channel_cfg_t table_channel[TP_CH];
    tp_sum_t table_threshold[TP_CELLS];
    tp_channel_cfg_t channel_cfg[TP_CH];
    tp_sum_t threshold[TP_CELLS];
    bit table_written;
    longint loads[$];
    bit write_waiting;
    ind_req_t write_request;

    // Settings window answer
    longint answer_due;
    ind_rsp_t answer_data;

    // Channels
    channel_state_e state[TP_CH];
    int tot[TP_CH];
    longint lead[TP_CH];
    closure_t queue[TP_CH][$];
    int last_grant[TP_CELLS];

    // Pipeline between the stages
    pending_t judge_list[$];
    pending_t push_list[$];
    add_t add_list[$];
    final_t final_list[$];
    longint apply_list[$];
    longint loss_list[$];

    // Sum ring
    int sum[TP_SLOTS][TP_CELLS];
    bit error[TP_SLOTS];
    bit closed[TS_COUNT];
    longint last_add[TS_COUNT];

    // Bunch count and the write suppression after a reset
    ts_t ts_history[HISTORY];
    bit in_reset;
    ts_t ts_start;
    ts_t ts_last;
    bit started;

    // Expected outputs
    write_t writes[$];
    int lost_pending;

    // Counts for the report and the cover points
    int closures;
    int kept;
    int dropped_zero;
    int dropped_disabled;
    int dropped_masked;
    int losses;
    int lost_saturated;
    int lost_dropped;
    int saturated_tot;
    int saturated_sums;
    int late_adds;
    int suppressed;
    int finals;
    int threshold_zeroed;
    int applied;
    bit exponent_seen[16];
    int long_waits;
    longint least_margin;

    function new(latency_t lat);
      this.lat = lat;
      hard_reset();
      reset();
      closures = 0;
      kept = 0;
      dropped_zero = 0;
      dropped_disabled = 0;
      dropped_masked = 0;
      losses = 0;
      lost_saturated = 0;
      lost_dropped = 0;
      saturated_tot = 0;
      saturated_sums = 0;
      late_adds = 0;
      suppressed = 0;
      finals = 0;
      threshold_zeroed = 0;
      applied = 0;
      long_waits = 0;
      least_margin = 1_000_000;
      foreach (exponent_seen[e]) exponent_seen[e] = 0;
      foreach (ts_history[h]) ts_history[h] = '0;
    endfunction

    // Load the settings of i_rst_n
    function void hard_reset();
      for (int ch = 0; ch < TP_CH; ch++) begin
        table_channel[ch] = '{
            enable: 1'b1,
            cell_index: tp_cell_t'(ch / TP_CHANNELS_PER_CELL),
            offset: '0
        };
      end
      foreach (table_threshold[c]) table_threshold[c] = '0;
      table_written = 0;
      channel_cfg = table_channel;
      threshold = table_threshold;
      loss_list.delete();
      lost_pending = 0;
    endfunction

    // Clear what a core soft reset clears
    function void reset();
      foreach (state[ch]) begin
        state[ch] = CH_WAIT;
        tot[ch]   = 0;
        queue[ch].delete();
      end
      foreach (last_grant[c]) last_grant[c] = TP_CH - 1;
      judge_list.delete();
      push_list.delete();
      add_list.delete();
      final_list.delete();
      apply_list.delete();
      foreach (sum[s, c]) sum[s][c] = 0;
      foreach (error[s]) error[s] = 0;
      foreach (closed[t]) closed[t] = 0;
      foreach (last_add[t]) last_add[t] = -1;
      channel_cfg = table_channel;
      threshold = table_threshold;
      write_waiting = 0;
      answer_due = -1;
      started = 0;
      in_reset = 1;
    endfunction

    // 4E3M code of a sum
    static function tp_code_t compress(int value);
      int lead_bit;
      if (value < 8) return tp_code_t'(value);
      lead_bit = 3;
      while (lead_bit < TP_SUM_W - 1 && value >= (2 << lead_bit)) lead_bit++;
      return tp_code_t'(((lead_bit - 2) << TP_MANT_W) | ((value >> (lead_bit - 3)) & 7));
    endfunction

    static function int decode(tp_code_t code);
      int exponent = int'(code) >> TP_MANT_W;
      int mantissa = int'(code) & 7;
      if (exponent == 0) return mantissa;
      return (8 + mantissa) << (exponent - 1);
    endfunction

    function ts_t ts_at(longint cycle);
      return ts_history[cycle%HISTORY];
    endfunction

    // Settings word as a target-3 read gives it, 0 for an index that it answers with ERROR
    function logic [TP_SCAN_W-1:0] scan_word(int index);
      if (index >= TP_IND_COUNT) return '0;
      if (index < TP_IND_THR_BASE) return TP_SCAN_W'(table_channel[index]);
      return TP_SCAN_W'(table_threshold[index-TP_IND_THR_BASE]);
    endfunction

    // Settings window: reads and errors answer at once, a write waits for the next step
    function void access (ind_req_t request, longint cycle);
      int index = int'(request.index);
      answer_data = '{error: 1'b0, data: '0};
      if (request.target != IND_TP_SETTINGS || index >= TP_IND_COUNT) begin
        answer_data.error = 1'b1;
        answer_due = cycle + longint'(lat.answer);
      end else if (request.write) begin
        write_waiting = 1;
        write_request = request;
      end else begin
        if (index < TP_IND_THR_BASE) begin
          answer_data.data = 64'(table_channel[index]);
        end else begin
          answer_data.data = 64'(table_threshold[index-TP_IND_THR_BASE]);
        end
        answer_due = cycle + longint'(lat.answer);
      end
    endfunction

    function void load_write(longint cycle);
      int index = int'(write_request.index);
      write_waiting = 0;
      table_written = 1;
      loads.push_back(cycle);
      if (index < TP_IND_THR_BASE) begin
        table_channel[index] = tp_channel_cfg_t'(write_request.data[$bits(tp_channel_cfg_t)-1:0]);
      end else begin
        table_threshold[index-TP_IND_THR_BASE] = tp_sum_t'(write_request.data);
      end
      answer_data = '{error: 1'b0, data: write_request.data};
      answer_due  = cycle + longint'(lat.write_answer);
      apply_list.push_back(cycle + longint'(lat.apply));
    endfunction

    // Expected o_cnt_lost at an edge, then the pending count after that edge
    function bit lost_at(longint cycle);
      bit pulse = lost_pending != 0;
      if (pulse) lost_pending--;
      while (loss_list.size() > 0 && loss_list[0] <= cycle) begin
        void'(loss_list.pop_front());
        lost_pending++;
      end
      if (lost_pending > LOST_PENDING_MAX) begin
        lost_dropped += lost_pending - LOST_PENDING_MAX;
        lost_pending = LOST_PENDING_MAX;
        lost_saturated++;
      end
      return pulse;
    endfunction

    // Closure judged against the mask and the settings in force
    function void judge(pending_t closure, logic [TP_CH-1:0] mask, longint cycle);
      tp_channel_cfg_t cfg = channel_cfg[closure.channel];
      int energy = closure.tot - int'(cfg.offset);
      closures++;
      closure.tag = int'(ts_at(closure.lead + longint'(lat.tag)));
      if (!cfg.enable) begin
        dropped_disabled++;
        return;
      end
      if (mask[closure.channel]) begin
        dropped_masked++;
        return;
      end
      if (energy <= 0) begin
        dropped_zero++;
        return;
      end
      closure.energy = energy;
      closure.due = cycle + longint'(lat.push - lat.judge);
      push_list.push_back(closure);
    endfunction

    function void push(pending_t closure, longint cycle);
      if (queue[closure.channel].size() >= TP_QUEUE_DEPTH) begin
        losses++;
        error[closure.tag%TP_SLOTS] = 1'b1;
        loss_list.push_back(cycle + longint'(lat.lost) - 1);
        return;
      end
      kept++;
      queue[closure.channel].push_back('{tag: closure.tag, energy: closure.energy,
                                       ready: cycle + longint'(lat.request)});
    endfunction

    // One round-robin grant per cell, in channel order after the last grant
    function void arbitrate(longint cycle);
      for (int cell_number = 0; cell_number < TP_CELLS; cell_number++) begin
        for (int step = 1; step <= TP_CH; step++) begin
          int ch = (last_grant[cell_number] + step) % TP_CH;
          if (int'(channel_cfg[ch].cell_index) == cell_number && queue[ch].size() > 0
              && queue[ch][0].ready <= cycle) begin
            closure_t head = queue[ch].pop_front();
            int wait_edges = int'(cycle - head.ready);
            if (wait_edges >= TP_CH - 1) long_waits++;
            add_list.push_back('{due: cycle + longint'(lat.add), cell_number: cell_number,
                               tag: head.tag, energy: head.energy, channel: ch});
            last_grant[cell_number] = ch;
            break;
          end
        end
      end
    endfunction

    function void add(add_t item);
      int slot = item.tag % TP_SLOTS;
      if (closed[item.tag]) begin
        late_adds++;
        $error("model: closure of channel %0d, bunch %0d, added after the step that finalizes it",
               item.channel, item.tag);
      end
      last_add[item.tag] = item.due;
      sum[slot][item.cell_number] += item.energy;
      if (sum[slot][item.cell_number] > TP_SUM_MAX) begin
        sum[slot][item.cell_number] = TP_SUM_MAX;
        saturated_sums++;
      end
    endfunction

    function void finalize(int tag, longint cycle);
      int slot = tag % TP_SLOTS;
      int later = (tag - int'(ts_start) + TS_COUNT) % TS_COUNT;
      write_t item;
      item.cycle = cycle + longint'(lat.write - lat.final_read);
      item.slot = tp_slot_t'(slot);
      item.data.tag = ts_t'(tag);
      item.data.error = error[slot];
      for (int cell_number = 0; cell_number < TP_CELLS; cell_number++) begin
        int value = sum[slot][cell_number];
        if (value < int'(threshold[cell_number])) begin
          if (value > 0) threshold_zeroed++;
          value = 0;
        end
        item.data.code[cell_number] = compress(value);
        sum[slot][cell_number] = 0;
      end
      error[slot] = 1'b0;
      if (!started && (later == 0 || later >= TS_COUNT / 2)) begin
        suppressed++;
        return;
      end
      started = 1;
      finals++;
      for (int cell_number = 0; cell_number < TP_CELLS; cell_number++) begin
        exponent_seen[int'(item.data.code[cell_number])>>TP_MANT_W] = 1'b1;
      end
      writes.push_back(item);
    endfunction

    // One core clock edge, with the inputs it samples
    function void step(longint cycle, bit rst_n, bit hard_rst_n, logic [TP_CH-1:0] disc, ts_t ts,
                       logic [TP_CH-1:0] mask, bit mreq_valid, ind_req_t mreq_data);
      ts_history[cycle%HISTORY] = ts;

      // Reset
      if (!rst_n) begin
        if (!hard_rst_n) hard_reset();
        reset();
        while (writes.size() > 0 && writes[$].cycle > cycle) void'(writes.pop_back());
        return;
      end
      if (in_reset) begin
        in_reset = 0;
        ts_start = ts;
        ts_last  = ts;
        foreach (state[ch]) state[ch] = disc[ch] ? CH_WAIT : CH_IDLE;
      end

      // Settings loaded at the previous step
      while (apply_list.size() > 0 && apply_list[0] <= cycle) begin
        void'(apply_list.pop_front());
        if (table_written) applied++;
        table_written = 0;
        channel_cfg = table_channel;
        threshold = table_threshold;
      end

      // Bunch step: the bunch 35 back closes, and a waiting write loads
      if (ts != ts_last) begin
        int tag = (int'(ts) - TP_FINAL_AGE + TS_COUNT) % TS_COUNT;
        closed[tag] = 1'b1;
        closed[(tag+TS_COUNT/2)%TS_COUNT] = 1'b0;
        if (last_add[tag] >= 0 && cycle - last_add[tag] < least_margin) begin
          least_margin = cycle - last_add[tag];
        end
        last_add[tag] = -1;
        final_list.push_back('{due: cycle + longint'(lat.final_read), tag: tag});
        if (write_waiting) load_write(cycle);
      end
      ts_last = ts;

      // Settings window
      if (mreq_valid) access (mreq_data, cycle);

      // Channels on their raw samples
      for (int ch = 0; ch < TP_CH; ch++) begin
        case (state[ch])
          CH_IDLE: begin
            if (disc[ch]) begin
              state[ch] = CH_HIGH;
              tot[ch]   = 1;
              lead[ch]  = cycle;
            end
          end
          CH_HIGH: begin
            if (disc[ch]) tot[ch]++;
            if (!disc[ch] || tot[ch] == TP_TOT_MAX) begin
              if (tot[ch] == TP_TOT_MAX) saturated_tot++;
              judge_list.push_back('{channel: ch, due: cycle + longint'(lat.judge),
                                   lead: lead[ch], tot: tot[ch], tag: 0, energy: 0});
              state[ch] = disc[ch] ? CH_WAIT : CH_IDLE;
            end
          end
          default: begin
            if (!disc[ch]) state[ch] = CH_IDLE;
          end
        endcase
      end

      // Judge, push and grant
      while (judge_list.size() > 0 && judge_list[0].due <= cycle) begin
        judge(judge_list.pop_front(), mask, cycle);
      end
      if (lat.push_sees_pop) arbitrate(cycle);
      while (push_list.size() > 0 && push_list[0].due <= cycle) begin
        push(push_list.pop_front(), cycle);
      end
      if (!lat.push_sees_pop) arbitrate(cycle);

      // Finalize before the adds of the same edge, which the read no longer sees
      finalize_due(cycle);
      while (add_list.size() > 0 && add_list[0].due <= cycle) begin
        add(add_list.pop_front());
      end
    endfunction

    function void finalize_due(longint cycle);
      while (final_list.size() > 0 && final_list[0].due <= cycle) begin
        finalize(final_list.pop_front().tag, cycle);
      end
    endfunction

  endclass

endpackage
