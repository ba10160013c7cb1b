// Soft-reset handshake proof harness

module formal_sreset_hs #(
    parameter int BOUND = 12
) (
    input logic i_gclk,
    input logic i_clk_bx,
    input logic i_clk_core,
    input logic i_bx_sreq,
    input logic i_core_sreq,
    input logic i_up_idle
);

  typedef logic [4:0] count_t;

  logic [1:0] bx_edges_r = '0;
  logic [1:0] core_edges_r = '0;
  logic bx_rst_n;
  logic sample;
  logic core_rst_n;

  logic up_hold;
  logic quiesce;
  logic bx_xclr;
  logic sreset_done;
  logic core_xclr;

  logic [1:0] bx_clear_edges_r;
  logic [1:0] core_clear_edges_r;
  count_t busy_r;
  logic draining;

  // Previous step of the clocks, clears and edge flag
  logic rst_past;
  logic bx_clk_past;
  logic core_clk_past;
  logic bx_xclr_past;
  logic core_xclr_past;
  logic core_seen;
  logic core_seen_past;
  logic bx_rise;
  logic core_rise;
  logic checking;

  // Hold both sides in reset until each clock has ticked twice
  always_ff @(posedge i_clk_bx) if (bx_edges_r != 2'd3) bx_edges_r <= bx_edges_r + 2'd1;
  always_ff @(posedge i_clk_core) if (core_edges_r != 2'd3) core_edges_r <= core_edges_r + 2'd1;

  assign bx_rst_n   = (bx_edges_r >= 2'd2) && (core_edges_r >= 2'd2);
  assign core_rst_n = bx_rst_n;
  assign checking   = bx_rst_n && rst_past;

  gr_sreset_hs u_hs (
      .i_clk_bx           (i_clk_bx),
      .i_bx_rst_n         (bx_rst_n),
      .i_bx_sreq          (i_bx_sreq),
      .i_core_sreq        (i_core_sreq),
      .i_up_idle          (i_up_idle),
      .o_up_hold          (up_hold),
      .o_bx_quiesce       (quiesce),
      .o_bx_free_core_cols(),
      .o_bx_xclr          (bx_xclr),
      .o_bx_srst_n        (),
      .o_core_in_reset    (),
      .o_sreset_done      (sreset_done),
      .o_sreset_which     (),
      .o_busy             (),
      .i_clk_core         (i_clk_core),
      .i_core_rst_n       (core_rst_n),
      .o_core_abort       (),
      .o_core_xclr        (core_xclr),
      .o_core_srst_n      ()
  );

  // Count the edges each side has spent in clear
  always_ff @(posedge i_clk_bx) begin
    if (!bx_xclr) bx_clear_edges_r <= '0;
    else if (bx_clear_edges_r != 2'd3) bx_clear_edges_r <= bx_clear_edges_r + 2'd1;
  end

  always_ff @(posedge i_clk_core) begin
    if (!core_xclr) core_clear_edges_r <= '0;
    else if (core_clear_edges_r != 2'd3) core_clear_edges_r <= core_clear_edges_r + 2'd1;
  end

  // Count the bunches of a handshake, leaving out the wait for the uplink
  assign draining = u_hs.bx_state_r == 3'd1;

  always_ff @(posedge i_clk_bx) begin
    if (!bx_rst_n || !up_hold) busy_r <= '0;
    else if (!draining && busy_r != '1) busy_r <= busy_r + count_t'(1);
  end

  // Keep the previous step, on the fast clock in the simulator
`ifdef FORMAL
  logic [5:0] step_now;
  logic [5:0] step_past;

  assign step_now = {bx_rst_n, i_clk_bx, i_clk_core, bx_xclr, core_xclr, core_seen};
  assign {rst_past, bx_clk_past, core_clk_past, bx_xclr_past, core_xclr_past, core_seen_past} = step_past;

  for (genvar index = 0; index < 6; index++) begin : g_past
    formal_past u_past (
        .i_d(step_now[index]),
        .o_q(step_past[index])
    );
  end
`else
  always_ff @(posedge i_gclk) begin
    {rst_past, bx_clk_past, core_clk_past, bx_xclr_past, core_xclr_past, core_seen_past} <= {
      bx_rst_n, i_clk_bx, i_clk_core, bx_xclr, core_xclr, core_seen
    };
  end
`endif

  // Note a core edge since the last bunch edge
  assign bx_rise   = i_clk_bx && !bx_clk_past;
  assign core_rise = i_clk_core && !core_clk_past;
  assign core_seen = !bx_rise && (core_seen_past || core_rise);

`ifdef FORMAL
  // Run the core clock faster than the bunch clock
  always_comb begin
    if (bx_rise) assume (core_seen_past);
  end
`endif

  // Check every step in the proof, and in the simulator only while the fast clock is low
  // because the stimulus and the state are out of step in its high half.
`ifdef FORMAL
  assign sample = 1'b1;
`else
  assign sample = !i_gclk;
`endif

  // Check the bound and the order of the clears
  always_comb begin
    if (checking && sample) begin
      p_busy_bound : assert final (busy_r <= count_t'(BOUND));
      p_done_at_end : assert final (!(up_hold == 1'b0 && busy_r != '0) || sreset_done);
      p_bx_clear_inside_core :
      assert final (!(bx_xclr && !bx_xclr_past) || (core_xclr && core_clear_edges_r != '0));
      p_core_release_inside_bx :
      assert final (!(core_xclr_past && !core_xclr) || (bx_xclr && bx_clear_edges_r != '0));
      p_bx_release_after_core : assert final (!(bx_xclr_past && !bx_xclr) || !core_xclr);
      p_core_clear_first : assert final (!(core_xclr && !core_xclr_past) || !bx_xclr);
      p_clear_in_quiesce : assert final (!(bx_xclr || core_xclr) || quiesce);
    end
  end

`ifndef FORMAL
  // Check the same in the simulator
  a_busy_bound :
  assert property (@(posedge i_clk_bx) disable iff (!checking) busy_r <= count_t'(BOUND))
  else $error("formal_sreset_hs: handshake longer than %0d bunches", BOUND);

  a_done_at_end :
  assert property (@(posedge i_clk_bx) disable iff (!checking) $fell(up_hold) |-> sreset_done)
  else $error("formal_sreset_hs: handshake ended without done");

  a_bx_clear_inside_core :
  assert property (@(posedge i_gclk) disable iff (!checking) $rose(
      bx_xclr
  ) |-> core_xclr && core_clear_edges_r != '0)
  else $error("formal_sreset_hs: bunch side cleared before the core side");

  a_core_release_inside_bx :
  assert property (@(posedge i_gclk) disable iff (!checking) $fell(
      core_xclr
  ) |-> bx_xclr && bx_clear_edges_r != '0)
  else $error("formal_sreset_hs: core side released outside the bunch clear");

  a_bx_release_after_core :
  assert property (@(posedge i_gclk) disable iff (!checking) $fell(bx_xclr) |-> !core_xclr)
  else $error("formal_sreset_hs: bunch side released before the core side");

  a_core_clear_first :
  assert property (@(posedge i_gclk) disable iff (!checking) $rose(core_xclr) |-> !bx_xclr)
  else $error("formal_sreset_hs: core side cleared while the bunch side was in clear");

  a_clear_in_quiesce :
  assert property (@(posedge i_gclk) disable iff (!checking) (bx_xclr || core_xclr) |-> quiesce)
  else $error("formal_sreset_hs: clear outside quiesce");
`endif

endmodule
