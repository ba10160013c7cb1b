// Event builder output buffer

module gr_evb_obuf
  import gr_pkg::*;
#(
    parameter  int DEPTH   = 4,
    localparam int INDEX_W = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    // Words read from the RAM, always taken
    input  logic             i_push,
    input  upw_t             i_data,
    output logic [INDEX_W:0] o_count,

    // Uplink FIFO
    output logic o_u_valid,
    input  logic i_u_ready,
    output upw_t o_u_data
);

  typedef logic [INDEX_W:0] count_t;
  typedef logic [INDEX_W-1:0] index_t;

  upw_t   buffer_r[DEPTH];
  index_t head_r;
  index_t tail_r;
  count_t count_r;
  logic   pop;

  // Store each word and hand the oldest to the FIFO
  assign pop = o_u_valid && i_u_ready;

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      buffer_r[tail_r] <= i_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      head_r  <= head_r + index_t'(pop);
      tail_r  <= tail_r + index_t'(i_push);
      count_r <= count_r + count_t'(i_push) - count_t'(pop);
    end
  end

  assign o_count   = count_r;
  assign o_u_valid = count_r != '0;
  assign o_u_data  = buffer_r[head_r];

`ifndef SYNTHESIS
  initial begin
    if (DEPTH != (1 << INDEX_W)) $fatal(1, "gr_evb_obuf: DEPTH must be a power of two");
  end

  a_no_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      i_push |-> (count_r < count_t'(DEPTH)) || pop)
  else $error("gr_evb_obuf: word pushed into a full buffer");

  a_fifo_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      (o_u_valid && !i_u_ready) |=> (o_u_valid && $stable(
      o_u_data
  )))
  else $error("gr_evb_obuf: uplink word dropped before it was taken");
`endif

endmodule
