// Fine time stamp hit queue and bunch history

module gr_fine_hist
  import gr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Cycle number and core copy of the bunch count
    input fine_cycle_t i_now,
    input ts_t         i_core_ts,

    // Decoded reads
    input  logic       i_rd_valid,
    input  fine_read_t i_rd,
    output logic       o_hq_room,

    // Column messages
    input logic      i_msg_valid,
    input fine_msg_t i_msg,

    // Reference pairings
    output logic o_ref_valid,
    output ts_t  o_ref_ts,

    // Head of the hit queue with its candidates
    output logic       o_h_valid,
    output fine_hit_t  o_h,
    output fine_cand_t o_cand,
    input  logic       i_h_ready
);

  assign o_hq_room = 1'b1;
  assign o_ref_valid = 1'b0;
  assign o_ref_ts = '0;
  assign o_h_valid = 1'b0;
  assign o_h = '0;
  assign o_cand = '0;

endmodule
