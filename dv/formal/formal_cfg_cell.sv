// Copy of a triplicated register with an upset input

module gr_cell_tmr #(
    parameter int WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_d,
    output logic [WIDTH-1:0] o_q
);

  // Driven by the proof harness through the hierarchy, because the ports are those of the real cell
  logic [WIDTH-1:0] upset;
  logic [WIDTH-1:0] copy_r;

  // Flip the upset bits of the stored value; the reset wins
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy_r <= RESET_VALUE;
    end else begin
      copy_r <= i_d ^ upset;
    end
  end

  assign o_q = copy_r;

endmodule
