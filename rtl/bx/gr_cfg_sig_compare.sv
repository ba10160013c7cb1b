// Signature compare against a reference

module gr_cfg_sig_compare
  import gr_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_enable,
    input  logic i_suspend,
    input  logic i_resume,
    input  logic i_result_valid,
    input  logic i_result_current,
    input  sig_t i_result,
    input  sig_t i_reference,
    output logic o_fault,
    output logic o_fault_new
);

  logic suspended_r;
  logic have_previous_r;
  sig_t previous_r;
  logic faulty_r;
  logic compared;
  logic repeated;
  logic matching;

  // Compare only a pass of the current run, and never in the cycle of a resume
  assign compared = i_result_valid && i_result_current && i_enable && !suspended_r && !i_suspend
      && !i_resume;
  assign repeated = have_previous_r && i_result == previous_r;
  assign matching = i_result == i_reference;

  // Declare a fault only for two equal passes in a row that differ from the reference
  assign o_fault = compared && repeated && !matching;
  assign o_fault_new = o_fault && !faulty_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      suspended_r     <= 1'b0;
      have_previous_r <= 1'b0;
      previous_r      <= '0;
      faulty_r        <= 1'b0;
    end else if (i_resume) begin
      suspended_r     <= 1'b0;
      have_previous_r <= 1'b0;
      faulty_r        <= 1'b0;
    end else begin
      if (i_suspend) begin
        suspended_r <= 1'b1;
      end

      if (!i_enable) begin
        have_previous_r <= 1'b0;
        faulty_r        <= 1'b0;
      end else if (compared) begin
        have_previous_r <= 1'b1;
        previous_r      <= i_result;
        if (matching) begin
          faulty_r <= 1'b0;
        end else if (repeated) begin
          faulty_r <= 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS

  a_no_compare_suspended :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) suspended_r || !i_enable |-> !compared);

  // A fault always follows a compared pass with the same value
  a_fault_two_passes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fault |-> have_previous_r && i_result == previous_r && i_result != i_reference);

  a_fault_counted_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fault_new |-> !faulty_r);

  a_faulty_after_fault :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fault |=> faulty_r);

  a_matching_after_resume :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_resume |=> !faulty_r && !have_previous_r && !suspended_r);

`endif

endmodule
