// Clock-domain crossings of one top

module gr_xdom #(
    parameter int STREAM_W = 64,
    parameter int B2C_DEPTH_LOG2 = 3,
    parameter int RET_W = 8,
    parameter int RET_DEPTH_LOG2 = 3,
    parameter int UPW_W = 34,
    parameter int UPF_DEPTH_LOG2 = 4,
    parameter int REQ_W = 32,
    parameter int RSP_W = 32,
    parameter int LEVELS_C2B = 1,
    parameter int LEVELS_B2C = 1,
    parameter int COUNTS_C2B = 1,
    parameter int COUNT_W = 4,
    parameter bit TP_ARRAY = 1'b0,
    parameter int TS_W = 9,
    parameter int TP_SLOT_W = 6,
    parameter int TP_ENTRY_W = 38,
    parameter bit FINE_MSG = 1'b0,
    parameter int FINE_MSG_W = 15,
    parameter int FINE_MSG_DEPTH_LOG2 = 2,
    parameter int TAB_MSG_W = 34
) (
    // Clocks and external reset
    input logic i_clk_bx,
    input logic i_clk_core,
    input logic i_rst_n,

    // Domain resets
    output logic o_bx_rst_n,
    output logic o_core_rst_n,
    output logic o_bx_srst_n,
    output logic o_core_srst_n,

    // Soft-reset handshake, bunch side
    input  logic i_bx_sreq,
    input  logic i_core_sreq,
    input  logic i_up_idle,
    output logic o_up_hold,
    output logic o_bx_quiesce,
    output logic o_bx_free_core_cols,
    output logic o_bx_xclr,
    output logic o_core_in_reset,
    output logic o_sreset_done,
    output logic o_sreset_which,
    output logic o_sreset_busy,

    // Soft-reset handshake, core side
    output logic o_core_abort,

    // Stream, bunch to core
    input  logic                    i_b2c_w_valid,
    output logic                    o_b2c_w_ready,
    input  logic [    STREAM_W-1:0] i_b2c_w_data,
    output logic [B2C_DEPTH_LOG2:0] o_b2c_w_level,
    output logic                    o_b2c_r_valid,
    input  logic                    i_b2c_r_ready,
    output logic [    STREAM_W-1:0] o_b2c_r_data,
    output logic [B2C_DEPTH_LOG2:0] o_b2c_r_level,

    // Returned columns, core to bunch
    input  logic                    i_ret_w_valid,
    output logic                    o_ret_w_ready,
    input  logic [       RET_W-1:0] i_ret_w_data,
    output logic [RET_DEPTH_LOG2:0] o_ret_w_level,
    output logic                    o_ret_r_valid,
    input  logic                    i_ret_r_ready,
    output logic [       RET_W-1:0] o_ret_r_data,
    output logic [RET_DEPTH_LOG2:0] o_ret_r_level,

    // Uplink words, core to bunch
    input  logic                    i_upf_w_valid,
    output logic                    o_upf_w_ready,
    input  logic [       UPW_W-1:0] i_upf_w_data,
    output logic [UPF_DEPTH_LOG2:0] o_upf_w_level,
    output logic                    o_upf_r_valid,
    input  logic                    i_upf_r_ready,
    output logic [       UPW_W-1:0] o_upf_r_data,
    output logic [UPF_DEPTH_LOG2:0] o_upf_r_level,

    // Mailbox, bunch requests and core answers
    input  logic             i_mb_req_valid,
    output logic             o_mb_req_ready,
    input  logic [REQ_W-1:0] i_mb_req_data,
    output logic             o_mb_rsp_valid,
    output logic [RSP_W-1:0] o_mb_rsp_data,
    output logic             o_mb_rsp_not_ready,
    output logic             o_mb_creq_valid,
    output logic [REQ_W-1:0] o_mb_creq_data,
    input  logic             i_mb_crsp_valid,
    input  logic [RSP_W-1:0] i_mb_crsp_data,

    // Level synchronizers
    input  logic [LEVELS_C2B-1:0] i_levels_c2b,
    output logic [LEVELS_C2B-1:0] o_levels_c2b,
    input  logic [LEVELS_B2C-1:0] i_levels_b2c,
    output logic [LEVELS_B2C-1:0] o_levels_b2c,

    // Counts, core pulses to bunch increments
    input  logic [COUNTS_C2B-1:0]              i_counts_c2b,
    output logic [COUNTS_C2B-1:0][COUNT_W-1:0] o_counts_c2b,

    // Bunch count, Gray code in the bunch domain and binary in the core
    input  logic [TS_W-1:0] i_ts_gray,
    output logic [TS_W-1:0] o_core_ts,

    // Trigger-primitive result array, written by the core and read by the bunch side
    input  logic                  i_tp_w_valid,
    input  logic [ TP_SLOT_W-1:0] i_tp_w_slot,
    input  logic [TP_ENTRY_W-1:0] i_tp_w_data,
    input  logic [ TP_SLOT_W-1:0] i_tp_r_slot,
    output logic [TP_ENTRY_W-1:0] o_tp_r_data,

    // Column messages, bunch to core
    input  logic                  i_fmsg_w_valid,
    output logic                  o_fmsg_w_ready,
    input  logic [FINE_MSG_W-1:0] i_fmsg_w_data,
    output logic                  o_fmsg_r_valid,
    input  logic                  i_fmsg_r_ready,
    output logic [FINE_MSG_W-1:0] o_fmsg_r_data,

    // Table-signature messages, core to bunch, one at a time
    input  logic                 i_tab_msg_valid,
    output logic                 o_tab_msg_ready,
    input  logic [TAB_MSG_W-1:0] i_tab_msg,
    output logic                 o_tab_msg_valid,
    output logic [TAB_MSG_W-1:0] o_tab_msg,

    // Table restart epoch, bunch to core
    input  logic i_tab_epoch,
    output logic o_tab_epoch
);

  logic bx_rst_n;
  logic core_rst_n;
  logic bx_xclr;
  logic bx_quiesce;
  logic core_xclr;
  logic core_in_reset;
  logic core_mb_rst_n;

  // ---------------------------------------------------------------------------
  // Resets

  gr_cell_rst_sync u_rst_sync (
      .i_clk_bx    (i_clk_bx),
      .i_clk_core  (i_clk_core),
      .i_rst_n     (i_rst_n),
      .o_bx_rst_n  (bx_rst_n),
      .o_core_rst_n(core_rst_n)
  );

  gr_sreset_hs u_sreset_hs (
      .i_clk_bx           (i_clk_bx),
      .i_bx_rst_n         (bx_rst_n),
      .i_bx_sreq          (i_bx_sreq),
      .i_core_sreq        (i_core_sreq),
      .i_up_idle          (i_up_idle),
      .o_up_hold          (o_up_hold),
      .o_bx_quiesce       (bx_quiesce),
      .o_bx_free_core_cols(o_bx_free_core_cols),
      .o_bx_xclr          (bx_xclr),
      .o_bx_srst_n        (o_bx_srst_n),
      .o_core_in_reset    (core_in_reset),
      .o_sreset_done      (o_sreset_done),
      .o_sreset_which     (o_sreset_which),
      .o_busy             (o_sreset_busy),
      .i_clk_core         (i_clk_core),
      .i_core_rst_n       (core_rst_n),
      .o_core_abort       (o_core_abort),
      .o_core_xclr        (core_xclr),
      .o_core_srst_n      (o_core_srst_n)
  );

  assign o_bx_rst_n = bx_rst_n;
  assign o_core_rst_n = core_rst_n;
  assign o_bx_quiesce = bx_quiesce;
  assign o_bx_xclr = bx_xclr;
  assign o_core_in_reset = core_in_reset;

  // ---------------------------------------------------------------------------
  // FIFOs. The bunch side of each one stops at quiesce, before the core
  // clears its side, because the core pointers then jump back to zero.

  gr_afifo #(
      .WIDTH     (STREAM_W),
      .DEPTH_LOG2(B2C_DEPTH_LOG2)
  ) u_b2c_fifo (
      .i_wclk   (i_clk_bx),
      .i_wrst_n (bx_rst_n),
      .i_wclr   (bx_xclr),
      .i_wstop  (bx_quiesce),
      .i_w_valid(i_b2c_w_valid),
      .o_w_ready(o_b2c_w_ready),
      .i_w_data (i_b2c_w_data),
      .o_w_level(o_b2c_w_level),
      .i_rclk   (i_clk_core),
      .i_rrst_n (core_rst_n),
      .i_rclr   (core_xclr),
      .i_rstop  (1'b0),
      .o_r_valid(o_b2c_r_valid),
      .i_r_ready(i_b2c_r_ready),
      .o_r_data (o_b2c_r_data),
      .o_r_level(o_b2c_r_level)
  );

  gr_afifo #(
      .WIDTH     (RET_W),
      .DEPTH_LOG2(RET_DEPTH_LOG2)
  ) u_ret_fifo (
      .i_wclk   (i_clk_core),
      .i_wrst_n (core_rst_n),
      .i_wclr   (core_xclr),
      .i_wstop  (1'b0),
      .i_w_valid(i_ret_w_valid),
      .o_w_ready(o_ret_w_ready),
      .i_w_data (i_ret_w_data),
      .o_w_level(o_ret_w_level),
      .i_rclk   (i_clk_bx),
      .i_rrst_n (bx_rst_n),
      .i_rclr   (bx_xclr),
      .i_rstop  (bx_quiesce),
      .o_r_valid(o_ret_r_valid),
      .i_r_ready(i_ret_r_ready),
      .o_r_data (o_ret_r_data),
      .o_r_level(o_ret_r_level)
  );

  gr_afifo #(
      .WIDTH     (UPW_W),
      .DEPTH_LOG2(UPF_DEPTH_LOG2)
  ) u_upf_fifo (
      .i_wclk   (i_clk_core),
      .i_wrst_n (core_rst_n),
      .i_wclr   (core_xclr),
      .i_wstop  (1'b0),
      .i_w_valid(i_upf_w_valid),
      .o_w_ready(o_upf_w_ready),
      .i_w_data (i_upf_w_data),
      .o_w_level(o_upf_w_level),
      .i_rclk   (i_clk_bx),
      .i_rrst_n (bx_rst_n),
      .i_rclr   (bx_xclr),
      .i_rstop  (bx_quiesce),
      .o_r_valid(o_upf_r_valid),
      .i_r_ready(i_upf_r_ready),
      .o_r_data (o_upf_r_data),
      .o_r_level(o_upf_r_level)
  );

  // ---------------------------------------------------------------------------
  // Mailbox. The bunch side stays up for the configuration unit; the core
  // side is cleared with the other crossings.

  assign core_mb_rst_n = core_rst_n && !core_xclr;

  gr_mailbox #(
      .REQ_W(REQ_W),
      .RSP_W(RSP_W)
  ) u_mailbox (
      .i_bclk         (i_clk_bx),
      .i_brst_n       (bx_rst_n),
      .i_req_valid    (i_mb_req_valid),
      .o_req_ready    (o_mb_req_ready),
      .i_req_data     (i_mb_req_data),
      .o_rsp_valid    (o_mb_rsp_valid),
      .o_rsp_data     (o_mb_rsp_data),
      .o_rsp_not_ready(o_mb_rsp_not_ready),
      .i_core_in_reset(core_in_reset),
      .i_cclk         (i_clk_core),
      .i_crst_n       (core_mb_rst_n),
      .o_creq_valid   (o_mb_creq_valid),
      .o_creq_data    (o_mb_creq_data),
      .i_crsp_valid   (i_mb_crsp_valid),
      .i_crsp_data    (i_mb_crsp_data)
  );

  // ---------------------------------------------------------------------------
  // Counts. Each one crosses as a Gray-coded running count, so that several
  // pulses within one bunch clock still add up. Only the hard reset clears
  // the counts, because a soft reset must neither add nor drop one.

  logic [COUNTS_C2B-1:0][COUNT_W-1:0] count_gray;
  logic [COUNTS_C2B-1:0][COUNT_W-1:0] count_gray_bx;

  for (genvar count = 0; count < COUNTS_C2B; count++) begin : g_count
    logic [COUNT_W-1:0] total_r;
    logic [COUNT_W-1:0] total_nxt;
    logic [COUNT_W-1:0] gray_r;
    logic [COUNT_W-1:0] seen_r;
    logic [COUNT_W-1:0] seen_nxt;
    logic [COUNT_W-1:0] step_r;

    // Count the pulses in the core
    assign total_nxt = total_r + COUNT_W'(i_counts_c2b[count]);

    always_ff @(posedge i_clk_core) begin
      if (!core_rst_n) begin
        total_r <= '0;
        gray_r  <= '0;
      end else begin
        total_r <= total_nxt;
        gray_r  <= total_nxt ^ (total_nxt >> 1);
      end
    end

    assign count_gray[count] = gray_r;

    // Turn the synchronized count back into binary and add what came since the last bunch
    always_comb begin
      seen_nxt = '0;
      for (int bit_index = 0; bit_index < COUNT_W; bit_index++) begin
        seen_nxt[bit_index] = ^(count_gray_bx[count] >> bit_index);
      end
    end

    always_ff @(posedge i_clk_bx) begin
      if (!bx_rst_n) begin
        seen_r <= '0;
        step_r <= '0;
      end else begin
        seen_r <= seen_nxt;
        step_r <= seen_nxt - seen_r;
      end
    end

    assign o_counts_c2b[count] = step_r;
  end

  // ---------------------------------------------------------------------------
  // Level synchronizers

  gr_sync_bit #(
      .WIDTH(LEVELS_C2B + COUNTS_C2B * COUNT_W)
  ) u_levels_to_bx (
      .i_clk  (i_clk_bx),
      .i_rst_n(bx_rst_n),
      .i_d    ({count_gray, i_levels_c2b}),
      .o_q    ({count_gray_bx, o_levels_c2b})
  );

  gr_sync_bit #(
      .WIDTH(LEVELS_B2C)
  ) u_levels_to_core (
      .i_clk  (i_clk_core),
      .i_rst_n(core_rst_n),
      .i_d    (i_levels_b2c),
      .o_q    (o_levels_b2c)
  );

  // ---------------------------------------------------------------------------
  // Trigger primitives. The bunch count and the array run through both soft
  // resets, so the handshake's clear leaves them alone.

  if (TP_ARRAY) begin : g_tp
    logic [TS_W-1:0] ts_gray_core;

    gr_sync_bit #(
        .WIDTH(TS_W)
    ) u_ts_to_core (
        .i_clk  (i_clk_core),
        .i_rst_n(core_rst_n),
        .i_d    (i_ts_gray),
        .o_q    (ts_gray_core)
    );

    // Turn the count back into binary without a register, so that it comes out
    // of the synchronizer in step with the discriminators
    always_comb begin
      for (int bit_index = 0; bit_index < TS_W; bit_index++) begin
        o_core_ts[bit_index] = ^(ts_gray_core >> bit_index);
      end
    end

    gr_tp_array #(
        .SLOT_W (TP_SLOT_W),
        .ENTRY_W(TP_ENTRY_W)
    ) u_tp_array (
        .i_wclk   (i_clk_core),
        .i_w_valid(i_tp_w_valid),
        .i_w_slot (i_tp_w_slot),
        .i_w_data (i_tp_w_data),
        .i_rclk   (i_clk_bx),
        .i_r_slot (i_tp_r_slot),
        .o_r_data (o_tp_r_data)
    );
  end else begin : g_no_tp
    logic unused_tp;

    assign o_core_ts   = '0;
    assign o_tp_r_data = '0;
    assign unused_tp   = ^{i_ts_gray, i_tp_w_valid, i_tp_w_slot, i_tp_w_data, i_tp_r_slot};
  end

  // ---------------------------------------------------------------------------
  // Column messages. The FIFO is cleared with the others, and its writes stop
  // until the core is seen out of reset, because gr_fine takes no message
  // before then.

  if (FINE_MSG) begin : g_fmsg
    logic [FINE_MSG_DEPTH_LOG2:0] unused_w_level;
    logic [FINE_MSG_DEPTH_LOG2:0] unused_r_level;

    gr_afifo #(
        .WIDTH     (FINE_MSG_W),
        .DEPTH_LOG2(FINE_MSG_DEPTH_LOG2)
    ) u_fmsg_fifo (
        .i_wclk   (i_clk_bx),
        .i_wrst_n (bx_rst_n),
        .i_wclr   (bx_xclr),
        .i_wstop  (core_in_reset),
        .i_w_valid(i_fmsg_w_valid),
        .o_w_ready(o_fmsg_w_ready),
        .i_w_data (i_fmsg_w_data),
        .o_w_level(unused_w_level),
        .i_rclk   (i_clk_core),
        .i_rrst_n (core_rst_n),
        .i_rclr   (core_xclr),
        .i_rstop  (1'b0),
        .o_r_valid(o_fmsg_r_valid),
        .i_r_ready(i_fmsg_r_ready),
        .o_r_data (o_fmsg_r_data),
        .o_r_level(unused_r_level)
    );
  end else begin : g_no_fmsg
    logic unused_fmsg;

    assign o_fmsg_w_ready = 1'b0;
    assign o_fmsg_r_valid = 1'b0;
    assign o_fmsg_r_data  = '0;
    assign unused_fmsg    = ^{i_fmsg_w_valid, i_fmsg_w_data, i_fmsg_r_ready};
  end

  // ---------------------------------------------------------------------------
  // Table-signature messages. A toggle of the request carries each message,
  // and the bunch side answers with a toggle of the acknowledge. The core
  // holds the data until the acknowledge comes back, and the bunch side reads
  // it only after the synchronized request. Only the domain resets of i_rst_n
  // clear this crossing, so that a soft reset neither drops nor repeats a
  // message.

  logic tab_req_r;
  logic tab_ack_r;
  logic tab_req_bx;
  logic tab_ack_core;
  logic tab_busy;
  logic tab_take;
  logic tab_arrive;
  logic [TAB_MSG_W-1:0] tab_data_r;
  logic tab_valid_r;
  logic [TAB_MSG_W-1:0] tab_msg_r;

  // Send from the core
  assign tab_busy = (tab_req_r != tab_ack_core);
  assign o_tab_msg_ready = core_rst_n && !tab_busy;
  assign tab_take = i_tab_msg_valid && o_tab_msg_ready;

  always_ff @(posedge i_clk_core) begin
    if (!core_rst_n) begin
      tab_req_r <= 1'b0;
    end else if (tab_take) begin
      tab_req_r <= !tab_req_r;
    end
  end

  always_ff @(posedge i_clk_core) begin
    if (tab_take) begin
      tab_data_r <= i_tab_msg;
    end
  end

  gr_sync_bit u_tab_req_sync (
      .i_clk  (i_clk_bx),
      .i_rst_n(bx_rst_n),
      .i_d    (tab_req_r),
      .o_q    (tab_req_bx)
  );

  // Receive in the bunch domain
  assign tab_arrive = (tab_req_bx != tab_ack_r);

  always_ff @(posedge i_clk_bx) begin
    if (!bx_rst_n) begin
      tab_ack_r   <= 1'b0;
      tab_valid_r <= 1'b0;
    end else begin
      tab_ack_r   <= tab_req_bx;
      tab_valid_r <= tab_arrive;
    end
  end

  always_ff @(posedge i_clk_bx) begin
    if (!bx_rst_n) begin
      tab_msg_r <= '0;
    end else if (tab_arrive) begin
      tab_msg_r <= tab_data_r;
    end
  end

  gr_sync_bit u_tab_ack_sync (
      .i_clk  (i_clk_core),
      .i_rst_n(core_rst_n),
      .i_d    (tab_ack_r),
      .o_q    (tab_ack_core)
  );

  assign o_tab_msg_valid = tab_valid_r;
  assign o_tab_msg = tab_msg_r;

  gr_sync_bit u_tab_epoch_sync (
      .i_clk  (i_clk_core),
      .i_rst_n(core_rst_n),
      .i_d    (i_tab_epoch),
      .o_q    (o_tab_epoch)
  );

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions

  logic bx_xclr_past;
  logic core_xclr_past;

  always_ff @(posedge i_clk_bx) bx_xclr_past <= bx_xclr;
  always_ff @(posedge i_clk_core) core_xclr_past <= core_xclr;

  // Both sides of every crossing are in clear together
  a_bx_clear_inside_core_clear :
  assert property (@(posedge i_clk_bx) disable iff (!bx_rst_n)
      (bx_xclr && !bx_xclr_past) |-> core_xclr)
  else $error("gr_xdom: bunch side cleared while the core side was not");

  a_bx_stopped_in_clear :
  assert property (@(posedge i_clk_bx) disable iff (!bx_rst_n) bx_xclr |-> bx_quiesce)
  else $error("gr_xdom: bunch side cleared while not stopped");

  a_core_release_inside_bx_clear :
  assert property (@(posedge i_clk_core) disable iff (!core_rst_n)
      (core_xclr_past && !core_xclr) |-> bx_xclr)
  else $error("gr_xdom: core side released after the bunch side");

  // The bunch side takes the advance of a count between two of its samples
  // modulo 2^COUNT_W, so every advance must stay below that. Exact totals
  // sampled at the bunch edges check it, which the synchronizer only delays.
  for (genvar count = 0; count < COUNTS_C2B; count++) begin : g_count_checks
    longint total_exact;
    longint sample_now;
    longint sample_last;

    always_ff @(posedge i_clk_core) begin
      if (!core_rst_n) begin
        total_exact <= 0;
      end else begin
        total_exact <= total_exact + longint'(i_counts_c2b[count]);
      end
    end

    always_ff @(posedge i_clk_bx) begin
      sample_now  <= total_exact;
      sample_last <= sample_now;
    end

    a_count_step_fits :
    assert property (@(posedge i_clk_bx) disable iff (!bx_rst_n)
        sample_now - sample_last < (longint'(1) << COUNT_W))
    else
      $error(
          "gr_xdom: count %0d advanced by %0d within one bunch clock",
          count,
          sample_now - sample_last
      );
  end

  // Table messages: data held while a request is out, and one bunch pulse per message.
  // The pulses are counted at the edge that starts each one, which is also the edge
  // that returns the acknowledge, so the core can take the next message before the
  // pulse ends.
  int tab_taken;
  int tab_pulses;

  always_ff @(posedge i_clk_core) begin
    if (!core_rst_n) begin
      tab_taken <= 0;
    end else if (tab_take) begin
      tab_taken <= tab_taken + 1;
    end
  end

  always_ff @(posedge i_clk_bx) begin
    if (!bx_rst_n) begin
      tab_pulses <= 0;
    end else if (tab_arrive) begin
      tab_pulses <= tab_pulses + 1;
    end
  end

  a_tab_data_held :
  assert property (@(posedge i_clk_core) disable iff (!core_rst_n) tab_busy |=> $stable(tab_data_r))
  else $error("gr_xdom: table message changed while its request was out");

  a_tab_ready_idle :
  assert property (@(posedge i_clk_core) disable iff (!core_rst_n) o_tab_msg_ready |-> !tab_busy)
  else $error("gr_xdom: table message taken while the crossing was busy");

  a_tab_one_pulse :
  assert property (@(posedge i_clk_bx) disable iff (!bx_rst_n || !core_rst_n)
      o_tab_msg_valid |=> !o_tab_msg_valid)
  else $error("gr_xdom: table message pulse longer than one bunch clock");

  a_tab_pulse_per_message :
  assert property (@(posedge i_clk_bx) disable iff (!bx_rst_n || !core_rst_n)
      (tab_pulses <= tab_taken) && (tab_taken - tab_pulses <= 1))
  else $error("gr_xdom: %0d table messages sent and %0d received", tab_taken, tab_pulses);

  a_tab_data_seen :
  assert property (@(posedge i_clk_bx) disable iff (!bx_rst_n || !core_rst_n)
      tab_arrive |=> (o_tab_msg_valid && o_tab_msg == $past(
      tab_data_r
  )))
  else $error("gr_xdom: table message received apart from the one sent");

  if (FINE_MSG) begin : g_fmsg_checks
    // Every message offered outside a handshake finds room
    a_fmsg_never_full :
    assert property (@(posedge i_clk_bx) disable iff (!bx_rst_n)
        (i_fmsg_w_valid && !core_in_reset && !bx_xclr) |-> o_fmsg_w_ready)
    else $error("gr_xdom: column message FIFO full");
  end
`endif

endmodule
