// Fine stamp store harness at four columns

module tb_formal_fine_wide;

  tb_formal_fine #(
      .COLUMNS     (4),
      .CHANNELS    (4),
      .STREAM_DEPTH(2),
      .WQ_DEPTH    (gr_pkg::FINE_WQ_DEPTH)
  ) u_tb ();

endmodule
