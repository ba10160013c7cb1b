// Configuration unit testbench, train build

`timescale 1ns / 1ps

module tb_cfg_train;

  tb_cfg_env #(
      .BUILD   (gr_pkg::BUILD_TRAIN),
      .CHANNELS(gr_pkg::TRAIN_CHANNELS),
      .COLUMNS (gr_pkg::TRAIN_COLUMNS)
  ) u_env ();

endmodule
