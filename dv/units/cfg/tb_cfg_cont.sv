// Configuration unit testbench, continuous build

`timescale 1ns / 1ps

module tb_cfg_cont;

  tb_cfg_env #(
      .BUILD   (gr_pkg::BUILD_CONT),
      .CHANNELS(gr_pkg::CONT_CHANNELS),
      .COLUMNS (gr_pkg::CONT_COLUMNS)
  ) u_env ();

endmodule
