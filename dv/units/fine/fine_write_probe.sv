// Stamp write probe

package fine_probe_pkg;

  import gr_pkg::*;

  typedef struct {
    longint   time_ps;
    fine_wr_t wr;
  } probe_write_t;

  probe_write_t writes[$];

  // Edges at which the drain asks for the port, and at which a write waits for it
  longint drain_ps[$];
  longint wait_ps[$];

endpackage

module fine_write_probe
  import gr_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_wr_valid,
    input logic     i_wr_ready,
    input fine_wr_t i_wr,
    input logic     i_rd_req_valid
);

  // Count in ps here alone, because a timescale directive would carry over to the files compiled after this one
  timeunit 1ps;
  timeprecision 1ps;

  // Record each write at the edge that takes it into the store
  always @(posedge i_clk) begin
    fine_probe_pkg::probe_write_t write;
    if (i_rst_n && i_wr_valid && i_wr_ready) begin
      write.time_ps = longint'($time);
      write.wr = i_wr;
      fine_probe_pkg::writes.push_back(write);
    end
    if (i_rst_n && i_rd_req_valid) fine_probe_pkg::drain_ps.push_back(longint'($time));
    if (i_rst_n && i_wr_valid && !i_wr_ready) fine_probe_pkg::wait_ps.push_back(longint'($time));
  end

endmodule

bind gr_fine_store fine_write_probe u_write_probe (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_wr_valid    (i_wr_valid),
    .i_wr_ready    (o_wr_ready),
    .i_wr          (i_wr),
    .i_rd_req_valid(i_rd_req_valid)
);
