// Random check of one RAM wrapper instance

`timescale 1ps / 1ps

module tb_ram_check #(
    parameter string NAME = "ram",
    parameter int WIDTH = 8,
    parameter int DEPTH = 16,
    parameter bit USE_MACROS = 1'b0
) (
    input  logic clk,
    input  logic run,
    output int   errors,
    output int   reads
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic en;
  logic we;
  logic [ADDR_W-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  gr_ram_sp #(
      .WIDTH     (WIDTH),
      .DEPTH     (DEPTH),
      .USE_MACROS(USE_MACROS)
  ) u_dut (
      .i_clk  (clk),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );

  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  int recent[$];
  logic [WIDTH-1:0] expected;
  bit known;

  function automatic logic [WIDTH-1:0] random_word();
    logic [127:0] wide;
    wide = {$urandom, $urandom, $urandom, $urandom};
    return wide[WIDTH-1:0];
  endfunction

  initial begin
    errors = 0;
    reads = 0;
    known = 1'b0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
  end

  // Drive on the falling edge, away from the sampling edge
  always @(negedge clk) begin
    if (run) begin
      int pick;
      en = $urandom_range(0, 3) != 0;
      we = $urandom_range(0, 1) == 1;
      if (recent.size() > 0 && $urandom_range(0, 1) == 1) begin
        pick = recent[$urandom_range(0, recent.size()-1)];
      end else begin
        pick = $urandom_range(0, DEPTH - 1);
      end
      addr  = ADDR_W'(pick);
      wdata = random_word();
    end else begin
      en = 1'b0;
    end
  end

  // Check the output of the previous cycle, then model this one
  always @(posedge clk) begin
    if (known && rdata !== expected) begin
      errors++;
      if (errors <= 10) begin
        $display("%t %s: read data %h, expected %h", $time, NAME, rdata, expected);
      end
    end
    if (en && !we) begin
      known = written[addr];
      expected = model[addr];
      if (known) reads++;
    end
    if (en && we) begin
      model[addr]   = wdata;
      written[addr] = 1'b1;
      recent.push_back(int'(addr));
      if (recent.size() > 8) void'(recent.pop_front());
    end
  end

endmodule
