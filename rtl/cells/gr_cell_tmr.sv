// One copy of a triplicated register

(* keep_hierarchy = "yes", keep = "true", dont_touch = "true" *)
module gr_cell_tmr #(
    parameter int WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_d,
    output logic [WIDTH-1:0] o_q
);

  (* keep = "true", dont_touch = "true" *)
  logic [WIDTH-1:0] copy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy_r <= RESET_VALUE;
    end else begin
      copy_r <= i_d;
    end
  end

  assign o_q = copy_r;

endmodule
