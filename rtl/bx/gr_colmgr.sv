// Column manager

module gr_colmgr
  import gr_pkg::*;
#(
    parameter build_e BUILD = BUILD_CONT,
    parameter int CHANNELS = CONT_CHANNELS,
    parameter int COLUMNS = CONT_COLUMNS
) (
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  chmask_t  i_hit,
    input  chmask_t  i_gain,
    input  logic     i_hit_any,
    input  logic     i_noise_veto,
    input  ts_t      i_ts,
    input  bcid_t    i_bcid,
    input  wrap_t    i_wrap,
    input  logic     i_running,
    input  ncol_t    i_depth,
    input  colmask_t i_release,
    input  logic     i_sent_valid,
    input  col_t     i_sent_col,
    input  logic     i_ret_valid,
    output logic     o_ret_ready,
    input  ret_t     i_ret_data,
    input  logic     i_quiesce,
    input  logic     i_free_core_cols,
    input  col_t     i_rd_col,
    output bcid_t    o_rd_bcid,
    output wrap_t    o_rd_wrap,
    output chmask_t  o_rd_hit,
    output chmask_t  o_rd_gain,
    output logic     o_col_sel_en,
    output col_t     o_col_sel,
    output colmask_t o_col_erase,
    output logic     o_chip_sat,
    output logic     o_commit_valid,
    output col_t     o_commit_col,
    output logic     o_blind_hit,
    output logic     o_cnt_blind,
    output logic     o_cnt_dropped,
    output logic     o_cnt_veto,
    output logic     o_event_end,
    output ncol_t    o_free_count,

    // Column message of the next bunch, to the fine time stamps
    output logic      o_fmsg_valid,
    output fine_msg_t o_fmsg,
    input  logic      i_fmsg_ready,
    input  logic      i_fmsg_stop
);

  localparam int MIN_DEPTH = 4;
  localparam int SAT_FREE = 2;
  localparam colmask_t BUILT = colmask_t'((64'd1 << COLUMNS) - 1);
  localparam int INDEX_W = $clog2(COLUMNS);
  localparam bit TRAIN = BUILD == BUILD_TRAIN;

  typedef logic [CHANNELS-1:0] channels_t;
  typedef logic [INDEX_W-1:0] index_t;

  // Column states, one bit per column in each mask
  colmask_t free_r;
  colmask_t open_r;
  colmask_t wait_r;
  colmask_t held_r;
  colmask_t core_r;
  colmask_t free_nxt;
  colmask_t open_nxt;
  colmask_t held_nxt;
  colmask_t core_nxt;

  // Capture attempts of the open and the waiting bunch
  logic attempt_open_r;
  logic attempt_wait_r;

  // Decision
  logic veto_fall;
  logic decide;
  logic commit;
  col_t wait_col;
  colmask_t commit_mask;
  colmask_t reject_mask;
  logic blind_hit;
  logic memory_full;
  logic blind_count;
  logic dropped_count;

  // Frees
  colmask_t release_mask;
  colmask_t sent_mask;
  colmask_t return_mask;
  colmask_t core_all;
  colmask_t core_free_mask;
  colmask_t erase_nxt;
  logic event_end;

  // Read port
  logic rd_inside;
  index_t rd_index;

  // Selection
  ncol_t depth;
  colmask_t depth_mask;
  colmask_t candidates;
  logic open_en;
  col_t open_col;
  ncol_t free_in_depth_nxt;
  ncol_t free_in_depth;

  // Column contents
  bcid_t bcid_r[COLUMNS];
  channels_t hit_r[COLUMNS];
  channels_t gain_r[COLUMNS];

  // Registered outputs
  logic sel_en_r;
  col_t sel_r;
  colmask_t erase_r;
  logic chip_sat_r;
  logic cnt_blind_r;
  logic cnt_dropped_r;
  logic cnt_veto_r;
  logic event_end_r;

  // Return the lowest set bit of a mask
  function automatic col_t first_set(colmask_t mask);
    first_set = '0;
    for (int column = COLUMNS - 1; column >= 0; column--) begin
      if (mask[column]) first_set = col_t'(column);
    end
  endfunction

  // Turn a column number into a mask bit inside the build
  function automatic colmask_t col_bit(col_t column);
    col_bit = (colmask_t'(1) << column) & BUILT;
  endfunction

  // Count the set bits of a mask
  function automatic ncol_t count_set(colmask_t mask);
    count_set = '0;
    for (int column = 0; column < COLUMNS; column++) begin
      count_set = count_set + ncol_t'(mask[column]);
    end
  endfunction

  // Sample the noise veto on the falling edge
  gr_cell_sync #(
      .STAGES      (1),
      .FALLING_EDGE(1'b1)
  ) u_veto (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (i_noise_veto),
      .o_q    (veto_fall)
  );

  // Decide the waiting column: commit a valid hit unless vetoed
  assign decide = |wait_r;
  assign wait_col = first_set(wait_r);
  assign commit = decide && i_hit_any && !veto_fall;
  assign commit_mask = commit ? wait_r : '0;
  assign reject_mask = commit ? '0 : wait_r;

  // Report a bunch that had no column for a valid hit
  assign blind_hit = attempt_wait_r && !decide && i_hit_any && !veto_fall;

  // Count its hits as dropped in a train once every column within the depth is committed
  assign memory_full = TRAIN && ((depth_mask & ~(held_r | core_r)) == '0);
  assign blind_count = blind_hit && !memory_full;
  assign dropped_count = blind_hit && memory_full;

  // Collect the columns freed at this edge
  assign release_mask = i_release & BUILT;
  assign sent_mask = i_sent_valid ? col_bit(i_sent_col) : '0;
  assign return_mask = (i_ret_valid && (i_ret_data.kind == RET_COLUMN)) ? col_bit(
      i_ret_data.col
  ) : '0;
  assign event_end = i_ret_valid && (i_ret_data.kind == RET_EVENT_END);
  assign core_all = core_r | sent_mask;
  assign core_free_mask = i_free_core_cols ? core_all : '0;
  assign erase_nxt = reject_mask | release_mask | return_mask | core_free_mask;

  // Limit the selection to the active depth
  always_comb begin
    depth = i_depth;
    if (depth < ncol_t'(MIN_DEPTH)) depth = ncol_t'(MIN_DEPTH);
    if (depth > ncol_t'(COLUMNS)) depth = ncol_t'(COLUMNS);
  end

  for (genvar column = 0; column < COL_MAX; column++) begin : g_depth
    assign depth_mask[column] = ncol_t'(column) < depth;
  end

  // Open the first free column, including one freed at this edge
  assign candidates = (free_r | erase_nxt) & depth_mask;
  assign open_en = i_running && !i_quiesce && (|candidates);
  assign open_col = first_set(candidates);
  assign open_nxt = open_en ? col_bit(open_col) : '0;

  // Step every column to its next state
  assign held_nxt = (held_r | commit_mask) & ~release_mask & ~sent_mask;
  assign core_nxt = core_all & ~return_mask & ~core_free_mask;
  assign free_nxt = (free_r | erase_nxt) & ~open_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r <= BUILT;
      open_r <= '0;
      wait_r <= '0;
      held_r <= '0;
      core_r <= '0;
      attempt_open_r <= 1'b0;
      attempt_wait_r <= 1'b0;
    end else begin
      free_r <= free_nxt;
      open_r <= open_nxt;
      wait_r <= open_r;
      held_r <= held_nxt;
      core_r <= core_nxt;
      attempt_open_r <= i_running && !i_quiesce;
      attempt_wait_r <= attempt_open_r;
    end
  end

  // Store the BCID, hits and gains of a committed column
  for (genvar column = 0; column < COLUMNS; column++) begin : g_store
    always_ff @(posedge i_clk) begin
      if (commit_mask[column]) begin
        bcid_r[column] <= i_bcid;
        hit_r[column]  <= i_hit[CHANNELS-1:0];
        gain_r[column] <= i_gain[CHANNELS-1:0];
      end
    end
  end

  // Keep the wrap count in the train build only
  if (BUILD == BUILD_TRAIN) begin : g_wrap
    wrap_t wrap_r[COLUMNS];

    for (genvar column = 0; column < COLUMNS; column++) begin : g_store
      always_ff @(posedge i_clk) begin
        if (commit_mask[column]) wrap_r[column] <= i_wrap;
      end
    end

    assign o_rd_wrap = rd_inside ? wrap_r[rd_index] : '0;
  end else begin : g_no_wrap
    logic unused_wrap;
    assign unused_wrap = ^i_wrap;
    assign o_rd_wrap   = '0;
  end

  // Read a column for the stream writer
  assign rd_inside = int'(i_rd_col) < COLUMNS;
  assign rd_index  = index_t'(i_rd_col);

  always_comb begin
    o_rd_bcid = '0;
    o_rd_hit  = '0;
    o_rd_gain = '0;
    if (rd_inside) begin
      o_rd_bcid = bcid_r[rd_index];
      o_rd_hit  = CH_MAX'(hit_r[rd_index]);
      o_rd_gain = CH_MAX'(gain_r[rd_index]);
    end
  end

  // Register the pins and the counter pulses.
  // Every column is erased while in reset, because its state is lost.
  assign free_in_depth_nxt = count_set(free_nxt & depth_mask);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_en_r      <= 1'b0;
      sel_r         <= '0;
      erase_r       <= BUILT;
      chip_sat_r    <= 1'b0;
      cnt_blind_r   <= 1'b0;
      cnt_dropped_r <= 1'b0;
      cnt_veto_r    <= 1'b0;
      event_end_r   <= 1'b0;
    end else begin
      sel_en_r      <= open_en;
      sel_r         <= open_en ? open_col : '0;
      erase_r       <= erase_nxt;
      chip_sat_r    <= free_in_depth_nxt < ncol_t'(SAT_FREE);
      cnt_blind_r   <= blind_count;
      cnt_dropped_r <= dropped_count;
      cnt_veto_r    <= veto_fall;
      event_end_r   <= event_end;
    end
  end

  assign free_in_depth = count_set(free_r & depth_mask);

  assign o_ret_ready = 1'b1;
  assign o_col_sel_en = sel_en_r;
  assign o_col_sel = sel_r;
  assign o_col_erase = erase_r;
  assign o_chip_sat = chip_sat_r;
  assign o_commit_valid = commit;
  assign o_commit_col = wait_col;
  assign o_blind_hit = blind_hit;
  assign o_cnt_blind = cnt_blind_r;
  assign o_cnt_dropped = cnt_dropped_r;
  assign o_cnt_veto = cnt_veto_r;
  assign o_event_end = event_end_r;
  assign o_free_count = free_in_depth;

  // Send the bunch count and column that the next edge opens, in the continuous build only
  if (BUILD == BUILD_CONT) begin : g_fmsg
    assign o_fmsg_valid = i_rst_n && !i_quiesce && !i_fmsg_stop;
    assign o_fmsg = '{ts: i_ts + 1'b1, col: open_en ? open_col : '0, valid: open_en};
  end else begin : g_no_fmsg
    logic unused_fmsg;
    assign o_fmsg_valid = 1'b0;
    assign o_fmsg = '0;
    assign unused_fmsg = i_fmsg_ready ^ i_fmsg_stop;
  end

  // Ignore the TS and the channels above this build
  logic unused_inputs;
  assign unused_inputs = ^{i_ts, i_hit, i_gain};

`ifndef SYNTHESIS

  // Check that every column is in exactly one state
  logic states_legal;

  always_comb begin
    states_legal = 1'b1;
    for (int column = 0; column < COL_MAX; column++) begin
      if (column < COLUMNS) begin
        if (!$onehot(
                {free_r[column], open_r[column], wait_r[column], held_r[column], core_r[column]}
            ))
          states_legal = 1'b0;
      end else if (free_r[column] || open_r[column] || wait_r[column] || held_r[column] || core_r[column]) begin
        states_legal = 1'b0;
      end
    end
  end

  a_one_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) states_legal)
  else $error("gr_colmgr: a column is not in exactly one state");

  a_speculative :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(open_r) && $onehot0(wait_r))
  else $error("gr_colmgr: more than one open or waiting column");

  a_erase_not_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (erase_nxt & free_r) == '0)
  else $error("gr_colmgr: erase of a free column");

  a_release_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_release & ~held_r) == '0)
  else $error("gr_colmgr: release of a column that is not held");

  a_sent_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (sent_mask & ~held_r) == '0 && (sent_mask & release_mask) == '0)
  else $error("gr_colmgr: column sent to the core while not held");

  a_sent_in_build :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sent_valid |-> int'(i_sent_col) < COLUMNS)
  else $error("gr_colmgr: column sent outside the build");

  a_return_core :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_ret_valid && i_ret_data.kind == RET_COLUMN) |-> (int'(i_ret_data.col) < COLUMNS && (return_mask & ~core_r) == '0))
  else $error("gr_colmgr: return of a column that is not with the core");

  a_return_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ret_valid |-> (i_ret_data.kind == RET_COLUMN || i_ret_data.kind == RET_EVENT_END))
  else $error("gr_colmgr: unknown return entry");

  a_quiet_when_quiesced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_quiesce |=> !o_col_sel_en)
  else $error("gr_colmgr: column opened while quiesced");

  a_open_in_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (open_nxt & ~depth_mask) == '0)
  else $error("gr_colmgr: column opened above the active depth");

  a_commit_blind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_commit_valid && o_blind_hit))
  else $error("gr_colmgr: committed and blind in one bunch");

  a_counts_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_cnt_blind && o_cnt_dropped))
  else $error("gr_colmgr: blind bunch counted twice");

  if (TRAIN) begin : g_train_checks
    a_dropped_full :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        dropped_count |-> !(|((free_r | open_r) & depth_mask)) && !decide)
    else $error("gr_colmgr: hits dropped while a column within the depth is not committed");
  end else begin : g_cont_checks
    a_no_dropped :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_cnt_dropped)
    else $error("gr_colmgr: hits dropped in the continuous build");
  end

  if (BUILD == BUILD_CONT) begin : g_fmsg_checks
    logic fmsg_last_valid_r;
    col_t fmsg_last_col_r;

    always_ff @(posedge i_clk) begin
      fmsg_last_valid_r <= o_fmsg.valid;
      fmsg_last_col_r   <= o_fmsg.col;
    end

    a_fmsg_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fmsg_valid |-> i_fmsg_ready)
    else $error("gr_colmgr: column message FIFO full");

    a_fmsg_matches_pins :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_fmsg_valid |=> o_col_sel_en == fmsg_last_valid_r && o_col_sel == fmsg_last_col_r)
    else $error("gr_colmgr: column message apart from the column opened");
  end

  a_rd_col_in_build :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(i_rd_col) < COLUMNS)
  else $error("gr_colmgr: read of a column outside the build");

  initial begin
    if (COLUMNS < MIN_DEPTH || COLUMNS > COL_MAX) $fatal(1, "gr_colmgr: COLUMNS out of range");
    if (CHANNELS < 1 || CHANNELS > CH_MAX) $fatal(1, "gr_colmgr: CHANNELS out of range");
  end

`endif

endmodule
