// Proof harnesses under random stimulus

module tb_formal_harness;
  import gr_pkg::*;

  localparam time STEP = 1000;
  localparam int COLUMNS = 4;

  logic gclk = 1'b0;
  int unsigned steps = 4000;

  // Asynchronous FIFO stimulus
  logic fifo_wclk = 1'b0;
  logic fifo_rclk = 1'b0;
  logic fifo_quiesce = 1'b0;
  logic fifo_core_clear = 1'b0;
  logic fifo_bx_clear = 1'b0;
  logic fifo_core_stop = 1'b0;
  logic fifo_w_valid = 1'b0;
  logic fifo_r_ready = 1'b0;
  int unsigned fifo_phase = 0;
  int unsigned write_rate;
  int unsigned read_rate;

  // Column manager stimulus
  logic col_clk = 1'b0;
  logic col_hit_any = 1'b0;
  logic col_veto = 1'b0;
  logic col_running = 1'b0;
  ncol_t col_depth = '0;
  colmask_t col_release = '0;
  logic col_sent_valid = 1'b0;
  col_t col_sent_col = '0;
  logic col_ret_valid = 1'b0;
  ret_t col_ret_data = '0;
  logic col_quiesce = 1'b0;
  logic col_free_core = 1'b0;

  // Soft-reset handshake stimulus
  logic bx_clk = 1'b0;
  logic core_clk = 1'b0;
  logic bx_sreq = 1'b0;
  logic core_sreq = 1'b0;
  logic up_idle = 1'b0;
  int unsigned bx_half;
  int unsigned bx_phase = 0;

  // Accept order stimulus
  logic l1m_clk = 1'b0;
  logic order_accept = 1'b0;
  logic order_ecr = 1'b0;
  logic order_running = 1'b0;
  logic order_boundary = 1'b0;
  logic order_cfg_load = 1'b0;
  logic [7:0] order_latency = 8'd2;
  logic [1:0] order_window = 2'd1;
  logic order_commit_valid = 1'b0;
  col_t order_commit_col = '0;
  logic order_quiesce = 1'b0;
  logic order_bx_reset = 1'b0;
  logic order_second_done = 1'b0;
  logic order_s_ready = 1'b0;
  logic order_pick = 1'b0;
  int unsigned order_stall = 0;
  int unsigned order_handshake = 0;
  logic [7:0] small_latency;
  logic [1:0] small_window;

  // Release and streaming stimulus
  logic both_hit_any = 1'b0;
  logic both_veto = 1'b0;
  logic both_running = 1'b0;
  ncol_t both_depth = ncol_t'(COLUMNS);
  logic both_accept = 1'b0;
  logic both_boundary = 1'b0;
  logic both_cfg_load = 1'b0;
  logic [7:0] both_latency = 8'd2;
  logic [1:0] both_window = 2'd1;
  logic both_ret_valid = 1'b0;
  ret_t both_ret_data = '0;
  logic both_quiesce = 1'b0;
  logic both_free_core = 1'b0;
  logic both_bx_reset = 1'b0;
  logic both_s_ready = 1'b0;
  int unsigned both_handshake = 0;

  // Activity seen
  int unsigned order_checked = 0;
  int unsigned order_overflows = 0;
  int unsigned order_unknown = 0;
  int unsigned order_flagged = 0;
  int unsigned small_checked = 0;
  int unsigned small_unknown = 0;
  int unsigned both_sent = 0;
  int unsigned both_released = 0;
  int unsigned fifo_reads = 0;
  int unsigned fifo_clears = 0;
  int unsigned col_selects = 0;
  int unsigned hs_done = 0;

  always #(STEP / 2) gclk = ~gclk;

  formal_afifo #(
      .BX_WRITES(1'b1)
  ) u_afifo_b2c (
      .i_gclk      (gclk),
      .i_wclk      (fifo_wclk),
      .i_rclk      (fifo_rclk),
      .i_quiesce   (fifo_quiesce),
      .i_core_clear(fifo_core_clear),
      .i_bx_clear  (fifo_bx_clear),
      .i_core_stop (fifo_core_stop),
      .i_w_valid   (fifo_w_valid),
      .i_r_ready   (fifo_r_ready)
  );

  formal_afifo #(
      .BX_WRITES(1'b0)
  ) u_afifo_c2b (
      .i_gclk      (gclk),
      .i_wclk      (fifo_wclk),
      .i_rclk      (fifo_rclk),
      .i_quiesce   (fifo_quiesce),
      .i_core_clear(fifo_core_clear),
      .i_bx_clear  (fifo_bx_clear),
      .i_core_stop (fifo_core_stop),
      .i_w_valid   (fifo_w_valid),
      .i_r_ready   (fifo_r_ready)
  );

  formal_colmgr u_colmgr (
      .i_gclk          (gclk),
      .i_clk           (col_clk),
      .i_hit_any       (col_hit_any),
      .i_noise_veto    (col_veto),
      .i_running       (col_running),
      .i_depth         (col_depth),
      .i_release       (col_release),
      .i_sent_valid    (col_sent_valid),
      .i_sent_col      (col_sent_col),
      .i_ret_valid     (col_ret_valid),
      .i_ret_data      (col_ret_data),
      .i_quiesce       (col_quiesce),
      .i_free_core_cols(col_free_core)
  );

  formal_sreset_hs u_sreset_hs (
      .i_gclk     (gclk),
      .i_clk_bx   (bx_clk),
      .i_clk_core (core_clk),
      .i_bx_sreq  (bx_sreq),
      .i_core_sreq(core_sreq),
      .i_up_idle  (up_idle)
  );

  formal_l1m_order u_l1m_order (
      .i_clk         (l1m_clk),
      .i_accept      (order_accept),
      .i_ecr         (order_ecr),
      .i_running     (order_running),
      .i_boundary    (order_boundary),
      .i_cfg_load    (order_cfg_load),
      .i_latency     (order_latency),
      .i_window      (order_window),
      .i_commit_valid(order_commit_valid),
      .i_commit_col  (order_commit_col),
      .i_quiesce     (order_quiesce),
      .i_bx_reset    (order_bx_reset),
      .i_second_done (order_second_done),
      .i_s_ready     (order_s_ready),
      .i_pick        (order_pick)
  );

  // Run the accept stream at the size of its unbounded proof as well
  assign small_latency = (order_latency > 8'd3) ? 8'd3 : order_latency;
  assign small_window  = order_window & 2'd1;

  formal_l1m_order #(
      .AQ_SLOTS   (4),
      .OVF_SLOTS  (2),
      .LATENCY_MAX(3),
      .WINDOW_MAX (1)
  ) u_l1m_order_small (
      .i_clk         (l1m_clk),
      .i_accept      (order_accept),
      .i_ecr         (order_ecr),
      .i_running     (order_running),
      .i_boundary    (order_boundary),
      .i_cfg_load    (order_cfg_load),
      .i_latency     (small_latency),
      .i_window      (small_window),
      .i_commit_valid(order_commit_valid),
      .i_commit_col  (order_commit_col),
      .i_quiesce     (order_quiesce),
      .i_bx_reset    (order_bx_reset),
      .i_second_done (order_second_done),
      .i_s_ready     (order_s_ready),
      .i_pick        (order_pick)
  );

  formal_l1m_colmgr u_l1m_colmgr (
      .i_clk           (l1m_clk),
      .i_hit_any       (both_hit_any),
      .i_noise_veto    (both_veto),
      .i_running       (both_running),
      .i_depth         (both_depth),
      .i_accept        (both_accept),
      .i_boundary      (both_boundary),
      .i_cfg_load      (both_cfg_load),
      .i_latency       (both_latency),
      .i_window        (both_window),
      .i_ret_valid     (both_ret_valid),
      .i_ret_data      (both_ret_data),
      .i_quiesce       (both_quiesce),
      .i_free_core_cols(both_free_core),
      .i_bx_reset      (both_bx_reset),
      .i_s_ready       (both_s_ready)
  );

  // Return true with a chance of percent in a hundred
  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // Tick the clocks on the fast clock
  always @(posedge gclk) begin
    if (chance(write_rate)) fifo_wclk = ~fifo_wclk;
    if (chance(read_rate)) fifo_rclk = ~fifo_rclk;
    col_clk  = ~col_clk;
    l1m_clk  = ~l1m_clk;
    core_clk = ~core_clk;
    bx_phase = bx_phase + 1;
    if (bx_phase >= bx_half) begin
      bx_phase = 0;
      bx_clk   = ~bx_clk;
    end
  end

  // Drive the FIFOs, clearing them in the order of the soft-reset handshake
  task automatic drive_fifo();
    fifo_w_valid   = chance(60);
    fifo_r_ready   = chance(60);
    fifo_core_stop = chance(5);
    case (fifo_phase)
      0:
      if (chance(1)) begin
        fifo_quiesce = 1'b1;
        fifo_phase   = 1;
      end
      1:
      if (chance(30)) begin
        fifo_core_clear = 1'b1;
        fifo_phase = 2;
      end
      2:
      if (u_afifo_b2c.core_clear_edges != 0 && u_afifo_c2b.core_clear_edges != 0 && chance(
              50
          )) begin
        fifo_bx_clear = 1'b1;
        fifo_phase = 3;
      end
      3:
      if (u_afifo_b2c.bx_clear_edges != 0 && u_afifo_c2b.bx_clear_edges != 0 && chance(50)) begin
        fifo_core_clear = 1'b0;
        fifo_phase = 4;
      end
      default:
      if (chance(30)) begin
        fifo_bx_clear = 1'b0;
        fifo_quiesce = 1'b0;
        fifo_clears = fifo_clears + 1;
        fifo_phase = 0;
      end
    endcase
  endtask

  // Drive the column manager with legal frees only
  task automatic drive_colmgr();
    colmask_t held;
    colmask_t core;
    int unsigned column;

    held = u_colmgr.held;
    core = u_colmgr.core;
    col_hit_any = chance(50);
    col_veto = chance(10);
    col_running = chance(90);
    col_quiesce = chance(5);
    col_depth = ncol_t'($urandom_range(7));

    col_release = '0;
    for (int index = 0; index < COLUMNS; index++) begin
      if (held[index] && chance(20)) col_release[index] = 1'b1;
    end

    col_sent_valid = 1'b0;
    column = $urandom_range(COLUMNS - 1);
    if (held[column] && !col_release[column] && chance(40)) begin
      col_sent_valid = 1'b1;
      col_sent_col   = col_t'(column);
    end

    col_ret_valid = 1'b0;
    col_ret_data = '0;
    column = $urandom_range(COLUMNS - 1);
    if (chance(5)) begin
      col_ret_valid = 1'b1;
      col_ret_data.kind = RET_EVENT_END;
    end else if (core[column] && chance(40)) begin
      col_ret_valid = 1'b1;
      col_ret_data.kind = RET_COLUMN;
      col_ret_data.col = col_t'(column);
    end

    col_free_core = !col_ret_valid && chance(2);
  endtask

  // Drive the soft-reset requests and the uplink
  task automatic drive_sreset();
    bx_sreq   = chance(1);
    core_sreq = chance(1);
    up_idle   = chance(70);
  endtask

  // Drive a handshake: quiesce for a few bunches, with a bunch reset inside
  // it now and then, and a second done pulse after some of them
  task automatic drive_handshake(ref int unsigned phase, ref logic quiesce, ref logic bx_reset,
                                 input int unsigned start_percent);
    bx_reset = 1'b0;
    if (phase == 0) begin
      quiesce = 1'b0;
      if (chance(start_percent)) phase = $urandom_range(4, 12);
    end else begin
      quiesce = 1'b1;
      bx_reset = chance(40);
      phase--;
    end
  endtask

  // Drive the accept queue, stalling the stream long enough to overflow it
  task automatic drive_order();
    order_accept = chance(35);
    order_ecr = !order_accept && chance(3);
    order_running = chance(97);
    order_boundary = chance(3);
    order_cfg_load = chance(3);
    if (order_cfg_load) begin
      order_latency = 8'($urandom_range(1, 6));
      order_window  = 2'($urandom_range(3));
    end
    order_commit_valid = chance(50);
    order_commit_col = col_t'($urandom_range(COLUMNS - 1));
    drive_handshake(order_handshake, order_quiesce, order_bx_reset, 1);
    order_second_done = chance(30);
    if (order_stall != 0) begin
      order_stall--;
      order_s_ready = 1'b0;
    end else begin
      order_s_ready = chance(70);
      if (chance(1)) order_stall = $urandom_range(20, 120);
    end
    order_pick = chance(20);
  endtask

  // Drive the column manager and the accept matching together, returning
  // columns the core holds
  task automatic drive_both();
    colmask_t core;
    int unsigned column;

    core = u_l1m_colmgr.core;
    both_hit_any = chance(60);
    both_veto = chance(10);
    both_running = chance(95);
    if (chance(2)) both_depth = ncol_t'($urandom_range(1, COLUMNS));
    both_accept = chance(30);
    both_boundary = chance(3);
    both_cfg_load = chance(3);
    if (both_cfg_load) begin
      both_latency = 8'($urandom_range(1, 6));
      both_window  = 2'($urandom_range(3));
    end
    drive_handshake(both_handshake, both_quiesce, both_bx_reset, 1);
    both_free_core = both_quiesce && chance(20);
    both_s_ready = chance(60);

    both_ret_valid = 1'b0;
    both_ret_data = '0;
    column = $urandom_range(COLUMNS - 1);
    if (!both_quiesce && !both_free_core) begin
      if (chance(5)) begin
        both_ret_valid = 1'b1;
        both_ret_data.kind = RET_EVENT_END;
      end else if (core[column] && chance(40)) begin
        both_ret_valid = 1'b1;
        both_ret_data.kind = RET_COLUMN;
        both_ret_data.col = col_t'(column);
      end
    end
  endtask

  // Count the activity that the checks saw
  always @(posedge fifo_rclk) begin
    if (u_afifo_b2c.checking && u_afifo_b2c.read) fifo_reads++;
    if (u_afifo_c2b.checking && u_afifo_c2b.read) fifo_reads++;
  end
  always @(posedge col_clk) if (u_colmgr.col_sel_en) col_selects++;
  always @(posedge bx_clk) if (u_sreset_hs.sreset_done) hs_done++;
  always @(posedge l1m_clk) begin
    if (u_l1m_order.rst_n && u_l1m_order.watch_write) order_checked++;
    if (u_l1m_order.rst_n && u_l1m_order.event_write) begin
      if (u_l1m_order.written.flags.overflow) order_overflows++;
      if (u_l1m_order.written.flags.bcid_unknown) order_unknown++;
      if (u_l1m_order.written.flags.soft_reset) order_flagged++;
    end
    if (u_l1m_order_small.rst_n && u_l1m_order_small.watch_write) small_checked++;
    if (u_l1m_order_small.rst_n && u_l1m_order_small.event_write
        && u_l1m_order_small.written.flags.bcid_unknown)
      small_unknown++;
    if (u_l1m_colmgr.rst_n && u_l1m_colmgr.sent_valid) both_sent++;
    if (u_l1m_colmgr.rst_n && u_l1m_colmgr.release_mask != '0) both_released++;
  end

  initial begin
    void'($value$plusargs("steps=%d", steps));
    write_rate = $urandom_range(20, 100);
    read_rate = $urandom_range(20, 100);
    bx_half = $urandom_range(2, 5);
    $display(
        "tb_formal_harness: %0d steps, FIFO clock rates %0d %% and %0d %%, bunch half period %0d",
        steps, write_rate, read_rate, bx_half);

    for (int unsigned step = 1; step <= steps; step++) begin
      @(posedge gclk);
      #(STEP / 4);
      drive_fifo();
      drive_colmgr();
      drive_sreset();
      if (l1m_clk) begin
        drive_order();
        drive_both();
      end
      if (step % 1000 == 0)
        $display(
            "tb_formal_harness: step %0d, FIFO reads %0d, clears %0d, columns selected %0d, handshakes %0d",
            step,
            fifo_reads,
            fifo_clears,
            col_selects,
            hs_done
        );
    end

    $display(
        "tb_formal_harness: accept order checks %0d, overflow records %0d, beyond the FIFO %0d, soft_reset %0d",
        order_checked, order_overflows, order_unknown, order_flagged);
    $display("tb_formal_harness: accept order checks at 4 queue slots %0d, beyond the FIFO %0d",
             small_checked, small_unknown);
    $display("tb_formal_harness: columns streamed %0d, releases %0d", both_sent, both_released);
    if (fifo_reads == 0 || fifo_clears == 0 || col_selects == 0 || hs_done == 0 || order_checked == 0
        || order_overflows == 0 || order_flagged == 0 || small_checked == 0 || small_unknown == 0
        || both_sent == 0 || both_released == 0) begin
      $display("FAIL: tb_formal_harness saw too little activity");
      $fatal(1);
    end
    $display("PASS: tb_formal_harness");
    $finish;
  end

endmodule
