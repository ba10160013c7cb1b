// Soft-reset handshake

module gr_sreset_hs (
    // Bunch side
    input  logic i_clk_bx,
    input  logic i_bx_rst_n,
    input  logic i_bx_sreq,
    input  logic i_core_sreq,
    input  logic i_up_idle,
    output logic o_up_hold,
    output logic o_bx_quiesce,
    output logic o_bx_free_core_cols,
    output logic o_bx_xclr,
    output logic o_bx_srst_n,
    output logic o_core_in_reset,
    output logic o_sreset_done,
    output logic o_sreset_which,
    output logic o_busy,

    // Core side
    input  logic i_clk_core,
    input  logic i_core_rst_n,
    output logic o_core_abort,
    output logic o_core_xclr,
    output logic o_core_srst_n
);

  typedef enum logic [2:0] {
    BX_IDLE    = 3'd0,
    BX_DRAIN   = 3'd1,
    BX_REQUEST = 3'd2,
    BX_ACKED   = 3'd3,
    BX_RELEASE = 3'd4
  } bx_state_e;

  typedef enum logic [1:0] {
    CORE_IDLE  = 2'd0,
    CORE_ABORT = 2'd1,
    CORE_HOLD  = 2'd2
  } core_state_e;

  localparam bit WHICH_BX = 1'b0;
  localparam bit WHICH_CORE = 1'b1;

  bx_state_e bx_state_r;
  bx_state_e bx_state_nxt;
  logic pend_bx_r;
  logic pend_core_r;
  logic take;
  logic target_bx_r;
  logic target_bx_nxt;
  logic target_core_r;
  logic target_core_nxt;
  logic req_r;
  logic req_nxt;
  logic hold_r;
  logic hold_nxt;
  logic quiesce_r;
  logic quiesce_nxt;
  logic bx_xclr_r;
  logic bx_xclr_nxt;
  logic bx_srst_r;
  logic bx_srst_nxt;
  logic free_r;
  logic free_nxt;
  logic done_r;
  logic done_nxt;
  logic which_r;
  logic which_nxt;
  logic second_done_r;
  logic second_done_nxt;
  logic ack_bsync;
  logic core_up_bsync;

  core_state_e core_state_r;
  core_state_e core_state_nxt;
  logic core_target_r;
  logic core_target_nxt;
  logic req_csync;
  logic ack_r;
  logic core_xclr_r;
  logic core_srst_r;
  logic core_up_r;

  // ---------------------------------------------------------------------------
  // Bunch side

  // Remember requests until a handshake takes them
  assign take = (bx_state_r == BX_IDLE) && (pend_bx_r || pend_core_r);

  always_ff @(posedge i_clk_bx) begin
    if (!i_bx_rst_n) begin
      pend_bx_r   <= 1'b0;
      pend_core_r <= 1'b0;
    end else begin
      pend_bx_r   <= (pend_bx_r && !take) || i_bx_sreq;
      pend_core_r <= (pend_core_r && !take) || i_core_sreq;
    end
  end

  // Step through the phases
  always_comb begin
    bx_state_nxt = bx_state_r;
    target_bx_nxt = target_bx_r;
    target_core_nxt = target_core_r;
    case (bx_state_r)
      BX_IDLE: begin
        if (take) begin
          target_bx_nxt = pend_bx_r;
          target_core_nxt = pend_core_r;
          bx_state_nxt = pend_bx_r ? BX_DRAIN : BX_REQUEST;
        end
      end
      BX_DRAIN: begin
        if (i_up_idle) begin
          bx_state_nxt = BX_REQUEST;
        end
      end
      BX_REQUEST: begin
        if (ack_bsync) begin
          bx_state_nxt = BX_ACKED;
        end
      end
      BX_ACKED: begin
        bx_state_nxt = BX_RELEASE;
      end
      BX_RELEASE: begin
        if (!ack_bsync) begin
          bx_state_nxt = BX_IDLE;
        end
      end
      default: bx_state_nxt = BX_IDLE;
    endcase
  end

  // Drive the bunch-side levels from the next phase.
  // The clear rises one cycle before the request drops, so the bunch-side
  // pointers are already zero when the core leaves its own clear.
  always_comb begin
    hold_nxt = bx_state_nxt != BX_IDLE;
    req_nxt = (bx_state_nxt == BX_REQUEST) || (bx_state_nxt == BX_ACKED);
    quiesce_nxt = req_nxt || (bx_state_nxt == BX_RELEASE);
    bx_xclr_nxt = (bx_state_nxt == BX_ACKED) || (bx_state_nxt == BX_RELEASE);
    bx_srst_nxt = bx_xclr_nxt && target_bx_nxt;
    free_nxt = (bx_state_r == BX_REQUEST) && (bx_state_nxt == BX_ACKED);
  end

  // Report each reset domain once the handshake ends
  always_comb begin
    done_nxt = 1'b0;
    which_nxt = which_r;
    second_done_nxt = 1'b0;
    if ((bx_state_r == BX_RELEASE) && (bx_state_nxt == BX_IDLE)) begin
      done_nxt = 1'b1;
      which_nxt = target_bx_r ? WHICH_BX : WHICH_CORE;
      second_done_nxt = target_bx_r && target_core_r;
    end else if (second_done_r) begin
      done_nxt  = 1'b1;
      which_nxt = WHICH_CORE;
    end
  end

  always_ff @(posedge i_clk_bx) begin
    if (!i_bx_rst_n) begin
      bx_state_r <= BX_IDLE;
      target_bx_r <= 1'b0;
      target_core_r <= 1'b0;
      req_r <= 1'b0;
      hold_r <= 1'b0;
      quiesce_r <= 1'b0;
      bx_xclr_r <= 1'b0;
      bx_srst_r <= 1'b0;
      free_r <= 1'b0;
      done_r <= 1'b0;
      which_r <= WHICH_BX;
      second_done_r <= 1'b0;
    end else begin
      bx_state_r <= bx_state_nxt;
      target_bx_r <= target_bx_nxt;
      target_core_r <= target_core_nxt;
      req_r <= req_nxt;
      hold_r <= hold_nxt;
      quiesce_r <= quiesce_nxt;
      bx_xclr_r <= bx_xclr_nxt;
      bx_srst_r <= bx_srst_nxt;
      free_r <= free_nxt;
      done_r <= done_nxt;
      which_r <= which_nxt;
      second_done_r <= second_done_nxt;
    end
  end

  // Bring the acknowledge and the core hard-reset state over
  gr_sync_bit #(
      .WIDTH(2)
  ) u_core_to_bx (
      .i_clk  (i_clk_bx),
      .i_rst_n(i_bx_rst_n),
      .i_d    ({core_up_r, ack_r}),
      .o_q    ({core_up_bsync, ack_bsync})
  );

  assign o_up_hold = hold_r;
  assign o_bx_quiesce = quiesce_r;
  assign o_bx_free_core_cols = free_r;
  assign o_bx_xclr = bx_xclr_r;
  assign o_bx_srst_n = i_bx_rst_n && !bx_srst_r;
  assign o_core_in_reset = quiesce_r || !core_up_bsync;
  assign o_sreset_done = done_r;
  assign o_sreset_which = which_r;
  assign o_busy = hold_r || pend_bx_r || pend_core_r;

  // ---------------------------------------------------------------------------
  // Core side

  gr_cell_sync u_req_sync (
      .i_clk  (i_clk_core),
      .i_rst_n(i_core_rst_n),
      .i_d    (req_r),
      .o_q    (req_csync)
  );

  // Abort and clear for a cycle before acknowledging, so that the core-side
  // pointers are zero before the bunch side clears its own
  always_comb begin
    core_state_nxt  = core_state_r;
    core_target_nxt = core_target_r;
    case (core_state_r)
      CORE_IDLE: begin
        // The bunch side holds the target while its request is up
        if (req_csync) begin
          core_target_nxt = target_core_r;
          core_state_nxt  = CORE_ABORT;
        end
      end
      CORE_ABORT: begin
        core_state_nxt = CORE_HOLD;
      end
      CORE_HOLD: begin
        if (!req_csync) begin
          core_state_nxt = CORE_IDLE;
        end
      end
      default: core_state_nxt = CORE_IDLE;
    endcase
  end

  always_ff @(posedge i_clk_core) begin
    if (!i_core_rst_n) begin
      core_state_r <= CORE_IDLE;
      core_target_r <= 1'b0;
      core_xclr_r <= 1'b0;
      core_srst_r <= 1'b0;
      ack_r <= 1'b0;
      core_up_r <= 1'b0;
    end else begin
      core_state_r <= core_state_nxt;
      core_target_r <= core_target_nxt;
      core_xclr_r <= core_state_nxt != CORE_IDLE;
      core_srst_r <= (core_state_nxt != CORE_IDLE) && core_target_nxt;
      ack_r <= core_state_nxt == CORE_HOLD;
      core_up_r <= 1'b1;
    end
  end

  assign o_core_abort  = core_xclr_r;
  assign o_core_xclr   = core_xclr_r;
  assign o_core_srst_n = i_core_rst_n && !core_srst_r;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions

  logic hold_past;
  logic target_bx_past;
  logic target_core_past;
  logic bx_xclr_past;
  logic req_csync_past;
  logic ack_past;
  logic core_xclr_past;

  // Values of the previous cycle
  always_ff @(posedge i_clk_bx) begin
    hold_past <= hold_r;
    target_bx_past <= target_bx_r;
    target_core_past <= target_core_r;
    bx_xclr_past <= bx_xclr_r;
  end

  always_ff @(posedge i_clk_core) begin
    req_csync_past <= req_csync;
    ack_past <= ack_r;
    core_xclr_past <= core_xclr_r;
  end

  // Phase 1: a bunch reset waits for the uplink to be between frames
  a_bx_target_waits_uplink :
  assert property (@(posedge i_clk_bx) disable iff (!i_bx_rst_n)
      (!req_r && req_nxt && target_bx_nxt) |-> (hold_r && i_up_idle))
  else $error("gr_sreset_hs: bunch reset requested during an uplink frame");

  a_quiesce_holds_uplink :
  assert property (@(posedge i_clk_bx) disable iff (!i_bx_rst_n) quiesce_r |-> hold_r)
  else $error("gr_sreset_hs: quiesce without uplink hold");

  // Phase 2: the request rises only after the last acknowledge fell
  a_req_rise_after_ack_low :
  assert property (@(posedge i_clk_bx) disable iff (!i_bx_rst_n) (!req_r && req_nxt) |-> !ack_bsync)
  else $error("gr_sreset_hs: request raised while the acknowledge was up");

  a_req_implies_quiesce :
  assert property (@(posedge i_clk_bx) disable iff (!i_bx_rst_n) req_r |-> quiesce_r)
  else $error("gr_sreset_hs: request without quiesce");

  a_req_held_until_ack :
  assert property (@(posedge i_clk_bx) disable iff (!i_bx_rst_n) (req_r && !ack_bsync) |=> req_r)
  else $error("gr_sreset_hs: request dropped before the acknowledge");

  a_target_stable :
  assert property (@(posedge i_clk_bx) disable iff (!i_bx_rst_n)
      (hold_r && hold_past) |->
      (target_bx_r == target_bx_past && target_core_r == target_core_past))
  else $error("gr_sreset_hs: target changed during a handshake");

  // Phase 4: free, clear and reset only after the acknowledge
  a_bx_clear_after_ack :
  assert property (@(posedge i_clk_bx) disable iff (!i_bx_rst_n)
      (!bx_xclr_r && bx_xclr_nxt) |-> (ack_bsync && req_r))
  else $error("gr_sreset_hs: bunch clear before the core acknowledged");

  a_free_once :
  assert property (@(posedge i_clk_bx) disable iff (!i_bx_rst_n)
      free_r |-> (bx_xclr_r && !bx_xclr_past))
  else $error("gr_sreset_hs: column free outside the start of the clear");

  a_bx_srst_target :
  assert property (@(posedge i_clk_bx) disable iff (!i_bx_rst_n)
      bx_srst_r |-> (bx_xclr_r && target_bx_r))
  else $error("gr_sreset_hs: bunch units reset outside a bunch soft reset");

  a_req_drop_after_clear :
  assert property (@(posedge i_clk_bx) disable iff (!i_bx_rst_n) (req_r && !req_nxt) |-> bx_xclr_r)
  else $error("gr_sreset_hs: request dropped before the bunch clear");

  // Phase 6: release after the acknowledge fell
  a_bx_release_after_ack_drop :
  assert property (@(posedge i_clk_bx) disable iff (!i_bx_rst_n)
      (bx_xclr_r && !bx_xclr_nxt) |-> (!ack_bsync && !req_r))
  else $error("gr_sreset_hs: bunch released before the core released");

  a_done_pulse :
  assert property (@(posedge i_clk_bx) disable iff (!i_bx_rst_n)
      (done_r && !second_done_r) |=> !done_r)
  else $error("gr_sreset_hs: done longer than its pulses");

  // Phase 3: the core acknowledges only with its side cleared
  a_core_ack_rise_with_req :
  assert property (@(posedge i_clk_core) disable iff (!i_core_rst_n)
      (ack_r && !ack_past) |-> req_csync_past)
  else $error("gr_sreset_hs: core acknowledged without a request");

  a_core_ack_implies_clear :
  assert property (@(posedge i_clk_core) disable iff (!i_core_rst_n)
      ack_r |-> (core_xclr_r && core_xclr_past))
  else $error("gr_sreset_hs: core acknowledge without a clear in effect");

  a_core_srst_target :
  assert property (@(posedge i_clk_core) disable iff (!i_core_rst_n)
      core_srst_r |-> (core_xclr_r && core_target_r))
  else $error("gr_sreset_hs: core units reset outside a core soft reset");

  // The core units tell a soft reset from i_rst_n by the abort around it
  a_core_srst_in_abort :
  assert property (@(posedge i_clk_core) (i_core_rst_n && !o_core_srst_n) |-> o_core_abort)
  else $error("gr_sreset_hs: core units in soft reset without the abort");

  // Phase 5: the core releases only after the request fell
  a_core_release_after_req_drop :
  assert property (@(posedge i_clk_core) disable iff (!i_core_rst_n)
      (core_xclr_past && !core_xclr_r) |-> !req_csync_past)
  else $error("gr_sreset_hs: core released while the request was up");
`endif

endmodule
