// Rising then falling edge capture

module gr_sync_rf #(
    parameter int WIDTH = 1,
    parameter bit CATCH = 1'b1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_d,
    output logic [WIDTH-1:0] o_q
);

  logic [WIDTH-1:0] caught;
  logic [WIDTH-1:0] rise_q;

  for (genvar bit_index = 0; bit_index < WIDTH; bit_index++) begin : g_bit

    // Hold short pulses until the next rising edge
    if (CATCH) begin : g_catch
      gr_cell_catch u_catch (
          .i_clk   (i_clk),
          .i_pulse (i_d[bit_index]),
          .o_caught(caught[bit_index])
      );
    end else begin : g_level
      assign caught[bit_index] = i_d[bit_index];
    end

    // Sample on the rising edge
    gr_cell_sync #(
        .STAGES(1)
    ) u_rise (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_d    (caught[bit_index]),
        .o_q    (rise_q[bit_index])
    );

    // Resample on the falling edge
    gr_cell_sync #(
        .STAGES(1),
        .FALLING_EDGE(1'b1)
    ) u_fall (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_d    (rise_q[bit_index]),
        .o_q    (o_q[bit_index])
    );

  end

endmodule
