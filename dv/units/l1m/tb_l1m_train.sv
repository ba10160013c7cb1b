// Accept matching testbench, train build

`timescale 1ns / 1ps

module tb_l1m_train;

  tb_l1m_env #(
      .BUILD   (gr_pkg::BUILD_TRAIN),
      .CHANNELS(gr_pkg::TRAIN_CHANNELS),
      .COLUMNS (gr_pkg::TRAIN_COLUMNS)
  ) u_env ();

endmodule
