// Value of the previous formal step

module formal_past (
    input  wire i_d,
    output reg  o_q
);

  (* gclk *) wire step;

  always @(posedge step) o_q <= i_d;

endmodule
