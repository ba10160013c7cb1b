// Crossings testbench

`timescale 1ps / 1ps

module tb_xdom;

  localparam int STREAM_W = 20;
  localparam int B2C_DEPTH_LOG2 = 3;
  localparam int RET_W = 10;
  localparam int RET_DEPTH_LOG2 = 3;
  localparam int UPW_W = 34;
  localparam int UPF_DEPTH_LOG2 = 4;
  localparam int REQ_W = 24;
  localparam int RSP_W = 16;
  localparam int LEVELS_C2B = 3;
  localparam int LEVELS_B2C = 2;
  localparam int COUNTS_C2B = 2;
  localparam int COUNT_W = 4;
  localparam int COUNT_GAP = 12;
  localparam int COUNT_LATENCY = 7;
  localparam longint DRIVE = 1;
  localparam longint SPEC_HANDSHAKE_BX = 12;
  localparam int TS_W = 9;
  localparam int TP_SLOT_W = 6;
  localparam int TP_ENTRY_W = 38;
  localparam int FINE_MSG_W = 15;
  localparam int TP_WRITE_AGE = 3;
  localparam int TP_READ_AGE = 8;
  localparam int TAB_MSG_W = 34;
  localparam int TAB_RATE = 20;
  localparam longint TAB_LATENCY_LIMIT = 20;

  // ---------------------------------------------------------------------------
  // Settings

  int bx_ps;
  int core_ps;
  int jitter_ps;
  int cycles;
  int soft_resets;
  int hard_resets;
  bit mb_race;
  longint max_cycles;
  int errors;

  initial begin
    if (!$value$plusargs("bx_ps=%d", bx_ps)) bx_ps = 25000;
    if (!$value$plusargs("core_ps=%d", core_ps)) core_ps = 2604;
    if (!$value$plusargs("jitter_ps=%d", jitter_ps)) jitter_ps = 0;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("soft_resets=%d", soft_resets)) soft_resets = 1;
    if (!$value$plusargs("hard_resets=%d", hard_resets)) hard_resets = 1;
    mb_race = $test$plusargs("mb_race");
    tab_seed = bx_ps ^ (core_ps << 3) ^ (jitter_ps << 7) ^ cycles;
    max_cycles = 3 * cycles + 20000;
  end

  function automatic void error(string message);
    errors++;
    if (errors <= 30) $display("%t ERROR %s", $time, message);
    if (errors == 200) $fatal(1, "FAIL: tb_xdom stopped after 200 errors");
  endfunction

  // ---------------------------------------------------------------------------
  // Clocks

  logic clk_bx;
  logic clk_core;
  logic rst_n;

  initial begin
    clk_bx = 1'b0;
    #1000;
    forever begin
      #(bx_ps / 2) clk_bx = 1'b1;
      #(bx_ps - bx_ps / 2) clk_bx = 1'b0;
    end
  end

  initial begin
    int half;
    clk_core = 1'b0;
    #($urandom_range(1000, 1000 + core_ps));
    forever begin
      half = core_ps / 2;
      if (jitter_ps > 0) half += $urandom_range(0, 2 * jitter_ps) - jitter_ps;
      #(half) clk_core = 1'b1;
      half = core_ps - core_ps / 2;
      if (jitter_ps > 0) half += $urandom_range(0, 2 * jitter_ps) - jitter_ps;
      #(half) clk_core = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Device under test

  logic bx_rst_n;
  logic core_rst_n;
  logic bx_srst_n;
  logic core_srst_n;
  logic bx_sreq;
  logic core_sreq;
  logic up_idle;
  logic up_hold;
  logic bx_quiesce;
  logic free_core_cols;
  logic core_in_reset;
  logic sreset_done;
  logic sreset_which;
  logic sreset_busy;
  logic core_abort;
  logic bx_xclr;

  logic stream_w_valid;
  logic stream_w_ready;
  logic [STREAM_W-1:0] stream_w_data;
  logic [B2C_DEPTH_LOG2:0] stream_w_level;
  logic stream_r_valid;
  logic stream_r_ready;
  logic [STREAM_W-1:0] stream_r_data;
  logic [B2C_DEPTH_LOG2:0] stream_r_level;

  logic ret_w_valid;
  logic ret_w_ready;
  logic [RET_W-1:0] ret_w_data;
  logic [RET_DEPTH_LOG2:0] ret_w_level;
  logic ret_r_valid;
  logic ret_r_ready;
  logic [RET_W-1:0] ret_r_data;
  logic [RET_DEPTH_LOG2:0] ret_r_level;

  logic up_w_valid;
  logic up_w_ready;
  logic [UPW_W-1:0] up_w_data;
  logic [UPF_DEPTH_LOG2:0] up_w_level;
  logic up_r_valid;
  logic up_r_ready;
  logic [UPW_W-1:0] up_r_data;
  logic [UPF_DEPTH_LOG2:0] up_r_level;

  logic mb_req_valid;
  logic mb_req_ready;
  logic [REQ_W-1:0] mb_req_data;
  logic mb_rsp_valid;
  logic [RSP_W-1:0] mb_rsp_data;
  logic mb_rsp_not_ready;
  logic mb_creq_valid;
  logic [REQ_W-1:0] mb_creq_data;
  logic mb_crsp_valid;
  logic [RSP_W-1:0] mb_crsp_data;

  logic [LEVELS_C2B-1:0] core_levels;
  logic [LEVELS_C2B-1:0] bx_levels_out;
  logic [LEVELS_B2C-1:0] bx_levels;
  logic [LEVELS_B2C-1:0] core_levels_out;
  logic [COUNTS_C2B-1:0] core_counts;
  logic [COUNTS_C2B-1:0][COUNT_W-1:0] bx_counts;

  logic [TS_W-1:0] ts_gray;
  logic [TS_W-1:0] core_ts;
  logic tp_w_valid;
  logic [TP_SLOT_W-1:0] tp_w_slot;
  logic [TP_ENTRY_W-1:0] tp_w_data;
  logic [TP_SLOT_W-1:0] tp_r_slot;
  logic [TP_ENTRY_W-1:0] tp_r_data;
  logic fmsg_w_valid;
  logic fmsg_w_ready;
  logic [FINE_MSG_W-1:0] fmsg_w_data;
  logic fmsg_r_valid;
  logic fmsg_r_ready;
  logic [FINE_MSG_W-1:0] fmsg_r_data;
  logic tab_w_valid;
  logic tab_w_ready;
  logic [TAB_MSG_W-1:0] tab_w_data;
  logic tab_r_valid;
  logic [TAB_MSG_W-1:0] tab_r_data;
  logic tab_epoch;
  logic tab_epoch_core;

  gr_xdom #(
      .STREAM_W      (STREAM_W),
      .B2C_DEPTH_LOG2(B2C_DEPTH_LOG2),
      .RET_W         (RET_W),
      .RET_DEPTH_LOG2(RET_DEPTH_LOG2),
      .UPW_W         (UPW_W),
      .UPF_DEPTH_LOG2(UPF_DEPTH_LOG2),
      .REQ_W         (REQ_W),
      .RSP_W         (RSP_W),
      .LEVELS_C2B    (LEVELS_C2B),
      .LEVELS_B2C    (LEVELS_B2C),
      .COUNTS_C2B    (COUNTS_C2B),
      .COUNT_W       (COUNT_W),
      .TP_ARRAY      (1'b1),
      .TS_W          (TS_W),
      .TP_SLOT_W     (TP_SLOT_W),
      .TP_ENTRY_W    (TP_ENTRY_W),
      .FINE_MSG      (1'b1),
      .FINE_MSG_W    (FINE_MSG_W),
      .TAB_MSG_W     (TAB_MSG_W)
  ) dut (
      .i_clk_bx           (clk_bx),
      .i_clk_core         (clk_core),
      .i_rst_n            (rst_n),
      .o_bx_rst_n         (bx_rst_n),
      .o_core_rst_n       (core_rst_n),
      .o_bx_srst_n        (bx_srst_n),
      .o_core_srst_n      (core_srst_n),
      .i_bx_sreq          (bx_sreq),
      .i_core_sreq        (core_sreq),
      .i_up_idle          (up_idle),
      .o_up_hold          (up_hold),
      .o_bx_quiesce       (bx_quiesce),
      .o_bx_free_core_cols(free_core_cols),
      .o_bx_xclr          (bx_xclr),
      .o_core_in_reset    (core_in_reset),
      .o_sreset_done      (sreset_done),
      .o_sreset_which     (sreset_which),
      .o_sreset_busy      (sreset_busy),
      .o_core_abort       (core_abort),
      .i_b2c_w_valid      (stream_w_valid),
      .o_b2c_w_ready      (stream_w_ready),
      .i_b2c_w_data       (stream_w_data),
      .o_b2c_w_level      (stream_w_level),
      .o_b2c_r_valid      (stream_r_valid),
      .i_b2c_r_ready      (stream_r_ready),
      .o_b2c_r_data       (stream_r_data),
      .o_b2c_r_level      (stream_r_level),
      .i_ret_w_valid      (ret_w_valid),
      .o_ret_w_ready      (ret_w_ready),
      .i_ret_w_data       (ret_w_data),
      .o_ret_w_level      (ret_w_level),
      .o_ret_r_valid      (ret_r_valid),
      .i_ret_r_ready      (ret_r_ready),
      .o_ret_r_data       (ret_r_data),
      .o_ret_r_level      (ret_r_level),
      .i_upf_w_valid      (up_w_valid),
      .o_upf_w_ready      (up_w_ready),
      .i_upf_w_data       (up_w_data),
      .o_upf_w_level      (up_w_level),
      .o_upf_r_valid      (up_r_valid),
      .i_upf_r_ready      (up_r_ready),
      .o_upf_r_data       (up_r_data),
      .o_upf_r_level      (up_r_level),
      .i_mb_req_valid     (mb_req_valid),
      .o_mb_req_ready     (mb_req_ready),
      .i_mb_req_data      (mb_req_data),
      .o_mb_rsp_valid     (mb_rsp_valid),
      .o_mb_rsp_data      (mb_rsp_data),
      .o_mb_rsp_not_ready (mb_rsp_not_ready),
      .o_mb_creq_valid    (mb_creq_valid),
      .o_mb_creq_data     (mb_creq_data),
      .i_mb_crsp_valid    (mb_crsp_valid),
      .i_mb_crsp_data     (mb_crsp_data),
      .i_levels_c2b       (core_levels),
      .o_levels_c2b       (bx_levels_out),
      .i_levels_b2c       (bx_levels),
      .o_levels_b2c       (core_levels_out),
      .i_counts_c2b       (core_counts),
      .o_counts_c2b       (bx_counts),
      .i_ts_gray          (ts_gray),
      .o_core_ts          (core_ts),
      .i_tp_w_valid       (tp_w_valid),
      .i_tp_w_slot        (tp_w_slot),
      .i_tp_w_data        (tp_w_data),
      .i_tp_r_slot        (tp_r_slot),
      .o_tp_r_data        (tp_r_data),
      .i_fmsg_w_valid     (fmsg_w_valid),
      .o_fmsg_w_ready     (fmsg_w_ready),
      .i_fmsg_w_data      (fmsg_w_data),
      .o_fmsg_r_valid     (fmsg_r_valid),
      .i_fmsg_r_ready     (fmsg_r_ready),
      .o_fmsg_r_data      (fmsg_r_data),
      .i_tab_msg_valid    (tab_w_valid),
      .o_tab_msg_ready    (tab_w_ready),
      .i_tab_msg          (tab_w_data),
      .o_tab_msg_valid    (tab_r_valid),
      .o_tab_msg          (tab_r_data),
      .i_tab_epoch        (tab_epoch),
      .o_tab_epoch        (tab_epoch_core)
  );

  // Core clear, read by the scoreboards
  logic core_xclr;
  assign core_xclr = dut.core_xclr;

  // Mailbox request level as the core side sees it, read by the responder
  logic mb_core_level;
  assign mb_core_level = dut.u_mailbox.req_csync;

  // A side is blocked while in reset or clear; the bunch side also while quiesced
  logic bx_blocked;
  logic core_blocked;
  assign bx_blocked   = !bx_rst_n || bx_quiesce;
  assign core_blocked = !core_rst_n || core_xclr;

  // ---------------------------------------------------------------------------
  // Traffic control

  bit traffic_on;
  bit draining;
  bit stall;
  int stream_w_rate;
  int stream_r_rate;
  int ret_w_rate;
  int ret_r_rate;
  int up_w_rate;
  int up_r_rate;
  longint bx_cycle;
  longint core_cycle;

  // Count edges after every process has sampled them
  always @(posedge clk_bx) bx_cycle <= bx_cycle + 1;
  always @(posedge clk_core) core_cycle <= core_cycle + 1;

  function automatic int pick_rate();
    int choice;
    choice = $urandom_range(0, 5);
    case (choice)
      0: return 100;
      1: return $urandom_range(5, 30);
      2: return $urandom_range(70, 99);
      3: return $urandom_range(0, 3);
      default: return $urandom_range(1, 100);
    endcase
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(1, 100) <= percent;
  endfunction

  // Change the rates now and then, so FIFOs run full and empty
  initial begin
    forever begin
      stream_w_rate = pick_rate();
      stream_r_rate = pick_rate();
      ret_w_rate = pick_rate();
      ret_r_rate = pick_rate();
      up_w_rate = pick_rate();
      up_r_rate = pick_rate();
      repeat ($urandom_range(100, 800)) @(posedge clk_bx);
    end
  end

  // ---------------------------------------------------------------------------
  // Scoreboards. Entries in a FIFO when the core side clears, or when i_rst_n
  // falls, are dropped; no other entry may be lost, duplicated or reordered.

  logic [STREAM_W-1:0] stream_expect[$];
  logic [RET_W-1:0] ret_expect[$];
  logic [UPW_W-1:0] up_expect[$];
  logic [FINE_MSG_W-1:0] fmsg_expect[$];
  int stream_sent;
  int stream_got;
  int stream_dropped;
  int ret_sent;
  int ret_got;
  int ret_dropped;
  int up_sent;
  int up_got;
  int up_dropped;
  int fmsg_dropped;
  int fmsg_cleared;
  int stream_full_seen;
  int ret_full_seen;
  int up_full_seen;
  longint stream_last_progress;
  longint ret_last_progress;
  longint up_last_progress;

  task automatic flush_queues();
    stream_dropped += stream_expect.size();
    ret_dropped += ret_expect.size();
    up_dropped += up_expect.size();
    fmsg_dropped += fmsg_expect.size();
    stream_expect.delete();
    ret_expect.delete();
    up_expect.delete();
    fmsg_expect.delete();
  endtask

  // Drop at the core clear, after which neither side moves an old entry
  always @(posedge clk_core) begin
    if (core_xclr && core_rst_n) begin
      if (fmsg_expect.size() > 0) fmsg_cleared++;
      flush_queues();
    end
  end

  // ---------------------------------------------------------------------------
  // Stream, bunch to core

  logic [STREAM_W-1:0] stream_seq;
  bit stream_w_force;
  bit stream_r_force;

  always @(posedge clk_bx) begin
    if (stream_w_valid && stream_w_ready) begin
      stream_expect.push_back(stream_w_data);
      stream_seq <= stream_seq + 1'b1;
      stream_sent++;
    end
    if (stream_w_valid && !stream_w_ready && stream_w_level == (1 << B2C_DEPTH_LOG2)) begin
      stream_full_seen++;
    end
    if (bx_blocked && stream_w_ready) error("stream write side ready while blocked");
    stream_w_force <= bx_blocked;
    #DRIVE;
    stream_w_data  = stream_seq;
    stream_w_valid = traffic_on && (stream_w_force || stall || chance(stream_w_rate));
  end

  always @(posedge clk_core) begin
    if (stream_r_valid && stream_r_ready) begin
      stream_got++;
      stream_last_progress = bx_cycle;
      if (stream_expect.size() == 0) begin
        error($sformatf("stream: entry %h read, none expected", stream_r_data));
      end else begin
        if (stream_r_data !== stream_expect[0]) begin
          error($sformatf("stream: read %h, expected %h", stream_r_data, stream_expect[0]));
        end
        void'(stream_expect.pop_front());
      end
    end
    if (core_blocked && stream_r_valid) error("stream read side valid while blocked");
    stream_r_force <= core_blocked;
    #DRIVE;
    stream_r_ready = stream_r_force || draining || (!stall && chance(stream_r_rate));
  end

  // ---------------------------------------------------------------------------
  // Returned columns and uplink words, core to bunch

  logic [RET_W-1:0] ret_seq;
  logic [UPW_W-1:0] up_seq;
  bit ret_w_force;
  bit up_w_force;
  bit ret_r_force;
  bit up_r_force;

  always @(posedge clk_core) begin
    if (ret_w_valid && ret_w_ready) begin
      ret_expect.push_back(ret_w_data);
      ret_seq <= ret_seq + 1'b1;
      ret_sent++;
    end
    if (up_w_valid && up_w_ready) begin
      up_expect.push_back(up_w_data);
      up_seq <= up_seq + 1'b1;
      up_sent++;
    end
    if (ret_w_valid && !ret_w_ready && ret_w_level == (1 << RET_DEPTH_LOG2)) ret_full_seen++;
    if (up_w_valid && !up_w_ready && up_w_level == (1 << UPF_DEPTH_LOG2)) up_full_seen++;
    if (core_blocked && (ret_w_ready || up_w_ready)) error("core write side ready while blocked");
    ret_w_force <= core_blocked;
    up_w_force  <= core_blocked;
    #DRIVE;
    ret_w_data  = ret_seq;
    up_w_data   = {up_seq[UPW_W-1:32] ^ 2'b10, up_seq[31:0]};
    ret_w_valid = traffic_on && (ret_w_force || stall || chance(ret_w_rate));
    up_w_valid  = traffic_on && (up_w_force || stall || chance(up_w_rate));
  end

  always @(posedge clk_bx) begin
    if (ret_r_valid && ret_r_ready) begin
      ret_got++;
      ret_last_progress = bx_cycle;
      if (ret_expect.size() == 0) begin
        error($sformatf("return: entry %h read, none expected", ret_r_data));
      end else begin
        if (ret_r_data !== ret_expect[0]) begin
          error($sformatf("return: read %h, expected %h", ret_r_data, ret_expect[0]));
        end
        void'(ret_expect.pop_front());
      end
    end
    if (up_r_valid && up_r_ready) begin
      up_got++;
      up_last_progress = bx_cycle;
      if (up_expect.size() == 0) begin
        error($sformatf("uplink: entry %h read, none expected", up_r_data));
      end else begin
        if (up_r_data !== up_expect[0]) begin
          error($sformatf("uplink: read %h, expected %h", up_r_data, up_expect[0]));
        end
        void'(up_expect.pop_front());
      end
    end
    if (bx_blocked && (ret_r_valid || up_r_valid)) error("bunch read side valid while blocked");
    ret_r_force <= bx_blocked;
    up_r_force  <= bx_blocked;
    #DRIVE;
    ret_r_ready = ret_r_force || draining || (!stall && chance(ret_r_rate));
    up_r_ready  = up_r_force || draining || (!stall && chance(up_r_rate));
  end

  // ---------------------------------------------------------------------------
  // Access in the first cycle after each reset or clear ends

  bit bx_blocked_q;
  bit core_blocked_q;
  int bx_first_writes;
  int bx_first_reads;
  int core_first_writes;
  int core_first_reads;

  always @(posedge clk_bx) begin
    if (bx_blocked_q && !bx_blocked) begin
      if (!stream_w_valid || !ret_r_ready || !up_r_ready) begin
        if (traffic_on) error("bunch side: no access attempted in the first cycle");
      end else begin
        if (!stream_w_ready) error("bunch side: stream write refused in the first cycle");
        else bx_first_writes++;
        if (ret_r_valid || up_r_valid) bx_first_reads++;
      end
    end
    bx_blocked_q <= bx_blocked;
  end

  always @(posedge clk_core) begin
    if (core_blocked_q && !core_blocked) begin
      if (!ret_w_valid || !up_w_valid || !stream_r_ready) begin
        if (traffic_on) error("core side: no access attempted in the first cycle");
      end else begin
        if (!ret_w_ready || !up_w_ready) error("core side: write refused in the first cycle");
        else core_first_writes++;
        if (stream_r_valid) error("core side: stream entry visible right after the clear");
        core_first_reads++;
      end
    end
    core_blocked_q <= core_blocked;
  end

  // ---------------------------------------------------------------------------
  // Mailbox requester, bunch domain

  function automatic logic [RSP_W-1:0] answer(logic [REQ_W-1:0] request);
    return RSP_W'(request * 7 + 24'h5a5) ^ RSP_W'(request >> 9);
  endfunction

  logic [REQ_W-1:0] mb_next_data;
  bit mb_outstanding;
  bit mb_unavailable;
  logic [REQ_W-1:0] mb_sent_data;
  logic [REQ_W-1:0] mb_launched;
  bit mb_launched_known;
  logic [RSP_W-1:0] mb_last_rsp;
  bit mb_last_rsp_known;
  longint mb_sent_cycle;
  int mb_requests;
  int mb_answers;
  int mb_not_ready;
  int mb_first;
  bit mb_force;

  always @(posedge clk_bx) begin
    if (!bx_rst_n) begin
      mb_outstanding = 1'b0;
      mb_last_rsp = '0;
      mb_last_rsp_known = 1'b1;
    end else begin
      if (mb_outstanding && core_in_reset) mb_unavailable = 1'b1;
      if (mb_rsp_valid) begin
        if (!mb_outstanding) begin
          error("mailbox: response without a request");
        end else if (mb_rsp_not_ready) begin
          mb_not_ready++;
          if (!mb_unavailable) error("mailbox: not-ready answer while the core was up");
          if (mb_last_rsp_known && mb_rsp_data !== mb_last_rsp) begin
            error("mailbox: response data changed on a not-ready answer");
          end
        end else begin
          mb_answers++;
          if (mb_rsp_data !== answer(mb_sent_data)) begin
            error($sformatf(
                  "mailbox: answer %h to %h, expected %h",
                  mb_rsp_data,
                  mb_sent_data,
                  answer(
                      mb_sent_data
                  )
                  ));
          end
          mb_last_rsp = mb_rsp_data;
          mb_last_rsp_known = 1'b1;
        end
        mb_outstanding = 1'b0;
      end
      if (mb_outstanding && bx_cycle - mb_sent_cycle > 400) begin
        error("mailbox: no answer within 400 bunch cycles");
        mb_outstanding = 1'b0;
      end
      if (mb_req_valid && mb_req_ready) begin
        if (mb_outstanding) error("mailbox: accepted a request before the answer");
        mb_outstanding = 1'b1;
        mb_unavailable = core_in_reset;
        mb_sent_data   = mb_req_data;
        mb_sent_cycle  = bx_cycle;
        if (!core_in_reset) begin
          mb_launched = mb_req_data;
          mb_launched_known = 1'b1;
        end
        if (mb_force) mb_first++;
        mb_requests++;
        mb_next_data = REQ_W'({$urandom, $urandom});
      end
    end
    mb_force <= bx_blocked;
    #DRIVE;
    if (!(mb_req_valid && !mb_req_ready)) begin
      mb_req_valid = traffic_on && !mb_outstanding && (mb_force || chance(8));
      mb_req_data  = mb_next_data;
    end
  end

  // Mailbox responder, core domain. A request pending at an abort is dropped.
  // In the race run it holds every other answer until the request level falls
  // at a soft reset and answers in that core cycle, unless the abort comes first.
  localparam int RACE_HOLD = 200;
  int mb_delay;
  bit mb_serving;
  bit mb_holding;
  logic [REQ_W-1:0] mb_serving_data;
  int mb_core_requests;
  int mb_core_dropped;
  int mb_races;

  always @(posedge clk_core) begin
    if (mb_creq_valid && core_rst_n) begin
      mb_core_requests++;
      if (mb_serving) error("mailbox: core request while one is served");
      if (!mb_launched_known || mb_creq_data !== mb_launched) begin
        error($sformatf("mailbox: core request %h, last launched %h", mb_creq_data, mb_launched));
      end
      mb_serving = 1'b1;
      mb_serving_data = mb_creq_data;
      mb_delay = $urandom_range(0, 3) == 0 ? $urandom_range(20, 120) : $urandom_range(0, 6);
      mb_holding = mb_race && $urandom_range(0, 1) == 1;
      if (mb_holding) mb_delay = RACE_HOLD;
    end
    #DRIVE;
    mb_crsp_valid = 1'b0;
    if (!core_rst_n || core_abort) begin
      if (mb_serving) mb_core_dropped++;
      mb_serving = 1'b0;
    end else if (mb_serving) begin
      if (mb_race && !mb_core_level) begin
        mb_crsp_valid = 1'b1;
        mb_crsp_data = answer(mb_serving_data);
        mb_serving = 1'b0;
        mb_races++;
      end else if (mb_delay == 0) begin
        mb_crsp_valid = 1'b1;
        mb_crsp_data = answer(mb_serving_data);
        mb_serving = 1'b0;
      end else begin
        mb_delay--;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Uplink frames seen by the handshake

  int frame_left;
  int frames;

  always @(posedge clk_bx) begin
    #DRIVE;
    if (!bx_srst_n) begin
      frame_left = 0;
    end else if (frame_left > 0) begin
      frame_left--;
    end else if (!up_hold && traffic_on && chance(10)) begin
      frame_left = $urandom_range(1, 80);
      frames++;
    end
    up_idle = frame_left == 0;
  end

  // ---------------------------------------------------------------------------
  // Soft-reset requests and their completion

  longint bx_requests[$];
  longint core_requests[$];
  longint handshake_start;
  longint handshake_request;
  longint handshake_drain;
  longint last_done;
  bit handshake_timed;
  bit handshake_first_done;
  bit hold_q;
  bit quiesce_q;
  int bx_done;
  int core_done;
  int both_at_once;
  int during_handshake;
  int bx_srst_periods;
  int core_srst_periods;
  int free_pulses;
  int handshakes;
  int handshakes_cut;
  longint handshake_max;
  bit handshake_open;
  bit expect_bx;
  bit expect_core;
  int got_bx;
  int got_core;

  always @(posedge clk_bx) begin
    if (!bx_rst_n) begin
      bx_requests.delete();
      core_requests.delete();
      hold_q <= 1'b0;
      quiesce_q <= 1'b0;
    end else begin
      if (bx_sreq) bx_requests.push_back(bx_cycle);
      if (core_sreq) core_requests.push_back(bx_cycle);

      // Count a done pulse before a new handshake opens, because the core
      // pulse of a handshake that resets both domains can meet the next hold
      if (sreset_done) check_done();

      // Give every pending request to the handshake that starts now
      if (up_hold && !hold_q) begin
        if (handshake_open) close_handshake();
        handshake_start = bx_cycle - 1;
        handshake_request = handshake_start;
        expect_bx = 1'b0;
        expect_core = 1'b0;
        while (bx_requests.size() > 0 && bx_requests[0] < handshake_start) begin
          if (bx_requests[0] < handshake_request) handshake_request = bx_requests[0];
          expect_bx = 1'b1;
          void'(bx_requests.pop_front());
        end
        while (core_requests.size() > 0 && core_requests[0] < handshake_start) begin
          if (core_requests[0] < handshake_request) handshake_request = core_requests[0];
          expect_core = 1'b1;
          void'(core_requests.pop_front());
        end
        if (!expect_bx && !expect_core) error("soft reset: handshake without a request");
        handshake_timed = handshake_request > last_done;
        handshake_first_done = 1'b1;
        handshake_open = 1'b1;
        got_bx = 0;
        got_core = 0;
        handshakes++;
      end
      if (bx_quiesce && !quiesce_q) begin
        handshake_drain = bx_cycle - 1 - handshake_start - 1;
        if (handshake_drain < 0) handshake_drain = 0;
      end
      if (free_core_cols) begin
        free_pulses++;
        if (!core_abort) error("columns freed before the core aborted");
      end
      hold_q <= up_hold;
      quiesce_q <= bx_quiesce;
    end
  end

  // Each handshake reports exactly the domains that were requested before it
  task automatic close_handshake();
    if (got_bx != int'(expect_bx) || got_core != int'(expect_core)) begin
      error($sformatf(
            "soft reset: requested bunch %0d core %0d, done bunch %0d core %0d",
            expect_bx,
            expect_core,
            got_bx,
            got_core
            ));
    end
    handshake_open = 1'b0;
  endtask

  task automatic check_done();
    longint length;
    if (!handshake_open) error("soft reset: done outside a handshake");
    if (sreset_which == 1'b0) begin
      bx_done++;
      got_bx++;
    end else begin
      core_done++;
      got_core++;
    end

    // Bunch edges from the request to the done pulse, less the uplink frame
    if (handshake_first_done && handshake_timed) begin
      length = bx_cycle - 1 - handshake_request - handshake_drain;
      if (length > handshake_max) handshake_max = length;
      if (4 * core_ps <= bx_ps && length > SPEC_HANDSHAKE_BX) begin
        error($sformatf("soft reset: handshake took %0d bunch cycles", length));
      end
    end
    handshake_first_done = 1'b0;
    last_done = bx_cycle - 1;
  endtask

  // Unit resets follow the targets
  bit bx_srst_q;
  bit core_srst_q;

  always @(posedge clk_bx) begin
    if (bx_rst_n && !bx_srst_n && !bx_srst_q) bx_srst_periods++;
    if (!bx_srst_n && bx_rst_n && !bx_xclr) error("bunch units in soft reset outside the clear");
    bx_srst_q <= !bx_srst_n && bx_rst_n;
  end

  always @(posedge clk_core) begin
    if (core_rst_n && !core_srst_n && !core_srst_q) core_srst_periods++;
    if (!core_srst_n && core_rst_n && !core_xclr)
      error("core units in soft reset outside the clear");
    core_srst_q <= !core_srst_n && core_rst_n;
  end

  // Request generator
  task automatic pulse_request(bit bunch, bit core);
    @(posedge clk_bx);
    #DRIVE;
    bx_sreq   = bunch;
    core_sreq = core;
    @(posedge clk_bx);
    #DRIVE;
    bx_sreq   = 1'b0;
    core_sreq = 1'b0;
  endtask

  bit resets_on;
  int request_count;
  int choice;

  initial begin
    bx_sreq   = 1'b0;
    core_sreq = 1'b0;
    wait (resets_on);
    request_count = 0;
    while (resets_on) begin
      if (mb_race) begin
        repeat ($urandom_range(40, 200)) @(posedge clk_bx);
        for (int waited = 0; waited < 300 && !(mb_serving && mb_holding); waited++) begin
          @(posedge clk_bx);
        end
      end else begin
        repeat ($urandom_range(150, 1200)) @(posedge clk_bx);
      end
      if (!resets_on) break;
      // Cover bunch, core and both first, then draw
      choice = request_count < 3 ? request_count : $urandom_range(0, 5);
      case (choice)
        0: pulse_request(1'b1, 1'b0);
        1: pulse_request(1'b0, 1'b1);
        2: begin
          pulse_request(1'b1, 1'b1);
          both_at_once++;
        end
        3: begin
          pulse_request(1'b1, 1'b0);
          repeat ($urandom_range(1, 8)) @(posedge clk_bx);
          if (sreset_busy) during_handshake++;
          pulse_request(1'b0, 1'b1);
        end
        4: begin
          pulse_request(1'b0, 1'b1);
          repeat ($urandom_range(1, 8)) @(posedge clk_bx);
          if (sreset_busy) during_handshake++;
          pulse_request($urandom_range(0, 1) == 1, 1'b1);
        end
        default: begin
          pulse_request(1'b1, 1'b0);
          repeat ($urandom_range(0, 3)) @(posedge clk_bx);
          pulse_request(1'b1, 1'b0);
        end
      endcase
      request_count++;
    end
  end

  // ---------------------------------------------------------------------------
  // Column messages, bunch to core. One message per bunch cycle and a reader
  // that is always ready, as gr_colmgr and gr_fine use the FIFO.

  logic [TS_W-1:0] fmsg_ts;
  logic fmsg_stopped;
  logic fmsg_blocked;
  bit fmsg_blocked_q;
  int fmsg_sent;
  int fmsg_got;
  int fmsg_never_full;
  int fmsg_first_bx;
  int fmsg_first_core;
  int fmsg_first_hard;

  // The write side must stop while either side is in reset or quiesced. It
  // may also stop while o_core_in_reset is high, because that flag lags the
  // core reset.
  assign fmsg_stopped = bx_blocked || bx_xclr || !core_srst_n;
  assign fmsg_blocked = fmsg_stopped || core_in_reset;

  // Core clocks that read every message before the next bunch edge
  function automatic bit fmsg_timed();
    return 5 * (core_ps + 2 * jitter_ps) < bx_ps;
  endfunction

  function automatic logic [FINE_MSG_W-1:0] fmsg_draw(logic [TS_W-1:0] ts);
    return {ts, 5'($urandom), 1'($urandom)};
  endfunction

  always @(posedge clk_bx) begin
    bit taken;
    taken = fmsg_w_valid && fmsg_w_ready;

    // Every message is read before the next bunch edge
    if (fmsg_timed() && fmsg_expect.size() > 0 && core_rst_n) begin
      error($sformatf("column messages: %0d message(s) unread at the next bunch edge", fmsg_expect.size()));
    end

    // Take the message offered at this edge
    if (taken) begin
      fmsg_expect.push_back(fmsg_w_data);
      fmsg_ts <= fmsg_ts + 1'b1;
      fmsg_sent++;
      if (fmsg_stopped) error("column messages: message taken while stopped or in reset");
    end
    if (fmsg_stopped && fmsg_w_ready) error("column messages: write side ready while stopped or in reset");
    if (fmsg_timed() && traffic_on && !fmsg_blocked) begin
      fmsg_never_full++;
      if (!fmsg_w_ready) error("column messages: write side not ready outside a handshake");
    end

    // First cycle after a soft reset of either domain or after the external reset
    if (fmsg_blocked_q && !fmsg_blocked && traffic_on) begin
      if (!taken) begin
        error("column messages: no message taken in the first cycle");
      end else if (!handshake_open) begin
        fmsg_first_hard++;
      end else begin
        if (expect_bx) fmsg_first_bx++;
        if (expect_core) fmsg_first_core++;
      end
    end
    fmsg_blocked_q <= fmsg_blocked;

    // Offer a new message once the previous one is taken. A slower core lets
    // the FIFO fill, which the design asserts against, so then offer only
    // while there is room.
    #DRIVE;
    if (taken || !fmsg_w_valid) fmsg_w_data = fmsg_draw(fmsg_ts);
    fmsg_w_valid = traffic_on && bx_srst_n && (fmsg_timed() || fmsg_w_ready);
  end

  always @(posedge clk_core) begin
    if (fmsg_r_valid && fmsg_r_ready) begin
      fmsg_got++;
      if (fmsg_expect.size() == 0) begin
        error($sformatf("column messages: message %h read, none expected", fmsg_r_data));
      end else begin
        if (fmsg_r_data !== fmsg_expect[0]) begin
          error($sformatf("column messages: read %h, expected %h", fmsg_r_data, fmsg_expect[0]));
        end
        void'(fmsg_expect.pop_front());
      end
    end
    if ((core_blocked || !core_srst_n) && fmsg_r_valid) begin
      error("column messages: read side valid while the core is in reset");
    end
    #DRIVE;
    fmsg_r_ready = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Level synchronizers

  int level_checks;

  always @(posedge clk_core) begin
    #DRIVE;
    if (chance(1)) begin
      core_levels = LEVELS_C2B'($urandom);
    end
  end

  always @(posedge clk_bx) begin
    #DRIVE;
    if (chance(5)) begin
      bx_levels = LEVELS_B2C'($urandom);
    end
  end

  logic [LEVELS_C2B-1:0] core_levels_seen[3];
  logic [2:0] bx_up_seen;
  logic [2:0] core_up_seen;

  // The output follows an input held for three edges out of reset
  always @(posedge clk_bx) begin
    if (bx_rst_n && &bx_up_seen && core_levels_seen[0] == core_levels && core_levels_seen[1] == core_levels &&
        core_levels_seen[2] == core_levels) begin
      level_checks++;
      if (bx_levels_out !== core_levels) begin
        error($sformatf("levels to bunch: %b, expected %b", bx_levels_out, core_levels));
      end
    end
    bx_up_seen <= {bx_up_seen[1:0], bx_rst_n};
    core_levels_seen[2] <= core_levels_seen[1];
    core_levels_seen[1] <= core_levels_seen[0];
    core_levels_seen[0] <= core_levels;
  end

  logic [LEVELS_B2C-1:0] bx_levels_seen[3];

  always @(posedge clk_core) begin
    if (core_rst_n && &core_up_seen && bx_levels_seen[0] == bx_levels && bx_levels_seen[1] == bx_levels &&
        bx_levels_seen[2] == bx_levels) begin
      if (core_levels_out !== bx_levels) begin
        error($sformatf("levels to core: %b, expected %b", core_levels_out, bx_levels));
      end
    end
    core_up_seen <= {core_up_seen[1:0], core_rst_n};
    bx_levels_seen[2] <= bx_levels_seen[1];
    bx_levels_seen[1] <= bx_levels_seen[0];
    bx_levels_seen[0] <= bx_levels;
  end

  // ---------------------------------------------------------------------------
  // Table-signature messages, core to bunch, one at a time. Soft resets and the
  // core clear leave them alone, and only i_rst_n drops the one in flight.

  logic [TAB_MSG_W-1:0] tab_expect[$];
  logic [TAB_MSG_W-1:0] tab_r_last;
  bit tab_r_known;
  bit tab_bx_up;
  bit tab_bx_released;
  longint tab_taken_at;
  bit tab_core_sreset_seen;
  bit tab_bx_sreset_seen;
  int tab_sent;
  int tab_got;
  int tab_dropped;
  longint tab_latency_max;
  int tab_across_core_sreset;
  int tab_across_bx_sreset;
  int tab_epoch_checks;
  int tab_seed;

  // Draw from a generator of their own, so that the other traffic keeps the
  // sequence that its seed gives in every simulator
  function automatic int tab_draw();
    return $random(tab_seed) & 32'h7fff_ffff;
  endfunction

  always @(posedge clk_core) begin
    bit taken;
    taken = tab_w_valid && tab_w_ready;
    // The bunch side acknowledges a message as it raises the pulse, so the next
    // may be taken while the pulse of the previous one is still high
    if (taken) begin
      if (tab_expect.size() > 1 || (tab_expect.size() == 1 && !(tab_r_valid && tab_r_data === tab_expect[0]))) begin
        error("table messages: a message taken while the previous one is in flight");
      end
      tab_expect.push_back(tab_w_data);
      tab_taken_at = bx_cycle;
      tab_core_sreset_seen = 1'b0;
      tab_bx_sreset_seen = 1'b0;
      tab_sent++;
    end
    if (tab_w_ready && !core_rst_n) error("table messages: ready in reset");
    if (tab_expect.size() > 0 && !core_srst_n) tab_core_sreset_seen = 1'b1;

    // Hold a message until it is taken, then draw the next
    #DRIVE;
    if (!core_rst_n) begin
      tab_w_valid = 1'b0;
    end else if (taken || !tab_w_valid) begin
      tab_w_valid = traffic_on && tab_draw() % 100 < TAB_RATE;
      tab_w_data  = TAB_MSG_W'({tab_draw(), tab_draw()});
    end
  end

  // A pulse raised just before i_rst_n shows at the first bunch edge in reset,
  // and the outputs mean nothing before the first release
  always @(posedge clk_bx) begin
    if (tab_r_valid && tab_bx_released) begin
      tab_got++;
      if (!tab_bx_up) error("table messages: pulse in reset");
      if (tab_expect.size() == 0) begin
        error($sformatf("table messages: message %h delivered, none in flight", tab_r_data));
      end else begin
        if (tab_r_data !== tab_expect[0]) begin
          error($sformatf("table messages: delivered %h, expected %h", tab_r_data, tab_expect[0]));
        end
        if (bx_cycle - tab_taken_at > tab_latency_max) tab_latency_max = bx_cycle - tab_taken_at;
        if (tab_core_sreset_seen) tab_across_core_sreset++;
        if (tab_bx_sreset_seen) tab_across_bx_sreset++;
        void'(tab_expect.pop_front());
      end
      tab_r_last  = tab_r_data;
      tab_r_known = 1'b1;
    end else if (tab_r_known && bx_rst_n && tab_r_data !== tab_r_last) begin
      error($sformatf("table messages: data changed from %h to %h between messages", tab_r_last, tab_r_data));
      tab_r_last = tab_r_data;
    end
    if (!bx_rst_n) begin
      tab_dropped += tab_expect.size();
      tab_expect.delete();
      tab_r_known = 1'b0;
    end
    tab_bx_up = bx_rst_n;
    if (bx_rst_n) tab_bx_released = 1'b1;
    if (tab_expect.size() > 0 && !bx_srst_n) tab_bx_sreset_seen = 1'b1;
    if (tab_expect.size() > 0 && bx_cycle - tab_taken_at == TAB_LATENCY_LIMIT + 1) begin
      error($sformatf("table messages: %h not delivered within %0d bunch cycles", tab_expect[0], TAB_LATENCY_LIMIT));
    end
  end

  // Restart level, bunch to core: the output follows a level held for three edges
  logic [2:0] tab_epoch_seen;

  always @(posedge clk_bx) begin
    #DRIVE;
    if (tab_draw() % 100 < 3) tab_epoch = !tab_epoch;
  end

  always @(posedge clk_core) begin
    if (core_rst_n && &core_up_seen && tab_epoch_seen == {3{tab_epoch}}) begin
      tab_epoch_checks++;
      if (tab_epoch_core !== tab_epoch) error($sformatf("table restart level %b, expected %b", tab_epoch_core, tab_epoch));
    end
    tab_epoch_seen <= {tab_epoch_seen[1:0], tab_epoch};
  end

  // ---------------------------------------------------------------------------
  // Counts. Pulses come at least COUNT_GAP core cycles apart, as columns do,
  // in bursts and at random. Soft resets go on meanwhile and must neither add
  // nor drop a count; an external reset drops the counts in flight.

  longint count_sent_at[COUNTS_C2B][$];
  int count_rate;
  bit counts_on;
  int count_sent;
  int count_got;
  int count_latency_max;
  int count_step_max;

  initial begin
    forever begin
      count_rate = pick_rate();
      repeat ($urandom_range(50, 400)) @(posedge clk_bx);
    end
  end

  for (genvar index = 0; index < COUNTS_C2B; index++) begin : g_count
    int gap;

    // Drive a pulse only where the core takes it, out of reset
    always @(posedge clk_core) begin
      #DRIVE;
      gap++;
      core_counts[index] = 1'b0;
      if (counts_on && rst_n && core_rst_n && gap >= COUNT_GAP && chance(count_rate)) begin
        core_counts[index] = 1'b1;
        count_sent_at[index].push_back(bx_cycle);
        count_sent++;
        gap = 0;
      end
    end

    // Take the increments and match them with the pulses, oldest first
    always @(posedge clk_bx) begin
      #DRIVE;
      if (rst_n && bx_rst_n && bx_counts[index] != '0) begin
        if (int'(bx_counts[index]) > count_step_max) count_step_max = int'(bx_counts[index]);
        for (int pulse = 0; pulse < int'(bx_counts[index]); pulse++) begin
          if (count_sent_at[index].size() == 0) begin
            error($sformatf("count %0d: increment without a pulse", index));
          end else begin
            longint latency;
            latency = bx_cycle - count_sent_at[index].pop_front();
            if (latency > count_latency_max) count_latency_max = int'(latency);
            count_got++;
          end
        end
      end
      if (rst_n && bx_rst_n && count_sent_at[index].size() > 0
          && bx_cycle - count_sent_at[index][0] > COUNT_LATENCY) begin
        error($sformatf("count %0d: pulse late by over %0d bunch cycles", index, COUNT_LATENCY));
        void'(count_sent_at[index].pop_front());
      end
    end
  end

  task automatic drop_counts();
    foreach (count_sent_at[index]) count_sent_at[index].delete();
  endtask

  // ---------------------------------------------------------------------------
  // Bunch count and result array. The bunch side counts every bunch and sends
  // the count in Gray code. The core writes the entry of count - 3 at every
  // step it sees, and the bunch side reads the entry of count - 8 on the
  // falling edge. Only the external reset restarts them.

  logic [TS_W-1:0] ts_count;
  logic [TS_W-1:0] core_ts_last;
  logic [TP_ENTRY_W-1:0] tp_model[1 << TP_SLOT_W];
  longint tp_written_at[int];
  longint core_up_since;
  longint bx_up_since;
  int ts_steps;
  int ts_checks;
  int ts_lag_max;
  int tp_reads;
  int tp_tags;

  function automatic logic [TP_ENTRY_W-1:0] tp_entry(logic [TS_W-1:0] tag);
    return {tag, TP_ENTRY_W'(tag * 40'd2654435761)} >> TS_W;
  endfunction

  function automatic logic [TS_W-1:0] tp_tag_of(logic [TP_ENTRY_W-1:0] entry);
    return entry[TP_ENTRY_W-1-:TS_W];
  endfunction

  always @(posedge clk_bx) begin
    if (!bx_rst_n) begin
      ts_count <= '0;
      ts_gray <= '0;
      bx_up_since <= bx_cycle;
    end else begin
      ts_count <= ts_count + 1'b1;
      ts_gray  <= (ts_count + 1'b1) ^ ((ts_count + 1'b1) >> 1);
    end
  end

  // Check that the core's copy only steps forward and lags by at most one
  // synchronizer delay, then write the array at every step. A core slower than
  // the bunch clock sees several steps at once.
  function automatic bit tp_tags_checked();
    return 3 * core_ps < bx_ps;
  endfunction

  always @(posedge clk_core) begin
    int lag;
    int step;
    #DRIVE;
    tp_w_valid = 1'b0;
    if (!core_rst_n) begin
      core_up_since = core_cycle;
      core_ts_last  = '0;
    end else begin
      lag = int'(TS_W'(ts_count - core_ts));
      if (core_cycle - core_up_since > 4 && bx_cycle - bx_up_since > 2) begin
        ts_checks++;
        if (lag > ts_lag_max) ts_lag_max = lag;
        if (lag > 1 + (3 * core_ps + bx_ps - 1) / bx_ps)
          error($sformatf("bunch count: core copy %0d lags %0d behind", core_ts, lag));
        step = int'(TS_W'(core_ts - core_ts_last));
        if (step > 1 + core_ps / bx_ps)
          error($sformatf("bunch count: core copy jumped from %0d to %0d", core_ts_last, core_ts));
      end
      if (core_ts != core_ts_last) begin
        logic [TS_W-1:0] tag;
        ts_steps++;
        tag = TS_W'(core_ts - TP_WRITE_AGE);
        tp_w_valid = 1'b1;
        tp_w_slot = TP_SLOT_W'(tag);
        tp_w_data = tp_entry(tag);
        tp_model[tp_w_slot] = tp_w_data;
        tp_written_at[int'(tp_w_slot)] = bx_cycle;
      end
      core_ts_last = core_ts;
    end
  end

  // Read on the falling edge the slot put up after the rising one, and check
  // an entry that has been stable for a bunch cycle
  always @(posedge clk_bx) begin
    #DRIVE;
    tp_r_slot = TP_SLOT_W'(ts_count - TP_READ_AGE);
  end

  always @(negedge clk_bx) begin
    logic [TP_SLOT_W-1:0] slot;
    bit stable;
    slot   = tp_r_slot;
    stable = tp_written_at.exists(int'(slot)) && bx_cycle - tp_written_at[int'(slot)] >= 2;
    #DRIVE;
    if (stable) begin
      tp_reads++;
      if (tp_r_data !== tp_model[slot])
        error($sformatf("array: slot %0d reads %h, written %h", slot, tp_r_data, tp_model[slot]));
      if (tp_tags_checked() && bx_rst_n && core_rst_n && bx_cycle - bx_up_since > 2 * TP_READ_AGE) begin
        tp_tags++;
        if (tp_tag_of(tp_r_data) != TS_W'(ts_count - TP_READ_AGE))
          error($sformatf(
                "array: entry of count %0d read at count %0d", tp_tag_of(tp_r_data), ts_count));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // External reset and its synchronizer

  int hard_count;
  int sync_checks;
  int sync_skipped;
  longint last_core_edge;

  always @(posedge clk_core) last_core_edge = $time;

  task automatic hard_reset(int length);
    longint bx_release_time;
    longint start;
    int edges;

    // Assert at a random time; both domains enter reset at once
    #($urandom_range(0, bx_ps));
    rst_n = 1'b0;
    flush_queues();
    drop_counts();
    if (sreset_busy) begin
      handshakes_cut++;
      $display("tb_xdom: external reset cuts a soft-reset handshake");
    end
    bx_srst_periods   = bx_done;
    core_srst_periods = core_done;
    handshake_open    = 1'b0;
    mb_launched_known = 1'b0;
    #DRIVE;
    if (bx_rst_n !== 1'b0 || core_rst_n !== 1'b0) error("reset: not asserted at once");

    // Release away from a bunch edge
    repeat (length) @(posedge clk_bx);
    #(bx_ps / 4 + $urandom_range(0, bx_ps / 2));
    rst_n = 1'b1;
    hard_count++;

    // Bunch domain two edges later
    edges = 0;
    while (edges < 2) begin
      @(posedge clk_bx);
      edges++;
      #DRIVE;
      if (edges == 1 && bx_rst_n) error("reset: bunch released after one edge");
    end
    if (!bx_rst_n) error("reset: bunch not released after two edges");
    bx_release_time = $time - DRIVE;

    // Core domain two core edges after the bunch domain, unless a core edge
    // met the bunch edge and either count is right
    #DRIVE;
    if (last_core_edge >= bx_release_time) begin
      sync_skipped++;
      return;
    end
    start = core_cycle;
    wait (core_cycle == start + 1);
    #DRIVE;
    if (core_rst_n) error("reset: core released one edge after the bunch");
    wait (core_cycle == start + 2);
    #DRIVE;
    if (!core_rst_n) error("reset: core not released two edges after the bunch");
    sync_checks++;
  endtask

  // ---------------------------------------------------------------------------
  // Watchdogs

  always @(posedge clk_bx) begin
    if (bx_cycle > max_cycles) $fatal(1, "FAIL: tb_xdom watchdog after %0d bunch cycles", bx_cycle);
    if (traffic_on && !sreset_busy && bx_rst_n && core_rst_n) begin
      if (stream_expect.size() > 0 && bx_cycle - stream_last_progress > 3000) begin
        error("stream: no progress for 3000 bunch cycles");
        stream_last_progress = bx_cycle;
      end
      if (ret_expect.size() > 0 && bx_cycle - ret_last_progress > 3000) begin
        error("return: no progress for 3000 bunch cycles");
        ret_last_progress = bx_cycle;
      end
      if (up_expect.size() > 0 && bx_cycle - up_last_progress > 3000) begin
        error("uplink: no progress for 3000 bunch cycles");
        up_last_progress = bx_cycle;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence

  initial begin
    errors = 0;
    rst_n = 1'b1;
    traffic_on = 1'b0;
    draining = 1'b0;
    resets_on = 1'b0;
    stream_w_valid = 1'b0;
    stream_r_ready = 1'b0;
    ret_w_valid = 1'b0;
    ret_r_ready = 1'b0;
    up_w_valid = 1'b0;
    up_r_ready = 1'b0;
    mb_req_valid = 1'b0;
    mb_crsp_valid = 1'b0;
    up_idle = 1'b1;
    core_levels = '0;
    bx_levels = '0;
    core_counts = '0;
    count_rate = 0;
    counts_on = 1'b1;
    stream_seq = '0;
    ret_seq = '0;
    up_seq = '0;
    fmsg_w_valid = 1'b0;
    fmsg_r_ready = 1'b0;
    fmsg_ts = '0;
    tab_w_valid = 1'b0;
    tab_w_data = '0;
    tab_epoch = 1'b0;
    tab_r_known = 1'b0;
    tab_bx_up = 1'b0;
    tab_bx_released = 1'b0;

    // Assert the external reset before the first clock edge
    #1;
    rst_n = 1'b0;
    $display("tb_xdom: bunch %0d ps, core %0d ps, jitter %0d ps, %0d cycles, soft %0d, hard %0d",
             bx_ps, core_ps, jitter_ps, cycles, soft_resets, hard_resets);

    // Start from the external reset with traffic waiting
    repeat (3) @(posedge clk_bx);
    traffic_on = 1'b1;
    hard_reset(4);
    $display("tb_xdom: out of reset, traffic on");
    resets_on = soft_resets != 0;

    for (int block = 0; block < 10; block++) begin
      repeat (cycles / 10) @(posedge clk_bx);
      if (block == 4) begin
        $display("tb_xdom: readers stall, FIFOs fill");
        stall = 1'b1;
        repeat (60) @(posedge clk_bx);
        stall = 1'b0;
      end
      if (hard_resets != 0 && block % 3 == 2) begin
        $display("tb_xdom: external reset in traffic");
        hard_reset($urandom_range(4, 10));
      end
      $display(
          "tb_xdom: %0d bunch cycles, stream %0d/%0d, return %0d/%0d, uplink %0d/%0d, mailbox %0d, soft resets %0d+%0d, errors %0d",
          bx_cycle, stream_got, stream_sent, ret_got, ret_sent, up_got, up_sent, mb_requests,
          bx_done, core_done, errors);
    end

    // Stop requests, let every handshake finish, then drain
    resets_on = 1'b0;
    repeat (100) @(posedge clk_bx);
    wait (!sreset_busy);
    traffic_on = 1'b0;
    counts_on  = 1'b0;
    draining   = 1'b1;
    repeat (300) @(posedge clk_bx);

    if (handshake_open) close_handshake();

    // Everything sent must have arrived
    if (stream_expect.size() != 0)
      error($sformatf("stream: %0d entries lost", stream_expect.size()));
    if (ret_expect.size() != 0) error($sformatf("return: %0d entries lost", ret_expect.size()));
    if (up_expect.size() != 0) error($sformatf("uplink: %0d entries lost", up_expect.size()));
    if (fmsg_expect.size() != 0) error($sformatf("column messages: %0d lost", fmsg_expect.size()));
    if (tab_expect.size() != 0) error($sformatf("table messages: %0d lost", tab_expect.size()));
    if (mb_outstanding) error("mailbox: request left without an answer");
    foreach (count_sent_at[index]) begin
      if (count_sent_at[index].size() != 0)
        error($sformatf("count %0d: %0d pulses lost", index, count_sent_at[index].size()));
    end
    if (count_got < 100) error("too few counts");
    if (bx_requests.size() != 0)
      error($sformatf("soft reset: %0d bunch requests not served", bx_requests.size()));
    if (core_requests.size() != 0)
      error($sformatf("soft reset: %0d core requests not served", core_requests.size()));
    if (bx_srst_periods != bx_done)
      error($sformatf("soft reset: %0d bunch resets, %0d done", bx_srst_periods, bx_done));
    if (core_srst_periods != core_done)
      error($sformatf("soft reset: %0d core resets, %0d done", core_srst_periods, core_done));

    // Coverage of the cases the test is for
    if (stream_full_seen == 0 || ret_full_seen == 0 || up_full_seen == 0)
      error("a FIFO never ran full");
    if (stream_got < 100 || ret_got < 100 || up_got < 100 || fmsg_got < 100) error("too little traffic");
    if (mb_answers < 10) error("too few mailbox answers");
    if (tab_got < 50 || tab_epoch_checks < 1000) error("too few table messages or restart level checks");
    if (soft_resets != 0) begin
      if (bx_done == 0 || core_done == 0 || both_at_once == 0)
        error("soft reset cases not covered");
      if (bx_first_writes == 0 || core_first_writes == 0)
        error("no access in the first cycle after a clear");
      if (fmsg_first_bx == 0 || fmsg_first_core == 0)
        error("column messages: no write in the first cycle after a soft reset of each domain");
      if (mb_not_ready == 0) error("no mailbox request met a reset");
      if (mb_race && mb_races == 0) error("no mailbox answer met the falling request");
    end
    if (hard_resets != 0 && hard_count < 3) error("too few external resets");
    if (ts_checks < 1000 || tp_reads < 100 || (tp_tags_checked() && tp_tags < 100))
      error("too few bunch-count or array checks");

    $display("tb_xdom: stream %0d sent, %0d read, %0d dropped, full %0d", stream_sent, stream_got,
             stream_dropped, stream_full_seen);
    $display("tb_xdom: return %0d sent, %0d read, %0d dropped, full %0d", ret_sent, ret_got,
             ret_dropped, ret_full_seen);
    $display("tb_xdom: uplink %0d sent, %0d read, %0d dropped, full %0d", up_sent, up_got,
             up_dropped, up_full_seen);
    $display("tb_xdom: column messages %0d sent, %0d read, %0d dropped, %0d clears with messages",
             fmsg_sent, fmsg_got, fmsg_dropped, fmsg_cleared);
    $display(
        "tb_xdom: counts %0d sent, %0d taken, largest step %0d, longest latency %0d bunch cycles",
        count_sent, count_got, count_step_max, count_latency_max);
    $display(
        "tb_xdom: mailbox %0d requests, %0d answers, %0d not ready, %0d in a first cycle, %0d dropped by the core, %0d answered as the request fell",
        mb_requests, mb_answers, mb_not_ready, mb_first, mb_core_dropped, mb_races);
    $display(
        "tb_xdom: handshakes %0d (%0d cut by reset), bunch %0d, core %0d, both at once %0d, during a handshake %0d, free pulses %0d, longest %0d bunch cycles",
        handshakes, handshakes_cut, bx_done, core_done, both_at_once, during_handshake,
        free_pulses, handshake_max);
    $display(
        "tb_xdom: first-cycle accesses bunch %0d/%0d, core %0d/%0d; external resets %0d (synchronizer checked %0d); level checks %0d; frames %0d",
        bx_first_writes, bx_first_reads, core_first_writes, core_first_reads, hard_count,
        sync_checks, level_checks, frames);
    $display("tb_xdom: table messages %0d sent, %0d delivered, %0d dropped, longest %0d bunch cycles",
             tab_sent, tab_got, tab_dropped, tab_latency_max);
    $display(
        "tb_xdom: bunch count %0d steps, %0d checks, largest lag %0d; array %0d reads, %0d tags checked",
        ts_steps, ts_checks, ts_lag_max, tp_reads, tp_tags);

    // Cover points
    $display("  cover fmsg_never_full: %0d", fmsg_never_full);
    $display("  cover fmsg_cleared_in_handshake: %0d", fmsg_cleared);
    $display("  cover fmsg_first_write_bx_sreset: %0d", fmsg_first_bx);
    $display("  cover fmsg_first_write_core_sreset: %0d", fmsg_first_core);
    $display("  cover fmsg_first_write_hard_reset: %0d", fmsg_first_hard);
    $display("  cover tab_msg_across_core_sreset: %0d", tab_across_core_sreset);
    $display("  cover tab_msg_across_bx_sreset: %0d", tab_across_bx_sreset);

    if (errors == 0) begin
      $display("PASS: tb_xdom");
      $finish;
    end else begin
      $display("FAIL: tb_xdom with %0d errors", errors);
      $fatal(1, "tb_xdom failed");
    end
  end

endmodule
