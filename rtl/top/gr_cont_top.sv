// Gustavia-ROC continuous build

module gr_cont_top
  import gr_pkg::*;
#(
    parameter int CHANNELS = CONT_CHANNELS,
    parameter int COLUMNS  = CONT_COLUMNS
) (
    input  logic                                i_clk_bx,
    input  logic                                i_clk_core,
    input  logic                                i_rst_n,
    input  logic          [                7:0] i_chip_id,
    input  logic                                i_scl,
    input  logic                                i_sda,
    output logic                                o_sda_oe,
    input  logic          [                7:0] i_fcmd,
    input  logic          [       CHANNELS-1:0] i_disc,
    input  logic          [       CHANNELS-1:0] i_gain,
    input  logic                                i_ext_trig,
    input  logic                                i_trig_valid,
    input  logic                                i_noise_veto,
    output logic                                o_col_sel_en,
    output logic          [$clog2(COLUMNS)-1:0] o_col_sel,
    output logic          [        COLUMNS-1:0] o_col_erase,
    output logic                                o_chip_sat,
    output logic                                o_cal_pulse,
    output logic                                o_pwr_analog,
    output logic                                o_pwr_adc,
    output logic                                o_pwr_link,
    output logic                                o_rd_col_en,
    output logic          [$clog2(COLUMNS)-1:0] o_rd_col,
    output logic                                o_rd_time,
    output logic                                o_ramp_reset,
    output logic                                o_ramp_start,
    output res_t                                o_ramp_range,
    output logic                                o_rd_dual,
    input  logic          [       CHANNELS-1:0] i_cmp,
    input  logic          [       CHANNELS-1:0] i_cmp_low,
    output logic          [         WORD_W-1:0] o_up_data,
    input  logic                                i_up_throttle,
    output logic          [         WORD_W-1:0] o_tp_data,
    input  fine_regmask_t                       i_fine_ready,
    output fine_sel_t                           o_fine_sel,
    output logic                                o_fine_clear,
    output fine_sel_t                           o_fine_clear_sel,
    input  fine_taps_t                          i_fine_taps,
    input  fine_count_t                         i_fine_coarse_rise,
    input  fine_count_t                         i_fine_coarse_fall,
    output fine_count_t                         o_fine_count_rise,
    output fine_count_t                         o_fine_count_fall,
    input  logic                                i_fine_lock,
    output logic                                o_busy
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
  logic [UPF_LEVEL_W-1:0] upf_level;
  logic [7:0] uplink_gap;

  // Train outputs of the core, tied off inside it in this build
  logic [15:0] unused_hold_limit;
  train_num_t unused_train_num;
  logic unused_map_valid;
  logic unused_map_lost;

  // Uplink counters
  logic cnt_frame;
  logic cnt_trunc;
  logic lost_valid;
  logic [15:0] lost_count;

  // Shared units
  gr_core #(
      .BUILD   (BUILD_CONT),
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
      .i_start_acq       (1'b0),
      .i_start_conv_n    (1'b1),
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
      .o_upf_level       (upf_level),
      .o_uplink_gap      (uplink_gap),
      .o_hold_limit      (unused_hold_limit),
      .o_train_num       (unused_train_num),
      .o_map_valid       (unused_map_valid),
      .o_map_lost        (unused_map_lost),
      .i_token           (1'b0),
      .i_token_wrong     (1'b0),
      .i_end_readout     (1'b0),
      .i_chain_dropping  (1'b0),
      .i_cnt_frame       (cnt_frame),
      .i_cnt_trunc       (cnt_trunc),
      .i_cnt_lost_valid  (lost_valid),
      .i_cnt_lost_count  (lost_count),
      .o_tp_data         (o_tp_data),
      .i_fine_ready      (i_fine_ready),
      .o_fine_sel        (o_fine_sel),
      .o_fine_clear      (o_fine_clear),
      .o_fine_clear_sel  (o_fine_clear_sel),
      .i_fine_taps       (i_fine_taps),
      .i_fine_coarse_rise(i_fine_coarse_rise),
      .i_fine_coarse_fall(i_fine_coarse_fall),
      .o_fine_count_rise (o_fine_count_rise),
      .o_fine_count_fall (o_fine_count_fall),
      .i_fine_lock       (i_fine_lock)
  );

  // Uplink
  gr_uplink u_uplink (
      .i_clk        (i_clk_bx),
      .i_rst_n      (bx_srst_n),
      .i_hard_rst_n (bx_rst_n),
      .i_u_valid    (upf_valid),
      .o_u_ready    (upf_ready),
      .i_u_data     (upf_data),
      .i_u_level    (upf_level),
      .i_throttle   (i_up_throttle),
      .i_gap        (uplink_gap),
      .i_hold       (up_hold),
      .i_cut        (up_cut),
      .i_sreset_done(sreset_done),
      .o_up_data    (o_up_data),
      .o_idle       (up_idle),
      .o_cnt_frame  (cnt_frame),
      .o_cnt_trunc  (cnt_trunc),
      .o_lost_valid (lost_valid),
      .o_lost_count (lost_count)
  );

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
`endif

endmodule
