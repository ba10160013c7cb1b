// Column manager reference model

package colmgr_model_pkg;

  import gr_pkg::*;

  typedef enum int {
    COL_FREE,
    COL_OPEN,
    COL_WAIT,
    COL_HELD,
    COL_CORE
  } col_state_e;

  // Inputs of one decision cycle
  typedef struct {
    chmask_t  hit;
    chmask_t  gain;
    bit       hit_any;
    bit       veto;
    bcid_t    bcid;
    wrap_t    wrap;
    bit       running;
    int       depth;
    colmask_t release_mask;
    bit       sent_valid;
    int       sent_col;
    bit       ret_valid;
    ret_t     ret_data;
    bit       quiesce;
    bit       free_core_cols;
  } colmgr_in_t;

  class colmgr_model;

    int columns;
    int channels;
    bit train;

    // Column table
    col_state_e state[];
    bcid_t bcid[];
    wrap_t wrap[];
    chmask_t hit[];
    chmask_t gain[];
    bit attempt_open;
    bit attempt_wait;

    // Outputs of the decision cycle
    bit commit_valid;
    int commit_col;
    bit blind_hit;
    bit memory_full;

    // Registered outputs
    bit sel_en;
    int sel;
    colmask_t erase;
    bit chip_sat;
    bit cnt_blind;
    bit cnt_dropped;
    bit cnt_veto;
    bit event_end;

    // Errors seen in the stimulus
    int protocol_errors;

    function new(int columns, int channels, bit train);
      this.columns = columns;
      this.channels = channels;
      this.train = train;
      state = new[columns];
      bcid = new[columns];
      wrap = new[columns];
      hit = new[columns];
      gain = new[columns];
      reset();
    endfunction

    function colmask_t built();
      colmask_t mask = '0;
      for (int c = 0; c < columns; c++) mask[c] = 1'b1;
      return mask;
    endfunction

    function chmask_t channel_mask();
      chmask_t mask = '0;
      for (int ch = 0; ch < channels; ch++) mask[ch] = 1'b1;
      return mask;
    endfunction

    // State after a reset edge: every column free and erased
    function void reset();
      foreach (state[c]) state[c] = COL_FREE;
      attempt_open = 0;
      attempt_wait = 0;
      sel_en = 0;
      sel = 0;
      erase = built();
      chip_sat = 0;
      cnt_blind = 0;
      cnt_dropped = 0;
      cnt_veto = 0;
      event_end = 0;
    endfunction

    // Active depth, clamped to 4 .. physical
    function int active_depth(int depth);
      if (depth < 4) return 4;
      if (depth > columns) return columns;
      return depth;
    endfunction

    function int count_free(int depth);
      int n = 0;
      for (int c = 0; c < active_depth(depth); c++) if (state[c] == COL_FREE) n++;
      return n;
    endfunction

    function int waiting();
      foreach (state[c]) if (state[c] == COL_WAIT) return c;
      return -1;
    endfunction

    // Every column within the depth committed (held or with the core)
    function bit all_committed(int depth);
      for (int c = 0; c < active_depth(depth); c++)
      if (state[c] != COL_HELD && state[c] != COL_CORE) return 0;
      return 1;
    endfunction

    // Outputs of the decision of the waiting bunch
    function void decide(bit hit_any, bit veto, int depth = columns);
      int w = waiting();
      commit_valid = (w >= 0) && hit_any && !veto;
      commit_col = (w >= 0) ? w : 0;
      blind_hit = attempt_wait && (w < 0) && hit_any && !veto;
      memory_full = train && all_committed(depth);
    endfunction

    // Free a column and erase it during the next bunch
    function void free_col(int c, ref colmask_t erase_next);
      state[c] = COL_FREE;
      erase_next[c] = 1'b1;
    endfunction

    // Advance by one bunch edge
    function void step(colmgr_in_t in);
      colmask_t erase_next = '0;
      int w;
      int depth;

      decide(in.hit_any, in.veto, in.depth);
      w = waiting();

      // Decide the waiting column
      if (w >= 0) begin
        if (commit_valid) begin
          state[w] = COL_HELD;
          bcid[w]  = in.bcid;
          wrap[w]  = train ? in.wrap : '0;
          hit[w]   = in.hit & channel_mask();
          gain[w]  = in.gain & channel_mask();
        end else begin
          free_col(w, erase_next);
        end
      end

      // Release columns that no accept will take
      for (int c = 0; c < COL_MAX; c++) begin
        if (in.release_mask[c]) begin
          if (c >= columns || state[c] != COL_HELD) protocol_errors++;
          else free_col(c, erase_next);
        end
      end

      // Hand a column to the core
      if (in.sent_valid) begin
        if (in.sent_col >= columns || state[in.sent_col] != COL_HELD) protocol_errors++;
        else state[in.sent_col] = COL_CORE;
      end

      // Take a return from the core
      event_end = in.ret_valid && in.ret_data.kind == RET_EVENT_END;
      if (in.ret_valid && in.ret_data.kind == RET_COLUMN) begin
        if (int'(in.ret_data.col) >= columns || state[in.ret_data.col] != COL_CORE)
          protocol_errors++;
        else free_col(in.ret_data.col, erase_next);
      end

      // Free every column held by the core
      if (in.free_core_cols) begin
        foreach (state[c]) if (state[c] == COL_CORE) free_col(c, erase_next);
      end

      // Move the open column on and open the first free one
      foreach (state[c]) if (state[c] == COL_OPEN) state[c] = COL_WAIT;
      depth = active_depth(in.depth);
      sel_en = 0;
      sel = 0;
      if (in.running && !in.quiesce) begin
        for (int c = 0; c < depth; c++) begin
          if (state[c] == COL_FREE) begin
            state[c] = COL_OPEN;
            sel_en = 1;
            sel = c;
            break;
          end
        end
      end
      attempt_wait = attempt_open;
      attempt_open = in.running && !in.quiesce;

      erase = erase_next;
      chip_sat = count_free(in.depth) < 2;
      cnt_blind = blind_hit && !memory_full;
      cnt_dropped = blind_hit && memory_full;
      cnt_veto = in.veto;
    endfunction

  endclass

endpackage
