// Gustavia-ROC train build

module gr_train_top
  import gr_pkg::*;
#(
    parameter int CHANNELS = TRAIN_CHANNELS,
    parameter int COLUMNS  = TRAIN_COLUMNS
) (
    input  logic                       i_clk_bx,
    input  logic                       i_clk_core,
    input  logic                       i_rst_n,
    input  logic [                7:0] i_chip_id,
    input  logic                       i_scl,
    input  logic                       i_sda,
    output logic                       o_sda_oe,
    input  logic [                7:0] i_fcmd,
    input  logic [       CHANNELS-1:0] i_disc,
    input  logic [       CHANNELS-1:0] i_gain,
    input  logic                       i_ext_trig,
    input  logic                       i_trig_valid,
    input  logic                       i_noise_veto,
    output logic                       o_col_sel_en,
    output logic [$clog2(COLUMNS)-1:0] o_col_sel,
    output logic [        COLUMNS-1:0] o_col_erase,
    output logic                       o_chip_sat,
    output logic                       o_cal_pulse,
    output logic                       o_pwr_analog,
    output logic                       o_pwr_adc,
    output logic                       o_pwr_link,
    output logic                       o_rd_col_en,
    output logic [$clog2(COLUMNS)-1:0] o_rd_col,
    output logic                       o_rd_time,
    output logic                       o_ramp_reset,
    output logic                       o_ramp_start,
    output res_t                       o_ramp_range,
    output logic                       o_rd_dual,
    input  logic [       CHANNELS-1:0] i_cmp,
    input  logic [       CHANNELS-1:0] i_cmp_low,
    input  logic                       i_start_acq,
    input  logic                       i_start_conv_n,
    input  logic                       i_start_readout,
    output logic                       o_end_readout,
    output logic                       o_dout,
    output logic                       o_dout_oe,
    output logic                       o_busy
);

  // Resets and soft-reset handshake
  logic bx_rst_n;
  logic bx_srst_n;
  logic up_hold;
  logic up_cut;
  logic sreset_done;
  logic up_idle;

  // Uplink FIFO read side
  logic upf_valid;
  logic upf_ready;
  upw_t upf_data;

  // Continuous outputs of the core, tied off inside it in this build
  logic [UPF_LEVEL_W-1:0] unused_upf_level;
  logic [7:0] unused_uplink_gap;
  word_t unused_tp_data;
  fine_sel_t unused_fine_sel;
  logic unused_fine_clear;
  fine_sel_t unused_fine_clear_sel;
  fine_count_t unused_fine_count_rise;
  fine_count_t unused_fine_count_fall;

  // Train handshake and chain
  logic [15:0] hold_limit;
  train_num_t train_num;
  logic map_valid;
  logic map_lost;
  logic token;
  logic token_wrong;
  logic end_readout;
  logic chain_dropping;
  logic cnt_trunc;
  logic cnt_lost_valid;
  logic [15:0] cnt_lost_count;

  // Shared units
  gr_core #(
      .BUILD   (BUILD_TRAIN),
      .CHANNELS(CHANNELS),
      .COLUMNS (COLUMNS)
  ) u_core (
      .i_clk_bx          (i_clk_bx),
      .i_clk_core        (i_clk_core),
      .i_rst_n           (i_rst_n),
      .i_chip_id         (i_chip_id),
      .i_scl             (i_scl),
      .i_sda             (i_sda),
      .o_sda_oe          (o_sda_oe),
      .i_fcmd            (i_fcmd),
      .i_start_acq       (i_start_acq),
      .i_start_conv_n    (i_start_conv_n),
      .i_disc            (i_disc),
      .i_gain            (i_gain),
      .i_ext_trig        (i_ext_trig),
      .i_trig_valid      (i_trig_valid),
      .i_noise_veto      (i_noise_veto),
      .o_col_sel_en      (o_col_sel_en),
      .o_col_sel         (o_col_sel),
      .o_col_erase       (o_col_erase),
      .o_chip_sat        (o_chip_sat),
      .o_cal_pulse       (o_cal_pulse),
      .o_pwr_analog      (o_pwr_analog),
      .o_pwr_adc         (o_pwr_adc),
      .o_pwr_link        (o_pwr_link),
      .o_rd_col_en       (o_rd_col_en),
      .o_rd_col          (o_rd_col),
      .o_rd_time         (o_rd_time),
      .o_ramp_reset      (o_ramp_reset),
      .o_ramp_start      (o_ramp_start),
      .o_ramp_range      (o_ramp_range),
      .o_rd_dual         (o_rd_dual),
      .i_cmp             (i_cmp),
      .i_cmp_low         (i_cmp_low),
      .o_busy            (o_busy),
      .o_bx_rst_n        (bx_rst_n),
      .o_bx_srst_n       (bx_srst_n),
      .o_up_hold         (up_hold),
      .o_up_cut          (up_cut),
      .o_sreset_done     (sreset_done),
      .i_up_idle         (up_idle),
      .o_upf_valid       (upf_valid),
      .i_upf_ready       (upf_ready),
      .o_upf_data        (upf_data),
      .o_upf_level       (unused_upf_level),
      .o_uplink_gap      (unused_uplink_gap),
      .o_hold_limit      (hold_limit),
      .o_train_num       (train_num),
      .o_map_valid       (map_valid),
      .o_map_lost        (map_lost),
      .i_token           (token),
      .i_token_wrong     (token_wrong),
      .i_end_readout     (end_readout),
      .i_chain_dropping  (chain_dropping),
      .i_cnt_frame       (end_readout),
      .i_cnt_trunc       (cnt_trunc),
      .i_cnt_lost_valid  (cnt_lost_valid),
      .i_cnt_lost_count  (cnt_lost_count),
      .o_tp_data         (unused_tp_data),
      .i_fine_ready      ('0),
      .o_fine_sel        (unused_fine_sel),
      .o_fine_clear      (unused_fine_clear),
      .o_fine_clear_sel  (unused_fine_clear_sel),
      .i_fine_taps       ('0),
      .i_fine_coarse_rise('0),
      .i_fine_coarse_fall('0),
      .o_fine_count_rise (unused_fine_count_rise),
      .o_fine_count_fall (unused_fine_count_fall),
      .i_fine_lock       (1'b0)
  );

  // Chain readout
  gr_dchain u_dchain (
      .i_clk           (i_clk_bx),
      .i_rst_n         (bx_srst_n),
      .i_hard_rst_n    (bx_rst_n),
      .i_chip_id       (i_chip_id),
      .i_start_readout (i_start_readout),
      .i_map_valid     (map_valid),
      .i_map_lost      (map_lost),
      .i_train_num     (train_num),
      .i_hold_limit    (hold_limit),
      .i_hold          (up_hold),
      .i_cut           (up_cut),
      .i_sreset_done   (sreset_done),
      .i_u_valid       (upf_valid),
      .o_u_ready       (upf_ready),
      .i_u_data        (upf_data),
      .o_dout          (o_dout),
      .o_dout_oe       (o_dout_oe),
      .o_end_readout   (end_readout),
      .o_token         (token),
      .o_token_wrong   (token_wrong),
      .o_idle          (up_idle),
      .o_dropping      (chain_dropping),
      .o_cnt_trunc     (cnt_trunc),
      .o_cnt_lost_valid(cnt_lost_valid),
      .o_cnt_lost_count(cnt_lost_count)
  );

  assign o_end_readout = end_readout;

`ifndef SYNTHESIS
  // Top-level invariants
  property p_busy_known;
    @(posedge i_clk_bx) disable iff (!bx_rst_n) !$isunknown(
        o_busy
    );
  endproperty
  a_busy_known :
  assert property (p_busy_known);

  // The dual pin moves only with the rise of the ramp reset. The check waits
  // for a known reset, because the pin is unknown until the first core edge.
  a_rd_dual_at_ramp_reset :
  assert property (@(posedge i_clk_core) disable iff (bx_rst_n !== 1'b1) $changed(
      o_rd_dual
  ) |-> $rose(
      o_ramp_reset
  ));

  // The drop of a cut map ends within 24 bunch clocks of the release, which
  // raises it, unless a soft-reset handshake starts first
  a_drop_bounded :
  assert property (@(posedge i_clk_bx) disable iff (!bx_rst_n) $rose(
      chain_dropping
  ) |-> ##[0:24] (!chain_dropping || up_hold))
  else $error("gr_train_top: cut map still dropped 24 bunch clocks after the release");
`endif

endmodule
