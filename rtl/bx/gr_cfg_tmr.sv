// Triplicated register with vote and write-back

module gr_cfg_tmr #(
    parameter int WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_load,
    input  logic [WIDTH-1:0] i_d,
    output logic [WIDTH-1:0] o_q,
    output logic             o_disagree
);

  localparam int COPIES = 3;

  logic [WIDTH-1:0] copy_q[COPIES];
  logic [WIDTH-1:0] vote;
  logic [WIDTH-1:0] write_back;

  // Vote bit by bit
  assign vote = (copy_q[0] & copy_q[1]) | (copy_q[0] & copy_q[2]) | (copy_q[1] & copy_q[2]);

  // Write the new or the voted value into every copy
  assign write_back = i_load ? i_d : vote;

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    gr_cell_tmr #(
        .WIDTH      (WIDTH),
        .RESET_VALUE(RESET_VALUE)
    ) u_copy (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_d    (write_back),
        .o_q    (copy_q[copy])
    );
  end

  assign o_q = vote;

  // Flag any bit on which the copies differ
  assign o_disagree = |((copy_q[0] ^ copy_q[1]) | (copy_q[0] ^ copy_q[2]));

`ifndef SYNTHESIS

  logic [WIDTH-1:0] written_r;
  logic [WIDTH-1:0] upset[COPIES];
  logic [WIDTH-1:0] double_upset;

  // Find bits upset in two copies, which the vote cannot repair
  always_ff @(posedge i_clk) written_r <= write_back;

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_upset
    assign upset[copy] = copy_q[copy] ^ written_r;
  end

  assign double_upset = (upset[0] & upset[1]) | (upset[0] & upset[2]) | (upset[1] & upset[2]);

  // A single upset in one copy never reaches the voted value
  a_vote_holds :
  assert property (@(posedge i_clk) $past(i_rst_n) && double_upset == '0 |-> o_q == written_r);

`endif

endmodule
