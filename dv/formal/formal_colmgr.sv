// Column manager proof harness

module formal_colmgr
  import gr_pkg::*;
#(
    parameter int CHANNELS = 2,
    parameter int COLUMNS  = 4
) (
    input logic     i_gclk,
    input logic     i_clk,
    input logic     i_hit_any,
    input logic     i_noise_veto,
    input logic     i_running,
    input ncol_t    i_depth,
    input colmask_t i_release,
    input logic     i_sent_valid,
    input col_t     i_sent_col,
    input logic     i_ret_valid,
    input ret_t     i_ret_data,
    input logic     i_quiesce,
    input logic     i_free_core_cols
);

  localparam colmask_t BUILT = colmask_t'((64'd1 << COLUMNS) - 1);

  logic     [1:0] edges_r = '0;
  logic           rst_n;
  logic           sample;
  logic           col_sel_en;
  col_t           col_sel;
  colmask_t       col_erase;
  logic           commit_valid;
  col_t           commit_col;
  ncol_t          free_count;

  colmask_t       free;
  colmask_t       open;
  colmask_t       wait_mask;
  colmask_t       held;
  colmask_t       core;
  colmask_t       erase;
  colmask_t       depth_mask;
  logic           states_legal;
  logic           erase_disjoint;
  logic           select_due_r;
  colmask_t       erased_r;

  // Return whether at most one bit is set
  function automatic logic at_most_one(colmask_t mask);
    return (mask & (mask - colmask_t'(1))) == '0;
  endfunction

  // Reset for two edges
  always_ff @(posedge i_clk) if (edges_r != 2'd2) edges_r <= edges_r + 2'd1;

  assign rst_n = edges_r == 2'd2;

  gr_colmgr #(
      .BUILD   (BUILD_CONT),
      .CHANNELS(CHANNELS),
      .COLUMNS (COLUMNS)
  ) u_colmgr (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_hit           ('0),
      .i_gain          ('0),
      .i_hit_any       (i_hit_any),
      .i_noise_veto    (i_noise_veto),
      .i_ts            ('0),
      .i_bcid          ('0),
      .i_wrap          ('0),
      .i_running       (i_running),
      .i_depth         (i_depth),
      .i_release       (i_release),
      .i_sent_valid    (i_sent_valid),
      .i_sent_col      (i_sent_col),
      .i_ret_valid     (i_ret_valid),
      .o_ret_ready     (),
      .i_ret_data      (i_ret_data),
      .i_quiesce       (i_quiesce),
      .i_free_core_cols(i_free_core_cols),
      .i_rd_col        ('0),
      .o_rd_bcid       (),
      .o_rd_wrap       (),
      .o_rd_hit        (),
      .o_rd_gain       (),
      .o_col_sel_en    (col_sel_en),
      .o_col_sel       (col_sel),
      .o_col_erase     (col_erase),
      .o_chip_sat      (),
      .o_commit_valid  (commit_valid),
      .o_commit_col    (commit_col),
      .o_blind_hit     (),
      .o_cnt_blind     (),
      .o_cnt_dropped   (),
      .o_cnt_veto      (),
      .o_event_end     (),
      .o_free_count    (free_count),
      .o_fmsg_valid    (),
      .o_fmsg          (),
      .i_fmsg_ready    (1'b1),
      .i_fmsg_stop     (1'b0)
  );

  assign free       = u_colmgr.free_r;
  assign open       = u_colmgr.open_r;
  assign wait_mask  = u_colmgr.wait_r;
  assign held       = u_colmgr.held_r;
  assign core       = u_colmgr.core_r;
  assign erase      = u_colmgr.erase_nxt;
  assign depth_mask = u_colmgr.depth_mask;

`ifdef FORMAL
  // Release and send held columns, return columns the core holds
  always_comb begin
    if (rst_n) begin
      assume ((i_release & ~held) == '0);
      if (i_sent_valid) begin
        assume (int'(i_sent_col) < COLUMNS);
        assume (held[i_sent_col] && !i_release[i_sent_col]);
      end
      if (i_ret_valid) begin
        assume (i_ret_data.kind == RET_COLUMN || i_ret_data.kind == RET_EVENT_END);
        assume (!i_free_core_cols);
        if (i_ret_data.kind == RET_COLUMN) begin
          assume (int'(i_ret_data.col) < COLUMNS);
          assume (core[i_ret_data.col]);
        end
      end
    end
  end
`endif

  // Count the states a column is in
  function automatic logic [2:0] count_states(int column);
    return 3'(free[column]) + 3'(open[column]) + 3'(wait_mask[column]) + 3'(held[column]) +
        3'(core[column]);
  endfunction

  // Place every column in exactly one state
  always_comb begin
    states_legal = 1'b1;
    for (int column = 0; column < COL_MAX; column++) begin
      if (column < COLUMNS) begin
        if (count_states(column) != 3'd1) states_legal = 1'b0;
      end else if (free[column] || open[column] || wait_mask[column] || held[column] || core[column]) begin
        states_legal = 1'b0;
      end
    end
  end

  // Free each column from one source at a time
  assign erase_disjoint =
      (u_colmgr.reject_mask & (u_colmgr.release_mask | u_colmgr.return_mask | u_colmgr.core_free_mask)) == '0 &&
      (u_colmgr.release_mask & (u_colmgr.return_mask | u_colmgr.core_free_mask)) == '0 &&
      (u_colmgr.return_mask & u_colmgr.core_free_mask) == '0;

  // Note when a selection is due and which columns were freed
  always_ff @(posedge i_clk) begin
    select_due_r <= rst_n && i_running && !i_quiesce && ((free | erase) & depth_mask) != '0;
    erased_r     <= rst_n ? erase : '0;
  end

  // Check every step in the proof, and in the simulator only while the fast clock is low
  // because the stimulus and the state are out of step in its high half.
`ifdef FORMAL
  assign sample = 1'b1;
`else
  assign sample = !i_gclk;
`endif

  // Check the column states and the selection
  always_comb begin
    if (rst_n && sample) begin
      p_one_state : assert final (states_legal);
      p_free_once : assert final ((erase & free) == '0);
      p_free_one_source : assert final (erase_disjoint);
      p_speculative : assert final (at_most_one(open) && at_most_one(wait_mask));
      p_select_due : assert final (!select_due_r || col_sel_en);
      p_freed_selectable : assert final ((erased_r & ~(free | open)) == '0);
    end
  end

`ifndef FORMAL
  // Check the same in the simulator
  a_free_one_source :
  assert property (@(posedge i_clk) disable iff (!rst_n) erase_disjoint)
  else $error("formal_colmgr: column freed from two sources at once");

  a_select_due :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      (rst_n && i_running && !i_quiesce && ((free | erase) & depth_mask) != '0) |=> col_sel_en)
  else $error("formal_colmgr: no column selected while one was free");

  a_freed_selectable :
  assert property (@(posedge i_clk) disable iff (!rst_n) erase != '0 |=> (($past(
      erase
  ) & ~(free | open)) == '0))
  else $error("formal_colmgr: freed column neither free nor selected");
`endif

endmodule
