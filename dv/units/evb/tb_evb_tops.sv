// Event builder testbench tops

`timescale 1ps / 1ps

module tb_evb_cont;
  tb_evb #(
      .BUILD   (gr_pkg::BUILD_CONT),
      .CHANNELS(gr_pkg::CONT_CHANNELS),
      .COLUMNS (gr_pkg::CONT_COLUMNS)
  ) bench ();
endmodule

module tb_evb_train;
  tb_evb_map #(
      .CHANNELS(gr_pkg::TRAIN_CHANNELS),
      .COLUMNS (gr_pkg::TRAIN_COLUMNS)
  ) bench ();
endmodule
