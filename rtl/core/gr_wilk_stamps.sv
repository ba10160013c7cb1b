// Stamp reads of the conversion

module gr_wilk_stamps
  import gr_pkg::*;
#(
    parameter int DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    // Settings and column from the stream
    input logic      i_cfg_load,
    input time_src_e i_cfg_time_src,
    input logic      i_start_column,
    input chmask_t   i_enable,
    input col_t      i_col,
    input chmask_t   i_hit,

    // Completion and the store port
    input  colmask_t     i_fine_done,
    output logic         o_req_valid,
    output fine_rd_req_t o_req,
    input  logic         i_req_ready,
    input  logic         i_rsp_valid,
    input  fine_rd_rsp_t i_rsp,

    // Drain
    input  logic         i_idle,
    input  logic         i_issue,
    input  logic         i_last,
    input  chmask_t      i_pick,
    input  ch_t          i_pick_ch,
    input  logic         i_move,
    output logic         o_fine,
    output logic         o_drain_go,
    output fine_rd_rsp_t o_stamp,
    output logic         o_col_no_stamp,
    output logic         o_cnt_no_stamp
);

  localparam int PTR_W = $clog2(DEPTH);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [PTR_W:0] level_t;

  time_src_e cfg_time_src_r;
  logic fine_r;
  logic done_seen_r;
  logic drain_open;

  // Reads ahead of the drain
  chmask_t fetch_left_r;
  logic fetch_any;
  ch_t fetch_ch;
  logic fetch;
  logic [FINE_RSP_LATENCY-1:0] inflight_r;
  level_t inflight_count;
  logic room;

  // Answer queue
  logic push;
  logic pop;
  fine_rd_rsp_t stamp_r[DEPTH];
  ptr_t write_ptr_r;
  ptr_t read_ptr_r;
  level_t level_r;
  fine_rd_rsp_t head;

  // Drained channel
  fine_rd_rsp_t d0_stamp_r;
  logic no_stamp;
  logic d0_no_stamp_r;
  logic col_no_stamp_r;

  // Take the time source of the CONFIG entry in force for each column
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_time_src_r <= CORE_CFG_RESET.time_src;
      fine_r <= 1'b0;
    end else begin
      if (i_cfg_load) begin
        cfg_time_src_r <= i_cfg_time_src;
      end
      if (i_start_column) begin
        fine_r <= cfg_time_src_r == TIME_SRC_FINE;
      end
    end
  end

  // Open the column's stamps once its bunch is complete
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || i_start_column) begin
      done_seen_r <= 1'b0;
    end else if (i_fine_done[i_col]) begin
      done_seen_r <= 1'b1;
    end
  end

  assign drain_open = done_seen_r || i_fine_done[i_col];

  // Read in the drain's channel order. An answer cannot wait, so a read is
  // asked only while the queue has an entry for it and for those in flight.
  always_comb begin
    inflight_count = '0;
    for (int stage = 0; stage < FINE_RSP_LATENCY; stage++) begin
      inflight_count = inflight_count + level_t'(inflight_r[stage]);
    end
  end

  assign room = level_r + inflight_count < level_t'(DEPTH);
  assign {fetch_any, fetch_ch} = fine_lowest_set(fetch_left_r);
  assign o_req_valid = fine_r && drain_open && fetch_any && room;
  assign o_req = '{col: i_col, ch: fetch_ch};
  assign fetch = o_req_valid && i_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      fetch_left_r <= '0;
      inflight_r   <= '0;
    end else begin
      if (i_start_column) begin
        fetch_left_r <= (cfg_time_src_r == TIME_SRC_FINE) ? i_enable : '0;
      end else if (fetch) begin
        fetch_left_r <= fetch_left_r & ~(chmask_t'(1) << fetch_ch);
      end
      inflight_r <= {inflight_r[FINE_RSP_LATENCY-2:0], fetch};
    end
  end

  // Queue the answers for the drain
  assign push = inflight_r[FINE_RSP_LATENCY-1] && i_rsp_valid;
  assign pop  = i_issue && fine_r && !i_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      write_ptr_r <= '0;
      read_ptr_r  <= '0;
      level_r     <= '0;
    end else begin
      write_ptr_r <= write_ptr_r + ptr_t'(push);
      read_ptr_r  <= read_ptr_r + ptr_t'(pop);
      level_r     <= level_r + level_t'(push) - level_t'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      stamp_r[write_ptr_r] <= i_rsp;
    end
  end

  assign head = stamp_r[read_ptr_r];
  assign o_drain_go = !fine_r || (drain_open && (i_last || level_r != '0));

  // Carry the stamp with the drained channel and note a hit without one
  assign no_stamp = pop && |(i_pick & i_hit) && !head.valid;

  always_ff @(posedge i_clk) begin
    if (i_issue) begin
      d0_stamp_r <= head;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      d0_no_stamp_r  <= 1'b0;
      col_no_stamp_r <= 1'b0;
    end else begin
      if (i_issue) begin
        d0_no_stamp_r <= no_stamp;
      end
      if (i_start_column) begin
        col_no_stamp_r <= 1'b0;
      end else if (no_stamp) begin
        col_no_stamp_r <= 1'b1;
      end
    end
  end

  assign o_fine = fine_r;
  assign o_stamp = d0_stamp_r;
  assign o_col_no_stamp = col_no_stamp_r;
  assign o_cnt_no_stamp = i_move && d0_no_stamp_r && !i_abort;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions

  initial begin
    if (DEPTH != (1 << PTR_W)) $fatal(1, "gr_wilk_stamps: DEPTH must be a power of two");
    if (FINE_RSP_LATENCY < 2) $fatal(1, "gr_wilk_stamps: answer latency below two cycles");
  end

  // Follow every grant to its answer, through aborts as well
  logic [FINE_RSP_LATENCY-1:0] granted_r;
  ch_t [FINE_RSP_LATENCY-1:0] granted_ch_r;
  ch_t queued_ch_r[DEPTH];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      granted_r <= '0;
    end else begin
      granted_r <= {granted_r[FINE_RSP_LATENCY-2:0], fetch};
    end
    granted_ch_r <= {granted_ch_r[FINE_RSP_LATENCY-2:0], o_req.ch};
    if (push) queued_ch_r[write_ptr_r] <= granted_ch_r[FINE_RSP_LATENCY-1];
  end

  a_drain_after_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      (i_issue && fine_r) |-> (done_seen_r || i_fine_done[i_col]))
  else $error("gr_wilk_stamps: drain of column %0d before its bunch is complete", i_col);

  a_read_after_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      o_req_valid |-> fine_r && !i_idle && (done_seen_r || i_fine_done[o_req.col]))
  else $error("gr_wilk_stamps: stamp read of column %0d before its bunch is complete", o_req.col);

  a_read_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      (o_req_valid && !i_req_ready) |=> o_req_valid && $stable(
      o_req
  ))
  else $error("gr_wilk_stamps: stamp read withdrawn before its grant");

  a_answer_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rsp_valid == granted_r[FINE_RSP_LATENCY-1])
  else $error("gr_wilk_stamps: stamp answer apart from its grant");

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      push |-> int'(level_r) < DEPTH)
  else $error("gr_wilk_stamps: answer queue overflow");

  a_stamp_of_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      pop |-> level_r != '0 && queued_ch_r[read_ptr_r] == i_pick_ch)
  else $error("gr_wilk_stamps: stamp drained with another channel");

  a_stamps_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      i_idle |-> fetch_left_r == '0 && level_r == '0 && inflight_r == '0)
  else $error("gr_wilk_stamps: stamps left after the column");
`endif

endmodule
