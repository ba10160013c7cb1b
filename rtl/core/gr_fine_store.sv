// Fine time stamp store

module gr_fine_store
  import gr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Column messages
    input logic      i_msg_valid,
    input fine_msg_t i_msg,

    // Stamp writes from the write queue
    input  logic     i_wr_valid,
    input  fine_wr_t i_wr,
    output logic     o_wr_ready,

    // Stamp reads of the conversion drain
    input  logic         i_rd_req_valid,
    output logic         o_rd_req_ready,
    input  fine_rd_req_t i_rd_req,
    output logic         o_rd_rsp_valid,
    output fine_rd_rsp_t o_rd_rsp,

    // Completed bunches and columns
    input  logic     i_done_valid,
    input  ts_t      i_done_ts,
    output colmask_t o_col_done
);

  assign o_wr_ready = i_wr_valid;
  assign o_rd_req_ready = i_rd_req_valid;
  assign o_rd_rsp_valid = 1'b0;
  assign o_rd_rsp = '0;
  assign o_col_done = '1;

endmodule
