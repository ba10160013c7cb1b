// Fine time stamp placement and write queue

module gr_fine_place
  import gr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Head of the hit queue with its candidates
    input  logic       i_h_valid,
    input  fine_hit_t  i_h,
    input  fine_cand_t i_cand,
    output logic       o_h_ready,

    // Stamp writes to the store
    output logic     o_wr_valid,
    output fine_wr_t o_wr,
    input  logic     i_wr_ready,

    // Markers leaving the write queue
    output logic o_marker_valid,
    output ts_t  o_marker_ts,

    // Hits without a bunch
    output logic o_cnt_no_bunch
);

  assign o_h_ready = 1'b1;
  assign o_wr_valid = 1'b0;
  assign o_wr = '0;
  assign o_marker_valid = 1'b0;
  assign o_marker_ts = '0;
  assign o_cnt_no_bunch = 1'b0;

endmodule
