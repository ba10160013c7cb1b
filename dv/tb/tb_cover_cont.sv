// Continuous build cover points

module tb_cover_cont
  import gr_pkg::*;
(
    input logic            i_clk_bx,
    input logic            i_clk_core,
    input logic            i_bx_rst_n,
    input logic            i_core_rst_n,
    input logic            i_noise_veto,
    input logic            i_hit_any,
    input fcmd_dec_t       i_dec,
    input logic            i_running,
    input logic            i_quiesce,
    input bcid_t           i_bcid,
    input logic      [7:0] i_latency,
    input logic      [1:0] i_window,
    input logic            i_cfg_load,
    input core_cfg_t       i_core_cfg,
    input logic      [4:0] i_aq_level,
    input colmask_t        i_core_cols,
    input logic            i_c_valid,
    input logic            i_c_ready,
    input core_ent_t       i_c_data,
    input logic            i_tp_rst_n,
    input word_t           i_tp_data,
    input logic            i_ramp_start,
    input logic            i_rd_dual,
    input chmask_t         i_cmp,
    input chmask_t         i_cmp_low
);

  localparam int AGE_MAX = 1 << 16;
  localparam int EXPONENTS = TP_SUM_W - TP_MANT_W + 1;

  int veto_new_hit;
  int window_bcid_wrap;
  int window_resync;
  int resolution_in_flight;
  int cmp_never_fires;
  int tp_tot_saturated;
  int tp_exponent[EXPONENTS];
  int gain_columns[4];
  int gain_below_switch[RES_MAX+1];
  int gain_at_switch[RES_MAX+1];
  int gain_high_timeout_low;
  int gain_both_timeout;
  int gain_stuck_high;
  int gain_stuck_low;
  int gain_mode_in_flight;

  logic veto_fall;
  bcid_t bcid_last;
  int wrap_age;
  int wrap_age_r;
  int resync_age;
  int resync_age_r;
  int span;
  logic accept_taken;
  logic res_known;
  res_t res_in_force;
  gain_mode_e mode_in_force;
  core_cfg_t core_cfg_drained;
  logic ramp_start_r;
  logic [CONT_CHANNELS-1:0] tot_clipped;

  initial begin
    veto_new_hit = 0;
    window_bcid_wrap = 0;
    window_resync = 0;
    resolution_in_flight = 0;
    cmp_never_fires = 0;
    tp_tot_saturated = 0;
    foreach (tp_exponent[exponent]) tp_exponent[exponent] = 0;
    foreach (gain_columns[mode]) gain_columns[mode] = 0;
    foreach (gain_below_switch[resolution]) gain_below_switch[resolution] = 0;
    foreach (gain_at_switch[resolution]) gain_at_switch[resolution] = 0;
    gain_high_timeout_low = 0;
    gain_both_timeout = 0;
    gain_stuck_high = 0;
    gain_stuck_low = 0;
    gain_mode_in_flight = 0;
    core_cfg_drained = CORE_CFG_RESET;
  end

  // Sample the veto where the column manager does
  always @(negedge i_clk_bx) veto_fall <= i_noise_veto;

  // Age the last BCID wrap and the last RESYNC in bunches, 0 in their own bunch
  assign wrap_age = (bcid_last == '1 && i_bcid == '0) ? 0 : wrap_age_r + 1;
  assign resync_age = i_dec.resync ? 0 : resync_age_r + 1;

  // Take the bunches from the first of the window to the accept
  assign span = ((i_latency == 8'd0) ? 1 : int'(i_latency)) + int'(i_window);
  assign accept_taken = i_dec.accept && i_running && !i_quiesce;

  always @(posedge i_clk_bx) begin
    bcid_last <= i_bcid;
    if (!i_bx_rst_n) begin
      wrap_age_r   <= AGE_MAX;
      resync_age_r <= AGE_MAX;
      res_known    <= 1'b0;
    end else begin
      wrap_age_r   <= (wrap_age < AGE_MAX) ? wrap_age : AGE_MAX;
      resync_age_r <= (resync_age < AGE_MAX) ? resync_age : AGE_MAX;

      // Count a vetoed bunch that holds a valid hit
      if (i_running && i_hit_any && veto_fall) veto_new_hit <= veto_new_hit + 1;

      // Count an accept whose window starts before a wrap or a RESYNC
      if (accept_taken && wrap_age < span) window_bcid_wrap <= window_bcid_wrap + 1;
      if (accept_taken && resync_age > 0 && resync_age < span) window_resync <= window_resync + 1;

      // Count a new resolution or gain mode loaded behind queued or converting events
      if (i_cfg_load || !res_known) begin
        if (res_known && i_core_cfg.res_code != res_in_force && (i_aq_level != '0 || i_core_cols != '0))
          resolution_in_flight <= resolution_in_flight + 1;
        if (res_known && i_core_cfg.gain_mode != mode_in_force && (i_aq_level != '0 || i_core_cols != '0))
          gain_mode_in_flight <= gain_mode_in_flight + 1;
        res_in_force <= i_core_cfg.res_code;
        mode_in_force <= i_core_cfg.gain_mode;
        res_known <= 1'b1;
      end
    end
  end

  // Count the columns that end with a comparator timeout
  always @(posedge i_clk_core) begin
    if (i_core_rst_n && i_c_valid && i_c_ready && i_c_data.tag == CORE_COL_END
        && i_c_data.payload[COL_END_TIMEOUT])
      cmp_never_fires <= cmp_never_fires + 1;
  end

  // Follow the settings of the drained columns, count each mode's columns and the picks of AUTO
  always @(posedge i_clk_core) begin
    ent_config_t config_entry;
    core_channel_t channel;
    int resolution;
    int lsb;
    code_t high;
    code_t full;
    if (i_core_rst_n && i_c_valid && i_c_ready) begin
      case (i_c_data.tag)
        CORE_CONFIG: begin
          config_entry = ent_config_t'(i_c_data.payload);
          core_cfg_drained <= config_entry.cfg;
        end
        CORE_COL_END: gain_columns[core_cfg_drained.gain_mode]++;
        CORE_CHANNEL: begin
          channel = core_channel_t'(i_c_data.payload[$bits(core_channel_t)-1:0]);
          resolution = int'(core_cfg_drained.res_code) + RES_MIN;
          lsb = 1 << (RES_MAX - resolution);
          full = code_t'(((1 << resolution) - 1) * lsb);
          high = channel.gain == GAIN_HIGH ? channel.charge : channel.other_code;
          if (core_cfg_drained.gain_mode == GAIN_MODE_AUTO && resolution <= RES_MAX) begin
            if (channel.gain == GAIN_HIGH && int'(high) < int'(core_cfg_drained.gain_switch)
                && int'(high) + lsb >= int'(core_cfg_drained.gain_switch))
              gain_below_switch[resolution]++;
            if (channel.gain == GAIN_LOW && high != full && int'(high) >= int'(core_cfg_drained.gain_switch)
                && int'(high) < int'(core_cfg_drained.gain_switch) + lsb)
              gain_at_switch[resolution]++;
            if (channel.gain == GAIN_LOW && high == full && !channel.timeout) gain_high_timeout_low++;
            if (channel.gain == GAIN_LOW && high == full && channel.timeout) gain_both_timeout++;
          end
        end
        default: ;
      endcase
    end
  end

  // Count the comparators of each gain already high when a dual ramp starts
  always @(posedge i_clk_core) begin
    ramp_start_r <= i_ramp_start;
    if (i_core_rst_n && i_ramp_start && !ramp_start_r && i_rd_dual) begin
      gain_stuck_high <= gain_stuck_high + $countones(i_cmp);
      gain_stuck_low <= gain_stuck_low + $countones(i_cmp_low);
    end
  end

  // Note each pulse still high after the sample that closed it at TOT 255. The
  // channels are gathered into vectors, so that one block per core cycle
  // samples them all.
  logic [CONT_CHANNELS-1:0] tot_close;
  logic [CONT_CHANNELS-1:0] tot_disc;
  logic [CONT_CHANNELS-1:0] tot_full_r;

  for (genvar channel = 0; channel < CONT_CHANNELS; channel++) begin : g_channel
    assign tot_close[channel] = u_core.g_tp.u_tp.g_channel[channel].u_chan.close;
    assign tot_disc[channel]  = u_core.g_tp.u_tp.g_channel[channel].u_chan.i_disc;
  end

  always @(posedge i_clk_core) tot_full_r <= tot_close & tot_disc;

  assign tot_clipped = tot_full_r & tot_disc;

  always @(posedge i_clk_core) begin
    if (i_core_rst_n) tp_tot_saturated <= tp_tot_saturated + $countones(tot_clipped);
  end

  // Count the exponents of the sums other than 0 that leave on the link
  always @(posedge i_clk_bx) begin
    tp_word_t word;
    int exponent;
    word = tp_word_t'(i_tp_data);
    if (i_tp_rst_n && i_tp_data != TP_IDLE_WORD) begin
      foreach (word.code[cell_index]) begin
        exponent = int'(word.code[cell_index] >> TP_MANT_W);
        if (word.code[cell_index] != '0 && exponent < EXPONENTS) tp_exponent[exponent]++;
      end
    end
  end

  final begin
    $display("  cover veto_new_hit: %0d", veto_new_hit);
    $display("  cover window_bcid_wrap: %0d", window_bcid_wrap);
    $display("  cover window_resync: %0d", window_resync);
    $display("  cover resolution_in_flight: %0d", resolution_in_flight);
    $display("  cover cmp_never_fires: %0d", cmp_never_fires);
    $display("  cover tp_tot_saturated: %0d", tp_tot_saturated);
    foreach (tp_exponent[exponent]) $display("  cover tp_exponent_%0d: %0d", exponent, tp_exponent[exponent]);
    $display("  cover gain_external_columns: %0d", gain_columns[GAIN_MODE_EXTERNAL]);
    $display("  cover gain_auto_columns: %0d", gain_columns[GAIN_MODE_AUTO]);
    $display("  cover gain_high_columns: %0d", gain_columns[GAIN_MODE_HIGH]);
    $display("  cover gain_low_columns: %0d", gain_columns[GAIN_MODE_LOW]);
    for (int resolution = RES_MIN; resolution <= RES_MAX; resolution++) begin
      $display("  cover gain_below_switch_%0d: %0d", resolution, gain_below_switch[resolution]);
      $display("  cover gain_at_switch_%0d: %0d", resolution, gain_at_switch[resolution]);
    end
    $display("  cover gain_high_timeout_low: %0d", gain_high_timeout_low);
    $display("  cover gain_both_timeout: %0d", gain_both_timeout);
    $display("  cover gain_stuck_high: %0d", gain_stuck_high);
    $display("  cover gain_stuck_low: %0d", gain_stuck_low);
    $display("  cover gain_mode_in_flight: %0d", gain_mode_in_flight);
  end

endmodule

bind gr_cont_top tb_cover_cont u_cover (
    .i_clk_bx    (i_clk_bx),
    .i_clk_core  (i_clk_core),
    .i_bx_rst_n  (u_core.u_colmgr.i_rst_n),
    .i_core_rst_n(u_core.u_wilk.i_rst_n),
    .i_noise_veto(i_noise_veto),
    .i_hit_any   (u_core.u_colmgr.i_hit_any),
    .i_dec       (u_core.u_l1m.i_dec),
    .i_running   (u_core.u_l1m.i_running),
    .i_quiesce   (u_core.u_l1m.i_quiesce),
    .i_bcid      (u_core.u_l1m.i_bcid),
    .i_latency   (u_core.u_l1m.i_latency),
    .i_window    (u_core.u_l1m.i_window),
    .i_cfg_load  (u_core.u_l1m.i_cfg_load),
    .i_core_cfg  (u_core.u_l1m.i_core_cfg),
    .i_aq_level  (u_core.u_l1m.o_aq_level),
    .i_core_cols (u_core.u_colmgr.core_r),
    .i_c_valid   (u_core.u_wilk.o_c_valid),
    .i_c_ready   (u_core.u_wilk.i_c_ready),
    .i_c_data    (u_core.u_wilk.o_c_data),
    .i_tp_rst_n  (u_core.g_tp.u_tplink.i_rst_n),
    .i_tp_data   (o_tp_data),
    .i_ramp_start(o_ramp_start),
    .i_rd_dual   (o_rd_dual),
    .i_cmp       (i_cmp),
    .i_cmp_low   (i_cmp_low)
);
