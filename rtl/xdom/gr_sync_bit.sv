// Level synchronizer bank

module gr_sync_bit #(
    parameter int WIDTH = 1,
    parameter int STAGES = 2,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_d,
    output logic [WIDTH-1:0] o_q
);

  for (genvar bit_index = 0; bit_index < WIDTH; bit_index++) begin : g_bit
    gr_cell_sync #(
        .STAGES(STAGES),
        .RESET_VALUE(RESET_VALUE[bit_index])
    ) u_sync (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_d    (i_d[bit_index]),
        .o_q    (o_q[bit_index])
    );
  end

endmodule
