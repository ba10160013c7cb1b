// Two-domain reset synchronizer

module gr_cell_rst_sync (
    input  logic i_clk_bx,
    input  logic i_clk_core,
    input  logic i_rst_n,
    output logic o_bx_rst_n,
    output logic o_core_rst_n
);

  logic [1:0] bx_r;
  logic [1:0] core_r;

  // Release on the bunch clock
  always_ff @(posedge i_clk_bx or negedge i_rst_n) begin
    if (!i_rst_n) begin
      bx_r <= 2'b00;
    end else begin
      bx_r <= {bx_r[0], 1'b1};
    end
  end

  // Release on the core clock behind the bunch domain
  always_ff @(posedge i_clk_core or negedge i_rst_n) begin
    if (!i_rst_n) begin
      core_r <= 2'b00;
    end else begin
      core_r <= {core_r[0], bx_r[1]};
    end
  end

  assign o_bx_rst_n   = bx_r[1];
  assign o_core_rst_n = core_r[1];

endmodule
