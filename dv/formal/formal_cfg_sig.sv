// Signature compare proof harness

module formal_cfg_sig
  import gr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,
    input logic i_suspend,
    input logic i_resume,
    input logic i_result_valid,
    input logic i_result_current,
    input sig_t i_result,
    input sig_t i_reference
);

  logic [1:0] edges_r = '0;
  logic started;
  logic rst_n;

  // The fault sets the status bit and the new fault steps the counter
  logic fault;
  logic fault_new;

  // Reference state, kept from the inputs alone
  logic suspended_ref;
  logic have_previous_ref;
  sig_t previous_ref;
  logic faulty_ref;
  logic compared;
  logic right;
  logic repeated;

  // Hold the compare in reset for the first two edges
  always_ff @(posedge i_clk) if (edges_r != 2'd2) edges_r <= edges_r + 2'd1;

  assign started = edges_r == 2'd2;
  assign rst_n   = started && i_rst_n;

  gr_cfg_sig_compare u_compare (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_enable        (i_enable),
      .i_suspend       (i_suspend),
      .i_resume        (i_resume),
      .i_result_valid  (i_result_valid),
      .i_result_current(i_result_current),
      .i_result        (i_result),
      .i_reference     (i_reference),
      .o_fault         (fault),
      .o_fault_new     (fault_new)
  );

  // Compare a current pass while enabled and not suspended. A suspend in the cycle of a resume counts as
  // one before it, because the resume starts afresh either way.
  assign compared = i_result_valid && i_result_current && i_enable && !suspended_ref && !i_suspend && !i_resume;
  assign right    = i_result == i_reference;
  assign repeated = have_previous_ref && i_result == previous_ref;

  always_ff @(posedge i_clk) begin
    if (!rst_n || i_resume) begin
      suspended_ref <= 1'b0;
    end else if (i_suspend) begin
      suspended_ref <= 1'b1;
    end
  end

  // Keep the previous compared pass, forgotten at a resume and while disabled
  always_ff @(posedge i_clk) begin
    if (!rst_n || i_resume || !i_enable) begin
      have_previous_ref <= 1'b0;
    end else if (compared) begin
      have_previous_ref <= 1'b1;
    end
    if (compared) previous_ref <= i_result;
  end

  // Matching or faulty, as the compare should be
  always_ff @(posedge i_clk) begin
    if (!rst_n || i_resume || !i_enable) begin
      faulty_ref <= 1'b0;
    end else if (compared && right) begin
      faulty_ref <= 1'b0;
    end else if (compared && repeated) begin
      faulty_ref <= 1'b1;
    end
  end

`ifdef FORMAL
  always_comb begin
    if (started && rst_n) begin
      p_right_pass : assert (!right || !fault);
      p_after_right : assert (!have_previous_ref || previous_ref != i_reference || !fault);
      p_two_equal : assert (!(compared && repeated && !right) || fault);
      p_only_declared : assert (!fault || (compared && repeated && !right));
      p_forget : assert (have_previous_ref || !fault);
      p_count : assert (fault_new == (fault && !faulty_ref));
      p_count_once : assert (!faulty_ref || !fault_new);
    end
  end

  // Strengthen the induction: the reference state follows the compare's own registers
  always_comb begin
    if (started) begin
      q_follow :
      assert (suspended_ref == u_compare.suspended_r && have_previous_ref == u_compare.have_previous_r
          && faulty_ref == u_compare.faulty_r);
      q_previous : assert (!have_previous_ref || previous_ref == u_compare.previous_r);
    end
  end
`else
  // Check the same in the simulator
  a_right_pass :
  assert property (@(posedge i_clk) disable iff (!rst_n) right |-> !fault)
  else $error("formal_cfg_sig: fault declared for a pass equal to the reference %h", i_reference);

  a_after_right :
  assert property (@(posedge i_clk) disable iff (!rst_n) have_previous_ref && previous_ref == i_reference |-> !fault)
  else $error("formal_cfg_sig: fault declared after a right pass, result %h", i_result);

  a_two_equal :
  assert property (@(posedge i_clk) disable iff (!rst_n) compared && repeated && !right |-> fault)
  else $error("formal_cfg_sig: no fault for two equal wrong passes %h", i_result);

  a_only_declared :
  assert property (@(posedge i_clk) disable iff (!rst_n) fault |-> compared && repeated && !right)
  else $error("formal_cfg_sig: fault declared without two equal compared passes, result %h", i_result);

  a_forget :
  assert property (@(posedge i_clk) disable iff (!rst_n) fault |-> have_previous_ref)
  else $error("formal_cfg_sig: fault declared without a previous pass since the resume");

  a_count :
  assert property (@(posedge i_clk) disable iff (!rst_n) fault_new == (fault && !faulty_ref))
  else $error("formal_cfg_sig: count step %0d for fault %0d, faulty %0d", fault_new, fault, faulty_ref);

  a_count_once :
  assert property (@(posedge i_clk) disable iff (!rst_n) faulty_ref |-> !fault_new)
  else $error("formal_cfg_sig: count step for a lasting fault");
`endif

endmodule
