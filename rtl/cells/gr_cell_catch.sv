// Pulse catch cell

module gr_cell_catch (
    input  logic i_clk,
    input  logic i_pulse,
    output logic o_caught
);

  logic caught_r;

  // Set by the pulse, cleared at the clock edge once the pulse has gone.
  // The pulse is the asynchronous set, so a pulse shorter than a clock period
  // is held until the edge that ends its period.
  always_ff @(posedge i_clk or posedge i_pulse) begin
    if (i_pulse) begin
      caught_r <= 1'b1;
    end else begin
      caught_r <= 1'b0;
    end
  end

  assign o_caught = caught_r;

endmodule
