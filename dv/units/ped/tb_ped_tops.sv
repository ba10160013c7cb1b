// Pedestal unit testbench tops

`timescale 1ps / 1ps

module tb_ped_cont;
  tb_ped #(
      .BUILD   (gr_pkg::BUILD_CONT),
      .CHANNELS(gr_pkg::CONT_CHANNELS)
  ) bench ();
endmodule

module tb_ped_train;
  tb_ped #(
      .BUILD   (gr_pkg::BUILD_TRAIN),
      .CHANNELS(gr_pkg::TRAIN_CHANNELS)
  ) bench ();
endmodule
