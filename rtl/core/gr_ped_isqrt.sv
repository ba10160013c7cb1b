// Iterative integer square root

module gr_ped_isqrt #(
    parameter  int ROOT_W  = 16,
    localparam int VALUE_W = 2 * ROOT_W
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic               i_start,
    input  logic [VALUE_W-1:0] i_value,
    output logic               o_busy,
    output logic               o_done,
    output logic [ ROOT_W-1:0] o_root
);

  localparam int REM_W = ROOT_W + 2;
  localparam int COUNT_W = $clog2(ROOT_W + 1);

  logic busy_r;
  logic done_r;
  logic [COUNT_W-1:0] count_r;
  logic [VALUE_W-1:0] value_r;
  logic [REM_W-1:0] remainder_r;
  logic [ROOT_W-1:0] root_r;

  logic [REM_W+1:0] shifted;
  logic [REM_W+1:0] trial;
  logic fits;

  // Bring down the next two bits and try the next root bit
  assign shifted = {remainder_r, value_r[VALUE_W-1-:2]};
  assign trial = (REM_W + 2)'({root_r, 2'b01});
  assign fits = (shifted >= trial);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= 1'b0;
      done_r  <= 1'b0;
      count_r <= '0;
    end else begin
      done_r <= 1'b0;
      if (i_start && !busy_r) begin
        busy_r  <= 1'b1;
        count_r <= COUNT_W'(ROOT_W);
      end else if (busy_r) begin
        count_r <= count_r - COUNT_W'(1);
        if (count_r == COUNT_W'(1)) begin
          busy_r <= 1'b0;
          done_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start && !busy_r) begin
      value_r <= i_value;
      remainder_r <= '0;
      root_r <= '0;
    end else if (busy_r) begin
      value_r <= value_r << 2;
      remainder_r <= fits ? REM_W'(shifted - trial) : REM_W'(shifted);
      root_r <= {root_r[ROOT_W-2:0], fits};
    end
  end

  assign o_busy = busy_r;
  assign o_done = done_r;
  assign o_root = root_r;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions

  a_no_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> !i_start)
  else $error("gr_ped_isqrt: start while busy");

  a_remainder_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r |-> (remainder_r <= REM_W'({root_r, 1'b0})))
  else $error("gr_ped_isqrt: remainder out of range");
`endif

endmodule
