// Table signature unit testbench tops

`timescale 1ps / 1ps

module tb_tabcrc_cont;
  tb_tabcrc #(
      .BUILD   (gr_pkg::BUILD_CONT),
      .CHANNELS(gr_pkg::CONT_CHANNELS)
  ) bench ();
endmodule

module tb_tabcrc_train;
  tb_tabcrc #(
      .BUILD   (gr_pkg::BUILD_TRAIN),
      .CHANNELS(gr_pkg::TRAIN_CHANNELS)
  ) bench ();
endmodule
