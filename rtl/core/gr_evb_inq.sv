// Event builder input queue

module gr_evb_inq
  import gr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    // Core stream from gr_ped
    input  logic      i_c_valid,
    output logic      o_c_ready,
    input  core_ent_t i_c_data,

    // Head entry, taken by i_pop
    output logic      o_head_valid,
    output core_ent_t o_head,
    input  logic      i_pop
);

  localparam int ENTRIES = 2;

  core_ent_t queue_r[ENTRIES];
  logic head_r;
  logic [1:0] count_r;
  logic push;

  // Accept while a slot is free; an abort drops everything
  assign o_c_ready = (count_r != 2'(ENTRIES)) || i_abort;
  assign push = i_c_valid && o_c_ready && !i_abort;
  assign o_head = queue_r[head_r];
  assign o_head_valid = count_r != 2'd0;

  always_ff @(posedge i_clk) begin
    if (push) begin
      queue_r[head_r^count_r[0]] <= i_c_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      head_r  <= 1'b0;
      count_r <= 2'd0;
    end else begin
      head_r  <= head_r ^ i_pop;
      count_r <= count_r + 2'(push) - 2'(i_pop);
    end
  end

`ifndef SYNTHESIS
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) i_pop |-> o_head_valid)
  else $error("gr_evb_inq: pop from an empty queue");

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= 2'(ENTRIES))
  else $error("gr_evb_inq: count above the depth");
`endif

endmodule
