// Fine time stamp completion

module gr_fine_done
  import gr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Core copy of the bunch count and reference pairings
    input ts_t  i_core_ts,
    input logic i_ref_valid,
    input ts_t  i_ref_ts,

    // Pending registers and selects
    input logic [CONT_CHANNELS-1:0] i_pending,
    input logic                     i_sel_valid,
    input ch_t                      i_sel,

    // Marker requests
    output logic o_marker_req,
    output ts_t  o_marker_ts,
    input  logic i_marker_ack,

    // Markers back from the write queue
    input logic i_marker_valid,
    input ts_t  i_marker_ts,

    // Completed bunches
    output logic o_done_valid,
    output ts_t  o_done_ts
);

  assign o_marker_req = 1'b0;
  assign o_marker_ts = '0;
  assign o_done_valid = 1'b0;
  assign o_done_ts = '0;

endmodule
