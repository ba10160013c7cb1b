// Synchronizer cell on the rising edge only

module gr_cell_sync #(
    parameter int STAGES = 2,
    parameter bit RESET_VALUE = 1'b0,
    parameter bit FALLING_EDGE = 1'b0
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_d,
    output logic o_q
);

  logic [STAGES-1:0] stage_r;
  logic unused_edge;

  // Sample a falling-edge cell on the rising edge too. Its input is free in
  // every proof that uses this model, so the half cycle changes no reachable
  // sequence of its output.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= {STAGES{RESET_VALUE}};
    end else begin
      stage_r <= STAGES'({stage_r, i_d});
    end
  end

  assign o_q = stage_r[STAGES-1];
  assign unused_edge = FALLING_EDGE;

endmodule
