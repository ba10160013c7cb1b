// Comparator capture bank

module gr_wilk_bank
  import gr_pkg::*;
#(
    parameter int CHANNELS = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    // Comparators of one gain
    input logic [CH_MAX-1:0] i_cmp,

    // Run timing from the sequencer
    input logic    i_clear,
    input logic    i_arm,
    input chmask_t i_enable,
    input logic    i_stuck_check,
    input logic    i_window,
    input logic    i_last_tick,
    input code_t   i_gray,

    // Codes and flags of the last armed run
    output code_t   o_code   [CHANNELS],
    output chmask_t o_fired,
    output chmask_t o_timeout,
    output chmask_t o_stuck
);

  logic [CHANNELS-1:0] cmp_sync;
  code_t code_r[CHANNELS];
  chmask_t fired_r;
  chmask_t timeout_r;
  chmask_t stuck_r;

  // ---------------------------------------------------------------------------
  // Comparator synchronizers

  for (genvar channel = 0; channel < CH_MAX; channel++) begin : g_sync
    if (channel < CHANNELS) begin : g_used
      gr_cell_sync #(
          .STAGES(2)
      ) u_sync (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_d    (i_cmp[channel]),
          .o_q    (cmp_sync[channel])
      );
    end else begin : g_unused
      logic unused_cmp;
      assign unused_cmp = i_cmp[channel];
    end
  end

  // ---------------------------------------------------------------------------
  // Capture

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
    logic armed;
    logic stuck_seen;
    logic capture;

    assign armed = i_arm && i_enable[channel] && !fired_r[channel];
    assign stuck_seen = armed && i_stuck_check && cmp_sync[channel];
    assign capture = armed && i_window && (cmp_sync[channel] || i_last_tick);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_clear) begin
        fired_r[channel]   <= 1'b0;
        timeout_r[channel] <= 1'b0;
        stuck_r[channel]   <= 1'b0;
      end else if (stuck_seen) begin
        fired_r[channel] <= 1'b1;
        stuck_r[channel] <= 1'b1;
      end else if (capture) begin
        fired_r[channel]   <= 1'b1;
        timeout_r[channel] <= !cmp_sync[channel];
      end
    end

    // Take the code from the counter copy delayed by the synchronizer depth
    always_ff @(posedge i_clk) begin
      if (stuck_seen) begin
        code_r[channel] <= '0;
      end else if (capture) begin
        code_r[channel] <= i_gray;
      end
    end
  end

  for (genvar channel = CHANNELS; channel < CH_MAX; channel++) begin : g_no_channel
    logic unused_enable;
    assign unused_enable = i_enable[channel];
    assign fired_r[channel] = 1'b0;
    assign timeout_r[channel] = 1'b0;
    assign stuck_r[channel] = 1'b0;
  end

  assign o_code    = code_r;
  assign o_fired   = fired_r;
  assign o_timeout = timeout_r;
  assign o_stuck   = stuck_r;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions

  initial begin
    if (CHANNELS > CH_MAX) begin
      $fatal(1, "gr_wilk_bank: %0d channels beyond the package width", CHANNELS);
    end
  end

  a_no_capture_disarmed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rst_n && !i_clear && !i_arm) |=> $stable(
      fired_r
  ))
  else $error("gr_wilk_bank: capture while the bank was not armed");

  a_flags_with_fired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((timeout_r | stuck_r) & ~fired_r) == '0)
  else $error("gr_wilk_bank: timeout or stuck flag without a capture");

  a_one_fault :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (timeout_r & stuck_r) == '0)
  else $error("gr_wilk_bank: channel both stuck and timed out");

`endif

endmodule
