// Synchronizer cell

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

  // Shift the input through the chain
  if (FALLING_EDGE) begin : g_fall
    always_ff @(negedge i_clk) begin
      if (!i_rst_n) begin
        stage_r <= {STAGES{RESET_VALUE}};
      end else begin
        stage_r <= STAGES'({stage_r, i_d});
      end
    end
  end else begin : g_rise
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        stage_r <= {STAGES{RESET_VALUE}};
      end else begin
        stage_r <= STAGES'({stage_r, i_d});
      end
    end
  end

  assign o_q = stage_r[STAGES-1];

`ifndef SYNTHESIS
  initial begin
    if (STAGES < 1) $fatal(1, "gr_cell_sync: STAGES must be at least 1");
  end
`endif

endmodule
