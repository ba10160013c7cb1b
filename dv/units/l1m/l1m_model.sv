// Accept matching reference model

package l1m_model_pkg;

  import gr_pkg::*;
  import colmgr_model_pkg::*;

  localparam int TS_COUNT = 1 << TS_W;
  localparam int TS_MASK = TS_COUNT - 1;
  localparam int EVENT_SLOTS = AQ_DEPTH - 1;

  typedef enum int {
    AT_HEAD,
    AT_COLUMN,
    AT_OVERFLOW
  } position_e;

  // Inputs of one decision cycle
  typedef struct {
    int        ts;
    bcid_t     bcid;
    fcmd_dec_t dec;
    evnum_t    evnum;
    bit        running;
    bit        cmd_error;
    bit        commit_valid;
    int        commit_col;
    bit        blind_hit;
    int        latency;
    int        window;
    int        aq_high_water;
    bit        boundary;
    bit        cfg_load;
    core_cfg_t core_cfg;
    bit        quiesce;
    bit        sreset_done;
    bit        s_ready;
    bit        conv_start;
    bit        train_sat;
  } l1m_in_t;

  typedef struct {
    int col;
    int ts;
  } pending_t;

  typedef struct {
    bit        is_cfg;
    core_cfg_t cfg;
    evnum_t    evnum;
    bcid_t     bcid;
    flags_t    flags;
    int        cols[$];
    int        offsets[$];
    int        ovf;
  } entry_t;

  typedef struct {
    bit     stored;
    evnum_t evnum;
    bcid_t  bcid;
    flags_t flags;
  } record_t;

  class l1m_model;

    int columns;
    bit train;

    // BCID of every TS, kept by the testbench across resets
    bcid_t bcid_of_ts[TS_COUNT];

    // Matching state
    pending_t pending[$];
    bit lost[TS_COUNT];
    int latency_prev;
    int window_prev;
    int change_left;
    bit cfg_first;
    bit boundary_prev;
    bit cmd_error;

    // Accept queue, and every overflow record owed in stream order. A record
    // is stored in the overflow FIFO when fewer than OVF_DEPTH stored records
    // wait, and goes beyond it otherwise.
    entry_t queue[$];
    record_t records[$];

    // Stream writer position
    position_e position;
    int index;
    int left;
    bit resend;
    bit soft_reset;
    core_cfg_t sent_cfg;

    // Soft-reset flag owed to the next accept, or held by a queued event,
    // and an accept lost in the handshake under way
    bit flag_owed;
    bit flag_queued;
    bit handshake_lost;
    evnum_t last_evnum;

    // Outputs of the cycle
    colmask_t release_mask;
    bit s_valid;
    stream_t s_data;
    bit sent_valid;
    int sent_col;
    bit cnt_overflow;

    // Events of the cycle, for coverage
    bit ev_overflow;
    bit ev_unknown;
    bit ev_store_behind;
    bit ev_replace;
    bit ev_resend;
    bit ev_drop;
    bit ev_change;
    bit ev_kept;
    bit ev_sr_skip;
    bit ev_flag_moved;
    bit ev_flag_cleared;
    bit ev_flag_record;
    bit ev_deferred;
    bit ev_data_lost;
    bit ev_taken;
    int ev_taken_cols;
    bit ev_train;
    bit ev_train_lost;
    bit ev_train_head_drop;

    function new(int columns, bit train = 0);
      this.columns = columns;
      this.train = train;
      foreach (bcid_of_ts[t]) bcid_of_ts[t] = '0;
      reset(128, 0);
    endfunction

    function void reset(int latency, int window);
      pending.delete();
      foreach (lost[t]) lost[t] = 0;
      latency_prev = latency;
      window_prev = window;
      change_left = 0;
      cfg_first = 1;
      boundary_prev = 0;
      cmd_error = 0;
      queue.delete();
      records.delete();
      position = AT_HEAD;
      index = 0;
      left = 0;
      resend = 0;
      soft_reset = 0;
      flag_owed = 0;
      flag_queued = 0;
      handshake_lost = 0;
      last_evnum = '0;
      cnt_overflow = 0;
    endfunction

    // Hold the unit in reset for one bunch. A bunch soft reset keeps a
    // dropped command, and one dropped meanwhile, for the next accept taken.
    function void hold(int latency, int window, bit hard, bit dropped);
      bit kept = !hard && (cmd_error || dropped);
      reset(latency, window);
      cmd_error = kept;
    endfunction

    function int level();
      return queue.size();
    endfunction

    // Count the overflow records waiting in the FIFO and those beyond it
    function int stored_count();
      int count = 0;
      foreach (records[i]) count += int'(records[i].stored);
      return count;
    endfunction

    function int beyond_count();
      return records.size() - stored_count();
    endfunction

    function stream_t config_entry(core_cfg_t cfg);
      ent_config_t payload = '0;
      payload.cfg = cfg;
      return '{tag: ENT_CONFIG, payload: payload};
    endfunction

    function stream_t event_entry(int ncol, evnum_t evnum, bcid_t bcid, flags_t flags);
      ent_event_t payload = '0;
      payload.ncol  = ncol_t'(ncol);
      payload.evnum = evnum;
      payload.bcid  = bcid;
      payload.flags = flags;
      return '{tag: ENT_EVENT, payload: payload};
    endfunction

    function stream_t column_entry(colmgr_model cm, entry_t head, int at);
      ent_column_t payload = '0;
      int c = head.cols[at];
      payload.col = col_t'(c);
      payload.bcid = cm.bcid[c];
      payload.wrap = cm.wrap[c];
      payload.offset = offset_t'(head.offsets[at]);
      payload.last = at == head.cols.size() - 1;
      payload.hit = cm.hit[c];
      payload.gain = cm.gain[c];
      return '{tag: ENT_COLUMN, payload: payload};
    endfunction

    function colmask_t col_bit(int c);
      return colmask_t'(1) << c;
    endfunction

    // One bunch: the stream writer, the accept and the queue
    function void cycle(l1m_in_t in, colmgr_model cm);
      int latency = (in.latency == 0) ? 1 : in.latency;
      int window = in.window;
      int start_level = queue.size();
      int start_stored = stored_count();
      bit pop = 0;
      bit record_pop = 0;
      bit unknown_pop = 0;
      bit head_cfg_unsent;
      bit resend_path;
      bit write;
      bit accept;
      bit taken;
      bit change;
      bit late;
      int boundary_ts;
      pending_t kept[$];
      bit in_change;
      bit cfg_new = 0;
      bit overflow = 0;
      int taken_cols[$];
      int taken_offsets[$];
      bit unknown_path = 0;
      int target;
      bcid_t header_bcid;
      flags_t flags;
      bit sr_now;
      bit flag_move;
      bit owed_now;
      bit stored_flag = 0;

      release_mask = '0;
      sent_valid = 0;
      sent_col = 0;
      s_data = '0;
      ev_overflow = 0;
      ev_unknown = 0;
      ev_store_behind = 0;
      ev_replace = 0;
      ev_resend = 0;
      ev_drop = 0;
      ev_change = 0;
      ev_kept = 0;
      ev_sr_skip = 0;
      ev_flag_moved = 0;
      ev_flag_cleared = 0;
      ev_flag_record = 0;
      ev_deferred = 0;
      ev_data_lost = 0;
      ev_taken = 0;
      ev_taken_cols = 0;
      ev_train = 0;
      ev_train_lost = 0;
      ev_train_head_drop = 0;

      // Place the soft-reset flag. After a handshake that numbered an accept
      // it goes to the next accept kept with its flags, and every queued flag
      // is dropped; otherwise the next event written takes it, unless a
      // later accept owes or holds it.
      accept = !train && in.dec.accept && in.running;
      flag_move = in.sreset_done && (handshake_lost || (accept && in.quiesce));
      owed_now = flag_owed || flag_move;
      sr_now = !flag_move && (soft_reset || (in.sreset_done && !flag_owed && !flag_queued));
      if (flag_move) begin
        ev_flag_moved = 1;
        ev_flag_cleared = flag_queued;
        foreach (queue[i]) if (!queue[i].is_cfg) queue[i].flags.soft_reset = 0;
        foreach (records[i]) records[i].flags.soft_reset = 0;
        flag_queued = 0;
      end

      // Pick the next stream entry
      head_cfg_unsent = queue.size() != 0 && position == AT_HEAD && queue[0].is_cfg;
      resend_path = resend && !head_cfg_unsent;
      s_valid = 0;
      if (resend_path) begin
        s_valid = 1;
        s_data  = config_entry(sent_cfg);
      end else if (queue.size() != 0) begin
        s_valid = 1;
        case (position)
          AT_HEAD: begin
            if (queue[0].is_cfg) s_data = config_entry(queue[0].cfg);
            else begin
              flags_t f = queue[0].flags;
              stored_flag = f.soft_reset;
              f.soft_reset = stored_flag || sr_now;
              s_data = event_entry(queue[0].cols.size(), queue[0].evnum, queue[0].bcid, f);
            end
          end
          AT_COLUMN: s_data = column_entry(cm, queue[0], index);
          default: begin
            flags_t f;
            if (records.size() != 0 && records[0].stored) begin
              f = records[0].flags;
              stored_flag = f.soft_reset;
              f.soft_reset = stored_flag || sr_now;
              s_data = event_entry(0, records[0].evnum, records[0].bcid, f);
            end else begin
              f = '0;
              f.overflow = 1;
              f.bcid_unknown = 1;
              unknown_path = 1;
              s_data = event_entry(0, last_evnum + 1'b1, '0, f);
            end
          end
        endcase
      end
      if (in.quiesce) s_valid = 0;
      if (!s_valid) s_data = '0;
      write = s_valid && in.s_ready;

      // Step the writer, or cut the head event while the stream is cleared.
      // A train event goes before its EVENT entry too.
      if (in.quiesce) begin
        resend = 1;
        if (train && queue.size() != 0 && position == AT_HEAD && !queue[0].is_cfg) begin
          ev_train_head_drop = 1;
          index = 0;
          position = AT_COLUMN;
        end
        if (queue.size() != 0 && position == AT_COLUMN) begin
          ev_drop = 1;
          for (int i = index; i < queue[0].cols.size(); i++) begin
            release_mask |= col_bit(queue[0].cols[i]);
            if (train) drop_pending(queue[0].cols[i]);
          end
          finish_head(pop);
        end
      end else if (write) begin
        if (resend_path) begin
          resend = 0;
          ev_resend = 1;
        end else begin
          case (position)
            AT_HEAD: begin
              if (queue[0].is_cfg) begin
                sent_cfg = queue[0].cfg;
                resend   = 0;
                finish_head(pop);
              end else if (queue[0].cols.size() != 0) begin
                position = AT_COLUMN;
                index = 0;
              end else begin
                finish_head(pop);
              end
            end
            AT_COLUMN: begin
              sent_valid = 1;
              sent_col   = queue[0].cols[index];
              if (train) drop_pending(sent_col);
              if (index == queue[0].cols.size() - 1) finish_head(pop);
              else index++;
            end
            default: begin
              if (records.size() != 0 && records[0].stored) record_pop = 1;
              else begin
                unknown_pop = 1;
                ev_unknown  = 1;
              end
              left--;
              if (left == 0) begin
                position = AT_HEAD;
                pop = 1;
              end
            end
          endcase
        end
      end
      if (write && s_data.tag == ENT_EVENT) begin
        ent_event_t e = s_data.payload;
        last_evnum = e.evnum;
      end
      soft_reset = (write && s_data.tag == ENT_EVENT && !unknown_path) ? 0 : sr_now;
      ev_sr_skip = write && unknown_path && sr_now;
      if (write && s_data.tag == ENT_EVENT && stored_flag) flag_queued = 0;
      handshake_lost = !in.sreset_done && (handshake_lost || (accept && in.quiesce));

      // Release everything pending before the boundary at a latency or
      // window change. The load of a boundary comes one bunch after it, a
      // deferred load is a boundary of its own.
      taken = accept && !in.quiesce;
      change = !train && in.cfg_load && (latency != latency_prev || window != window_prev);
      late = change && boundary_prev;
      boundary_ts = late ? (in.ts - 1) & TS_MASK : in.ts;
      if (change) in_change = !(late && latency + window == 1);
      else in_change = change_left != 0;
      ev_change = change;
      if (change) begin
        foreach (pending[i]) begin
          if (late && pending[i].ts == boundary_ts) kept.push_back(pending[i]);
          else release_mask |= col_bit(pending[i].col);
        end
        pending = kept;
        ev_kept = kept.size() != 0;
        ev_deferred = !late;
        foreach (lost[t]) if (t != boundary_ts) lost[t] = 0;
      end

      // Give the accept every pending column its window covers
      if (taken && !in_change) begin
        while (pending.size() != 0 && ((in.ts - latency - pending[0].ts) & TS_MASK) <= window) begin
          taken_cols.push_back(pending[0].col);
          taken_offsets.push_back((in.ts - latency - pending[0].ts) & TS_MASK);
          void'(pending.pop_front());
        end
      end

      // Release the columns no later accept can take; a train keeps them
      while (!train && pending.size() != 0 && ((in.ts - pending[0].ts) & TS_MASK) >= latency + window) begin
        release_mask |= col_bit(pending[0].col);
        void'(pending.pop_front());
      end

      // Describe the event
      target = (in.ts - latency) & TS_MASK;
      header_bcid = bcid_of_ts[target];
      flags = '0;
      for (int w = 0; w <= window; w++) flags.data_lost |= lost[(target-w)&TS_MASK];
      flags.cmd_error = cmd_error || in.cmd_error;
      flags.config_change = in_change;
      flags.soft_reset = owed_now;
      flag_owed = owed_now;

      // Queue a CONFIG entry, replacing one that no accept follows
      if (in.cfg_load || cfg_first) begin
        if (queue.size() != 0 && queue[$].is_cfg && !(pop && queue.size() == 1)
            && (queue[$].ovf == 0 || queue.size() == AQ_DEPTH)) begin
          queue[$].cfg = in.core_cfg;
          ev_replace   = 1;
        end else begin
          entry_t c;
          c.is_cfg = 1;
          c.cfg = in.core_cfg;
          c.ovf = 0;
          queue.push_back(c);
          cfg_new = 1;
        end
      end

      // Queue the event, or count it as an overflow record
      if (taken) begin
        ev_taken = 1;
        ev_taken_cols = taken_cols.size();
        ev_data_lost = flags.data_lost;
        overflow = start_level + int'(cfg_new) >= EVENT_SLOTS;
        if (!overflow) begin
          entry_t e;
          e.is_cfg = 0;
          e.evnum = in.evnum;
          e.bcid = header_bcid;
          e.flags = flags;
          e.cols = taken_cols;
          e.offsets = taken_offsets;
          e.ovf = 0;
          queue.push_back(e);
          flag_queued |= flag_owed;
          flag_owed = 0;
        end else begin
          ev_overflow = 1;
          flags.overflow = 1;
          queue[$].ovf++;
          foreach (taken_cols[i]) release_mask |= col_bit(taken_cols[i]);
          ev_store_behind = start_stored < OVF_DEPTH && beyond_count() != 0;
          if (start_stored < OVF_DEPTH) begin
            records.push_back('{stored: 1, evnum: in.evnum, bcid: header_bcid, flags: flags});
            ev_flag_record = flag_owed;
            flag_queued |= flag_owed;
            flag_owed = 0;
          end else begin
            records.push_back('{stored: 0, evnum: in.evnum, bcid: '0, flags: '0});
          end
        end
      end
      // Lose a train started in a handshake or in its last bunch, with its columns
      if (train && in.conv_start && (in.quiesce || in.sreset_done)) begin
        ev_train_lost = 1;
        foreach (pending[i]) release_mask |= col_bit(pending[i].col);
        pending.delete();
      end

      // Queue the train event with every column committed so far, in capture order
      else if (train && in.conv_start) begin
        entry_t e;
        ev_train = 1;
        e.is_cfg = 0;
        e.evnum = in.evnum;
        e.bcid = '0;
        e.flags = '0;
        e.flags.data_lost = in.train_sat;
        foreach (pending[i]) begin
          e.cols.push_back(pending[i].col);
          e.offsets.push_back(0);
        end
        if (in.commit_valid) begin
          e.cols.push_back(in.commit_col);
          e.offsets.push_back(0);
        end
        e.ovf = 0;
        queue.push_back(e);
      end
      if (taken) cmd_error = 0;
      else if (in.cmd_error) cmd_error = 1;

      // Take the writer's pops
      if (pop) void'(queue.pop_front());
      if (record_pop || unknown_pop) void'(records.pop_front());

      // Append the committed column and record a blind bunch
      if (in.commit_valid) pending.push_back('{col: in.commit_col, ts: in.ts});
      lost[in.ts]  = in.blind_hit;

      latency_prev = latency;
      window_prev  = window;
      if (late) change_left = (latency + window > 1) ? latency + window - 2 : 0;
      else if (change) change_left = latency + window - 1;
      else if (change_left != 0) change_left--;
      boundary_prev = in.boundary;
      cfg_first = 0;
      cnt_overflow = overflow;
    endfunction

    // Take a streamed or cut column out of the pending list
    function void drop_pending(int c);
      foreach (pending[i]) begin
        if (pending[i].col == c) begin
          pending.delete(i);
          return;
        end
      end
    endfunction

    // Go on to the head's overflow records or to the next entry
    function void finish_head(ref bit pop);
      if (queue[0].ovf != 0) begin
        position = AT_OVERFLOW;
        left = queue[0].ovf;
      end else begin
        position = AT_HEAD;
        pop = 1;
      end
    endfunction

  endclass

endpackage
