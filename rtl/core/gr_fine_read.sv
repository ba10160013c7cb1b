// Interpolator readout and tap decode

module gr_fine_read
  import gr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Interpolator
    input  fine_regmask_t i_fine_ready,
    input  fine_taps_t    i_fine_taps,
    input  fine_count_t   i_fine_coarse_rise,
    input  fine_count_t   i_fine_coarse_fall,
    input  logic          i_fine_lock,
    output fine_sel_t     o_fine_sel,
    output logic          o_fine_clear,
    output fine_sel_t     o_fine_clear_sel,
    output fine_count_t   o_fine_count_rise,
    output fine_count_t   o_fine_count_fall,

    // Cycle number
    output fine_cycle_t o_now,

    // Decoded reads and markers
    input  logic       i_hq_room,
    output logic       o_rd_valid,
    output fine_read_t o_rd,

    // Pending registers and selects, for completion
    output logic [CONT_CHANNELS-1:0] o_pending,
    output logic                     o_sel_valid,
    output ch_t                      o_sel,

    // Marker requests
    input  logic i_marker_req,
    input  ts_t  i_marker_ts,
    output logic o_marker_ack,

    // Lock and count pulses
    output logic o_locked,
    output logic o_cnt_bad_taps,
    output logic o_cnt_lock_loss
);

  assign o_fine_sel = '0;
  assign o_fine_clear = 1'b0;
  assign o_fine_clear_sel = '0;
  assign o_fine_count_rise = '0;
  assign o_fine_count_fall = '0;
  assign o_now = '0;
  assign o_rd_valid = 1'b0;
  assign o_rd = '0;
  assign o_pending = '0;
  assign o_sel_valid = 1'b0;
  assign o_sel = '0;
  assign o_marker_ack = i_marker_req && i_hq_room;
  assign o_locked = 1'b0;
  assign o_cnt_bad_taps = 1'b0;
  assign o_cnt_lock_loss = 1'b0;

endmodule
