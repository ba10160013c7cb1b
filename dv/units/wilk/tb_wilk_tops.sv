// Wilkinson conversion testbench tops

`timescale 1ps / 1ps

module tb_wilk_cont;
  tb_wilk #(
      .BUILD   (gr_pkg::BUILD_CONT),
      .CHANNELS(gr_pkg::CONT_CHANNELS),
      .COLUMNS (gr_pkg::CONT_COLUMNS)
  ) bench ();
endmodule

module tb_wilk_train;
  tb_wilk #(
      .BUILD   (gr_pkg::BUILD_TRAIN),
      .CHANNELS(gr_pkg::TRAIN_CHANNELS),
      .COLUMNS (gr_pkg::TRAIN_COLUMNS)
  ) bench ();
endmodule
