// Fine time stamp unit

module gr_fine
  import gr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Interpolator
    input  fine_regmask_t i_fine_ready,
    input  fine_taps_t    i_fine_taps,
    input  fine_count_t   i_fine_coarse_rise,
    input  fine_count_t   i_fine_coarse_fall,
    input  logic          i_fine_lock,
    output fine_sel_t     o_fine_sel,
    output logic          o_fine_clear,
    output fine_sel_t     o_fine_clear_sel,
    output fine_count_t   o_fine_count_rise,
    output fine_count_t   o_fine_count_fall,

    // Core copy of the bunch count
    input ts_t i_core_ts,

    // Column messages
    input  logic      i_msg_valid,
    output logic      o_msg_ready,
    input  fine_msg_t i_msg,

    // Stamp reads of the conversion drain
    input  logic         i_rd_req_valid,
    output logic         o_rd_req_ready,
    input  fine_rd_req_t i_rd_req,
    output logic         o_rd_rsp_valid,
    output fine_rd_rsp_t o_rd_rsp,

    // Completion and status
    output colmask_t o_col_done,
    output logic     o_locked,

    // Count pulses
    output logic o_cnt_bad_taps,
    output logic o_cnt_no_bunch,
    output logic o_cnt_lock_loss
);

  fine_cycle_t now;
  logic hq_room;
  logic rd_valid;
  fine_read_t rd;
  logic [CONT_CHANNELS-1:0] pending;
  logic sel_valid;
  ch_t sel;
  logic marker_req;
  ts_t marker_req_ts;
  logic marker_ack;
  logic ref_valid;
  ts_t ref_ts;
  logic h_valid;
  fine_hit_t h;
  fine_cand_t cand;
  logic h_ready;
  logic wr_valid;
  fine_wr_t wr;
  logic wr_ready;
  logic marker_valid;
  ts_t marker_ts;
  logic done_valid;
  ts_t done_ts;
  logic msg_ready_r;
  logic msg_take;

  // Take every message from the first cycle out of reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      msg_ready_r <= 1'b0;
    end else begin
      msg_ready_r <= 1'b1;
    end
  end

  assign o_msg_ready = msg_ready_r;
  assign msg_take = i_msg_valid && msg_ready_r;

  gr_fine_read u_read (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_fine_ready      (i_fine_ready),
      .i_fine_taps       (i_fine_taps),
      .i_fine_coarse_rise(i_fine_coarse_rise),
      .i_fine_coarse_fall(i_fine_coarse_fall),
      .i_fine_lock       (i_fine_lock),
      .o_fine_sel        (o_fine_sel),
      .o_fine_clear      (o_fine_clear),
      .o_fine_clear_sel  (o_fine_clear_sel),
      .o_fine_count_rise (o_fine_count_rise),
      .o_fine_count_fall (o_fine_count_fall),
      .o_now             (now),
      .i_hq_room         (hq_room),
      .o_rd_valid        (rd_valid),
      .o_rd              (rd),
      .o_pending         (pending),
      .o_sel_valid       (sel_valid),
      .o_sel             (sel),
      .i_marker_req      (marker_req),
      .i_marker_ts       (marker_req_ts),
      .o_marker_ack      (marker_ack),
      .o_locked          (o_locked),
      .o_cnt_bad_taps    (o_cnt_bad_taps),
      .o_cnt_lock_loss   (o_cnt_lock_loss)
  );

  gr_fine_hist u_hist (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_now      (now),
      .i_core_ts  (i_core_ts),
      .i_rd_valid (rd_valid),
      .i_rd       (rd),
      .o_hq_room  (hq_room),
      .i_msg_valid(msg_take),
      .i_msg      (i_msg),
      .o_ref_valid(ref_valid),
      .o_ref_ts   (ref_ts),
      .o_h_valid  (h_valid),
      .o_h        (h),
      .o_cand     (cand),
      .i_h_ready  (h_ready)
  );

  gr_fine_place u_place (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_h_valid     (h_valid),
      .i_h           (h),
      .i_cand        (cand),
      .o_h_ready     (h_ready),
      .o_wr_valid    (wr_valid),
      .o_wr          (wr),
      .i_wr_ready    (wr_ready),
      .o_marker_valid(marker_valid),
      .o_marker_ts   (marker_ts),
      .o_cnt_no_bunch(o_cnt_no_bunch)
  );

  gr_fine_store u_store (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_msg_valid   (msg_take),
      .i_msg         (i_msg),
      .i_wr_valid    (wr_valid),
      .i_wr          (wr),
      .o_wr_ready    (wr_ready),
      .i_rd_req_valid(i_rd_req_valid),
      .o_rd_req_ready(o_rd_req_ready),
      .i_rd_req      (i_rd_req),
      .o_rd_rsp_valid(o_rd_rsp_valid),
      .o_rd_rsp      (o_rd_rsp),
      .i_done_valid  (done_valid),
      .i_done_ts     (done_ts),
      .o_col_done    (o_col_done)
  );

  gr_fine_done u_done (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_core_ts     (i_core_ts),
      .i_ref_valid   (ref_valid),
      .i_ref_ts      (ref_ts),
      .i_pending     (pending),
      .i_sel_valid   (sel_valid),
      .i_sel         (sel),
      .o_marker_req  (marker_req),
      .o_marker_ts   (marker_req_ts),
      .i_marker_ack  (marker_ack),
      .i_marker_valid(marker_valid),
      .i_marker_ts   (marker_ts),
      .o_done_valid  (done_valid),
      .o_done_ts     (done_ts)
  );

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions

  a_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {
        o_fine_sel,
        o_fine_clear,
        o_fine_clear_sel,
        o_fine_count_rise,
        o_msg_ready,
        o_rd_rsp_valid,
        o_col_done,
        o_locked,
        o_cnt_bad_taps,
        o_cnt_no_bunch,
        o_cnt_lock_loss
      }
  ))
  else $error("gr_fine: control output unknown");

  a_answer_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_rsp_valid |-> !$isunknown(o_rd_rsp))
  else $error("gr_fine: stamp answer unknown");
`endif

endmodule
