// Fast command source

module tb_fcmd
  import tb_cont_pkg::*;
(
    output logic [7:0] o_fcmd,
    output int         o_accepts,
    output int         o_resyncs,
    output int         o_ecrs,
    output int         o_corrected,
    output int         o_dropped
);

  initial begin
    o_fcmd = 8'h00;
    o_accepts = 0;
    o_resyncs = 0;
    o_ecrs = 0;
    o_corrected = 0;
    o_dropped = 0;
  end

  // Drive the raw code of the next bunch, called once per bunch before its edge
  function automatic int drive(logic [7:0] code);
    int data;
    int status;
    o_fcmd = code;
    fcmd_decode(code, data, status);
    if (status == 1) o_corrected++;
    if (status == 2) o_dropped++;
    if (data == CMD_ACCEPT || data == CMD_ACCEPT_BC0) o_accepts++;
    if (data == CMD_RESYNC) o_resyncs++;
    if (data == CMD_ECR) o_ecrs++;
    return data;
  endfunction

  // Clear the counts after an external reset
  function automatic void restart();
    o_accepts = 0;
    o_resyncs = 0;
    o_ecrs = 0;
    o_corrected = 0;
    o_dropped = 0;
  endfunction

endmodule
