// Discriminator capture, masks and rate limit

module gr_trig
  import gr_pkg::*;
#(
    parameter int CHANNELS = CONT_CHANNELS
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  chmask_t          i_disc,
    input  chmask_t          i_gain,
    input  logic             i_ext_trig,
    input  logic             i_trig_valid,
    input  chmask_t          i_ch_mask,
    input  logic             i_ext_en,
    input  logic             i_valid_en,
    input  logic             i_automask_en,
    input  logic    [  15:0] i_rate_window,
    input  logic    [  15:0] i_rate_limit,
    input  chmask_t          i_automask_clear,
    input  logic             i_running,
    output chmask_t          o_hit,
    output chmask_t          o_gain,
    output logic             o_hit_any,
    output chmask_t          o_automask,
    output logic    [CH_W:0] o_cnt_automask_n
);

  localparam int RATE_W = 16;
  localparam int EXT = CHANNELS;
  localparam int VALID = CHANNELS;

  typedef logic [CHANNELS-1:0] channels_t;
  typedef logic [RATE_W-1:0] rate_t;
  typedef logic [CH_W:0] channel_count_t;

  // Capture paths, each with one extra bit above the channels
  logic [CHANNELS:0] caught_d;
  logic [CHANNELS:0] caught_q;
  logic [CHANNELS:0] level_d;
  logic [CHANNELS:0] level_q;

  // Hits
  channels_t previous_r;
  channels_t disc_edge;
  logic validated;
  channels_t candidate;
  channels_t hit;

  // Rate counters
  logic running_r;
  logic window_restart;
  rate_t window_length;
  rate_t window_position_r;
  rate_t window_position;
  rate_t window_position_nxt;
  logic window_last;
  rate_t rate_count_base[CHANNELS];
  rate_t rate_count_r[CHANNELS];
  rate_t rate_count_sum[CHANNELS];
  rate_t rate_count_nxt[CHANNELS];
  channels_t over_limit;

  // Automatic masks
  channels_t automask_r;
  channels_t automask_kept;
  channels_t automask_set;
  channels_t automask_new;
  channels_t automask_nxt;
  channel_count_t new_count;
  channel_count_t new_count_r;

  // Catch the discriminators and the external trigger
  assign caught_d = {i_ext_trig, i_disc[CHANNELS-1:0]};

  gr_sync_rf #(
      .WIDTH(CHANNELS + 1),
      .CATCH(1'b1)
  ) u_sync_caught (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (caught_d),
      .o_q    (caught_q)
  );

  // Sample the gains and the validation level
  assign level_d = {i_trig_valid, i_gain[CHANNELS-1:0]};

  gr_sync_rf #(
      .WIDTH(CHANNELS + 1),
      .CATCH(1'b0)
  ) u_sync_level (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (level_d),
      .o_q    (level_q)
  );

  // Keep the sample of the previous bunch. The samples come from falling-edge
  // flops, so every path from them to a register here has half a bunch period.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      previous_r <= '0;
    end else begin
      previous_r <= caught_q[CHANNELS-1:0];
    end
  end

  // Detect the first bunch of each discriminator pulse
  assign disc_edge = caught_q[CHANNELS-1:0] & ~previous_r;

  // Apply the external trigger in every bunch it covers, then the masks and the validation
  assign candidate = disc_edge | {CHANNELS{i_ext_en && caught_q[EXT]}};
  assign validated = !i_valid_en || level_q[VALID];
  assign hit = validated ? candidate & ~i_ch_mask[CHANNELS-1:0] & ~automask_r : '0;

  // Step through the rate window, starting a new one with the first bunch of a run
  assign window_restart = i_running && !running_r;
  assign window_length = (i_rate_window == '0) ? rate_t'(1) : i_rate_window;
  assign window_position = window_restart ? '0 : window_position_r;
  assign window_last = ({1'b0, window_position} + 1'b1) >= {1'b0, window_length};
  assign window_position_nxt = window_last ? '0 : window_position + 1'b1;

  // Count each channel's discriminator hits before any mask
  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_rate
    assign rate_count_base[channel] = window_restart ? '0 : rate_count_r[channel];
    assign rate_count_sum[channel] = rate_count_base[channel] + rate_t'(disc_edge[channel]);
    assign over_limit[channel] = disc_edge[channel] && (rate_count_sum[channel] > i_rate_limit);
    assign rate_count_nxt[channel] = window_last ? '0 : rate_count_sum[channel];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rate_count_r[channel] <= '0;
      end else begin
        rate_count_r[channel] <= rate_count_nxt[channel];
      end
    end
  end

  // Mask channels above the limit until cleared
  assign automask_set  = i_automask_en ? over_limit : '0;
  assign automask_kept = automask_r & ~i_automask_clear[CHANNELS-1:0];
  assign automask_new  = automask_set & ~automask_kept;
  assign automask_nxt  = automask_kept | automask_set;

  // Count the newly masked channels
  always_comb begin
    new_count = '0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      new_count = new_count + channel_count_t'(automask_new[channel]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r         <= 1'b0;
      window_position_r <= '0;
      automask_r        <= '0;
      new_count_r       <= '0;
    end else begin
      running_r         <= i_running;
      window_position_r <= window_position_nxt;
      automask_r        <= automask_nxt;
      new_count_r       <= new_count;
    end
  end

  assign o_hit            = CH_MAX'(hit);
  assign o_gain           = CH_MAX'(level_q[CHANNELS-1:0]);
  assign o_hit_any        = |hit;
  assign o_automask       = CH_MAX'(automask_r);
  assign o_cnt_automask_n = new_count_r;

  // Ignore the channels above this build
  if (CHANNELS < CH_MAX) begin : g_unused
    logic unused_channels;
    assign unused_channels = ^{
      i_disc[CH_MAX-1:CHANNELS],
      i_gain[CH_MAX-1:CHANNELS],
      i_ch_mask[CH_MAX-1:CHANNELS],
      i_automask_clear[CH_MAX-1:CHANNELS]
    };
  end

`ifndef SYNTHESIS

  initial begin
    if (CHANNELS < 1 || CHANNELS > CH_MAX) $fatal(1, "gr_trig: CHANNELS out of range");
  end

  // Previous cycle, for the checks below
  logic checked_r;
  channels_t automask_last_r;
  channels_t clear_last_r;
  rate_t window_last_r;
  channels_t fresh_mask;
  channel_count_t fresh_count;

  always_ff @(posedge i_clk) begin
    checked_r       <= i_rst_n;
    automask_last_r <= automask_r;
    clear_last_r    <= i_automask_clear[CHANNELS-1:0];
    window_last_r   <= i_rate_window;
  end

  assign fresh_mask  = automask_r & ~(automask_last_r & ~clear_last_r);
  assign fresh_count = channel_count_t'($countones(fresh_mask));

  a_hit_unmasked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_hit & (i_ch_mask | o_automask)) == '0);

  a_hit_any :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hit_any == (o_hit != '0));

  a_channels_above_build :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((o_hit | o_gain | o_automask) & ~CH_MAX'({CHANNELS{1'b1}})) == '0);

  a_automask_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checked_r |-> (automask_last_r & ~clear_last_r & ~automask_r) == '0);

  a_automask_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checked_r |-> o_cnt_automask_n == fresh_count);

  a_window_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checked_r && i_rate_window == window_last_r |-> window_position_r < window_length);

  // Hits on one channel are at least two bunches apart, so no count reaches the top bit
  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_rate_check
    a_rate_count_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        rate_count_r[channel] <= rate_t'(1 << (RATE_W - 1)));
  end

`endif

endmodule
