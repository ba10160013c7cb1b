// Known outputs after reset

module tb_gate_check #(
    parameter string NAME = "output",
    parameter int WIDTH = 1,
    parameter int RESET_BUNCHES = 4
) (
    input logic             i_clk_bx,
    input logic             i_clk_core,
    input logic             i_rst_n,
    input logic [WIDTH-1:0] i_value
);

  int reset_edges = 0;
  int bunch = 0;
  bit armed = 1'b0;
  int errors = 0;

  // Count bunch edges in reset and after its release
  always @(posedge i_clk_bx) begin
    if (!i_rst_n) begin
      reset_edges++;
      bunch = -1;
      if (reset_edges == RESET_BUNCHES) armed = 1'b1;
    end else begin
      reset_edges = 0;
      bunch++;
    end
  end

  // Assert on either clock and report the first few unknown samples
  task automatic check(string clock);
    if (armed) begin
      a_known :
      assert (!$isunknown(i_value))
      else begin
        errors++;
        if (errors <= 5 && !i_rst_n)
          $error("%m: %s is %b on the %s clock at %0t, %0d bunch edges into i_rst_n", NAME, i_value, clock,
                 $realtime, reset_edges);
        else if (errors <= 5)
          $error("%m: %s is %b on the %s clock at %0t, bunch %0d after the release of i_rst_n", NAME, i_value, clock,
                 $realtime, bunch);
      end
    end
  endtask

  always @(negedge i_clk_bx) check("bunch");
  always @(negedge i_clk_core) check("core");

  final begin
    if (!armed) $display("FAIL: %m: i_rst_n was never low for %0d bunch clocks, %s not checked", RESET_BUNCHES, NAME);
    if (errors > 0) $display("FAIL: %m: %s unknown on %0d clock edges", NAME, errors);
  end

endmodule
