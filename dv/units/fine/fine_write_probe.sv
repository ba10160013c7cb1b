// Stamp write probe

`timescale 1ps / 1ps

package fine_probe_pkg;

  import gr_pkg::*;

  typedef struct {
    longint   time_ps;
    fine_wr_t wr;
  } probe_write_t;

  probe_write_t writes[$];

endpackage

module fine_write_probe
  import gr_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_wr_valid,
    input logic     i_wr_ready,
    input fine_wr_t i_wr
);

  // Record each write at the edge that takes it into the store
  always @(posedge i_clk) begin
    fine_probe_pkg::probe_write_t write;
    if (i_rst_n && i_wr_valid && i_wr_ready) begin
      write.time_ps = longint'($time);
      write.wr = i_wr;
      fine_probe_pkg::writes.push_back(write);
    end
  end

endmodule

bind gr_fine_store fine_write_probe u_write_probe (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_wr_valid(i_wr_valid),
    .i_wr_ready(o_wr_ready),
    .i_wr      (i_wr)
);
