// Accept matching testbench, continuous build

`timescale 1ns / 1ps

module tb_l1m;

  tb_l1m_env #(
      .BUILD   (gr_pkg::BUILD_CONT),
      .CHANNELS(gr_pkg::CONT_CHANNELS),
      .COLUMNS (gr_pkg::CONT_COLUMNS)
  ) u_env ();

endmodule
