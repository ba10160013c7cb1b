// Train build cover points

module tb_cover_train
  import gr_pkg::*;
(
    input logic                           i_clk_bx,
    input logic                           i_clk_core,
    input logic                           i_bx_rst_n,
    input logic                           i_core_rst_n,
    input logic                           i_noise_veto,
    input logic                           i_hit_any,
    input logic                           i_running,
    input logic                           i_col_sat,
    input logic                           i_ramp_start,
    input res_t                           i_ramp_range,
    input logic                           i_rd_time,
    input logic                           i_rd_dual,
    input logic      [TRAIN_CHANNELS-1:0] i_cmp_low,
    input logic                           i_cfg_load,
    input core_cfg_t                      i_core_cfg,
    input logic                           i_c_valid,
    input logic                           i_c_ready,
    input core_ent_t                      i_c_data
);

  localparam int SWITCH_RESOLUTIONS[2] = '{10, 12};

  int veto_new_hit;
  int saturation_mid_train;
  int resolution_next_train;
  int cmp_never_fires;
  int gain_mode_columns[4];
  int gain_high_timeout_low;
  int gain_saturation_auto;
  int gain_mode_next_train;
  int gain_below_switch[RES_MAX+1];
  int gain_at_switch[RES_MAX+1];
  int gain_both_timeout;
  int gain_stuck_low;

  logic veto_fall;
  logic col_sat_last;
  logic ramp_start_last;
  logic range_known;
  res_t range_last;
  logic mode_known;
  gain_mode_e mode_last;
  gain_mode_e train_mode = GAIN_MODE_EXTERNAL;
  core_channel_t channel;
  core_cfg_t core_cfg_drained = CORE_CFG_RESET;

  initial begin
    veto_new_hit = 0;
    saturation_mid_train = 0;
    resolution_next_train = 0;
    cmp_never_fires = 0;
    gain_mode_columns = '{default: 0};
    gain_high_timeout_low = 0;
    gain_saturation_auto = 0;
    gain_mode_next_train = 0;
    gain_below_switch = '{default: 0};
    gain_at_switch = '{default: 0};
    gain_both_timeout = 0;
    gain_stuck_low = 0;
  end

  // Take the gain mode of each train at its phase boundary
  always @(posedge i_clk_bx) if (i_cfg_load) train_mode <= i_core_cfg.gain_mode;

  // Drained channel entry in the low payload bits
  assign channel = core_channel_t'(i_c_data.payload[$bits(core_channel_t)-1:0]);

  // Sample the veto where the column manager does
  always @(negedge i_clk_bx) veto_fall <= i_noise_veto;

  always @(posedge i_clk_bx) begin
    col_sat_last <= i_col_sat;
    if (i_bx_rst_n) begin
      // Count a vetoed bunch that holds a valid hit
      if (i_running && i_hit_any && veto_fall) veto_new_hit <= veto_new_hit + 1;

      // Count the columns running short while the train still acquires
      if (i_running && i_col_sat && !col_sat_last) begin
        saturation_mid_train <= saturation_mid_train + 1;
        if (train_mode == GAIN_MODE_AUTO) gain_saturation_auto <= gain_saturation_auto + 1;
      end
    end
  end

  // Count a ramp whose range differs from the one before it, the charge runs
  // of each gain mode and a charge run in another mode than the one before it
  always @(posedge i_clk_core) begin
    ramp_start_last <= i_ramp_start;
    if (!i_core_rst_n) begin
      range_known <= 1'b0;
      mode_known  <= 1'b0;
    end else begin
      if (i_ramp_start && !ramp_start_last) begin
        if (range_known && i_ramp_range != range_last)
          resolution_next_train <= resolution_next_train + 1;
        range_known <= 1'b1;
        range_last  <= i_ramp_range;
        if (!i_rd_time) begin
          gain_mode_columns[train_mode] <= gain_mode_columns[train_mode] + 1;
          if (mode_known && train_mode != mode_last)
            gain_mode_next_train <= gain_mode_next_train + 1;
          mode_known <= 1'b1;
          mode_last  <= train_mode;
        end

        // Count the low-gain comparators already high when a dual ramp starts
        if (i_rd_dual) gain_stuck_low <= gain_stuck_low + $countones(i_cmp_low);
      end

      // Count the columns that end with a comparator timeout
      if (i_c_valid && i_c_ready && i_c_data.tag == CORE_COL_END && i_c_data.payload[COL_END_TIMEOUT])
        cmp_never_fires <= cmp_never_fires + 1;

      // Count the channels that AUTO picked low after a high-gain timeout
      if (i_c_valid && i_c_ready && i_c_data.tag == CORE_CHANNEL && train_mode == GAIN_MODE_AUTO
          && channel.gain == GAIN_LOW && channel.other_code == full_scale(i_ramp_range))
        gain_high_timeout_low <= gain_high_timeout_low + 1;
    end
  end

  // Count the AUTO picks next to SWITCH and the channels whose gains both timed out, by the
  // settings of the CONFIG entry ahead of them
  always @(posedge i_clk_core) begin
    ent_config_t config_entry;
    int resolution;
    int lsb;
    code_t high;
    code_t full;
    if (i_core_rst_n && i_c_valid && i_c_ready && i_c_data.tag == CORE_CONFIG) begin
      config_entry = ent_config_t'(i_c_data.payload);
      core_cfg_drained <= config_entry.cfg;
    end
    if (i_core_rst_n && i_c_valid && i_c_ready && i_c_data.tag == CORE_CHANNEL
        && core_cfg_drained.gain_mode == GAIN_MODE_AUTO) begin
      resolution = int'(core_cfg_drained.res_code) + RES_MIN;
      lsb = 1 << (RES_MAX - resolution);
      high = channel.gain == GAIN_HIGH ? channel.charge : channel.other_code;
      full = full_scale(core_cfg_drained.res_code);
      if (channel.gain == GAIN_HIGH && int'(high) + lsb >= int'(core_cfg_drained.gain_switch))
        gain_below_switch[resolution]++;
      if (channel.gain == GAIN_LOW && high != full
          && int'(high) < int'(core_cfg_drained.gain_switch) + lsb)
        gain_at_switch[resolution]++;
      if (channel.gain == GAIN_LOW && high == full && channel.timeout) gain_both_timeout++;
    end
  end

  // Code of a comparator that timed out, at 12-bit weight
  function automatic code_t full_scale(res_t range_code);
    int resolution = int'(range_code) + RES_MIN;
    return code_t'(((1 << resolution) - 1) << (RES_MAX - resolution));
  endfunction

  final begin
    $display("  cover veto_new_hit: %0d", veto_new_hit);
    $display("  cover saturation_mid_train: %0d", saturation_mid_train);
    $display("  cover resolution_next_train: %0d", resolution_next_train);
    $display("  cover cmp_never_fires: %0d", cmp_never_fires);
    $display("  cover gain_external_columns: %0d", gain_mode_columns[GAIN_MODE_EXTERNAL]);
    $display("  cover gain_auto_columns: %0d", gain_mode_columns[GAIN_MODE_AUTO]);
    $display("  cover gain_high_columns: %0d", gain_mode_columns[GAIN_MODE_HIGH]);
    $display("  cover gain_low_columns: %0d", gain_mode_columns[GAIN_MODE_LOW]);
    $display("  cover gain_high_timeout_low: %0d", gain_high_timeout_low);
    $display("  cover gain_saturation_auto: %0d", gain_saturation_auto);
    $display("  cover gain_mode_next_train: %0d", gain_mode_next_train);

    // Print the resolutions that the train runs convert in AUTO, 10 and 12 bits
    foreach (SWITCH_RESOLUTIONS[index]) begin
      $display("  cover gain_below_switch_%0d: %0d", SWITCH_RESOLUTIONS[index],
               gain_below_switch[SWITCH_RESOLUTIONS[index]]);
      $display("  cover gain_at_switch_%0d: %0d", SWITCH_RESOLUTIONS[index],
               gain_at_switch[SWITCH_RESOLUTIONS[index]]);
    end
    $display("  cover gain_both_timeout: %0d", gain_both_timeout);
    $display("  cover gain_stuck_low: %0d", gain_stuck_low);
  end

endmodule

bind gr_train_top tb_cover_train u_cover (
    .i_clk_bx    (i_clk_bx),
    .i_clk_core  (i_clk_core),
    .i_bx_rst_n  (u_core.u_colmgr.i_rst_n),
    .i_core_rst_n(u_core.u_wilk.i_rst_n),
    .i_noise_veto(i_noise_veto),
    .i_hit_any   (u_core.u_colmgr.i_hit_any),
    .i_running   (u_core.u_colmgr.i_running),
    .i_col_sat   (u_core.u_colmgr.o_chip_sat),
    .i_ramp_start(o_ramp_start),
    .i_ramp_range(o_ramp_range),
    .i_rd_time   (o_rd_time),
    .i_rd_dual   (o_rd_dual),
    .i_cmp_low   (i_cmp_low),
    .i_cfg_load  (u_core.u_l1m.i_cfg_load),
    .i_core_cfg  (u_core.u_l1m.i_core_cfg),
    .i_c_valid   (u_core.u_wilk.o_c_valid),
    .i_c_ready   (u_core.u_wilk.i_c_ready),
    .i_c_data    (u_core.u_wilk.o_c_data)
);
