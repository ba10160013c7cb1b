// Upset vote and count proof harness

module formal_cfg_tmr #(
    parameter  int REGISTERS = 2,
    parameter  int WIDTH     = 3,
    localparam int COPIES    = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [REGISTERS-1:0]                          i_load,
    input logic [REGISTERS-1:0][           WIDTH-1:0]    i_d,
    input logic [REGISTERS-1:0][COPIES-1:0][WIDTH-1:0] i_upset
);

  logic [1:0] edges_r = '0;
  logic started;
  logic rst_n;

  logic [REGISTERS-1:0][WIDTH-1:0] voted;
  logic [REGISTERS-1:0] disagree;
  logic [REGISTERS-1:0][COPIES-1:0][WIDTH-1:0] copy_q;
  logic [REGISTERS-1:0][WIDTH-1:0] double_upset;

  // Counting chain of the group
  logic report;
  logic report_r;
  logic report_late_r;

  // Reference state, kept from the inputs alone
  logic [REGISTERS-1:0][WIDTH-1:0] value_ref;
  logic [REGISTERS-1:0] loaded_r;
  logic [REGISTERS-1:0][WIDTH-1:0] loaded_d_r;
  logic landed_r;
  logic landed_mid_r;
  logic landed_late_r;
  logic [REGISTERS-1:0] copies_equal;
  logic [REGISTERS-1:0] single_diff;

  // Hold the registers in reset for the first two edges
  always_ff @(posedge i_clk) if (edges_r != 2'd2) edges_r <= edges_r + 2'd1;

  assign started = edges_r == 2'd2;
  assign rst_n   = started && i_rst_n;

  for (genvar register = 0; register < REGISTERS; register++) begin : g_register
    localparam logic [WIDTH-1:0] RESET_VALUE = WIDTH'(5 * register + 5);

    gr_cfg_tmr #(
        .WIDTH      (WIDTH),
        .RESET_VALUE(RESET_VALUE)
    ) u_tmr (
        .i_clk     (i_clk),
        .i_rst_n   (rst_n),
        .i_load    (i_load[register]),
        .i_d       (i_d[register]),
        .o_q       (voted[register]),
        .o_disagree(disagree[register])
    );

    for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
      assign copy_q[register][copy] = u_tmr.g_copy[copy].u_copy.copy_r;

`ifdef FORMAL
      assign u_tmr.g_copy[copy].u_copy.upset = i_upset[register][copy];
`else
      logic [WIDTH-1:0] upset_r;
      logic [WIDTH-1:0] flipped;

      // Flip the upset bits into the copy half a cycle after the edge. The real copy has no upset input, so
      // its flop is forced for a moment, which the next edge sees as the formal model of the copy at its edge.
      always_ff @(posedge i_clk) upset_r <= rst_n ? i_upset[register][copy] : '0;

      always @(negedge i_clk) begin
        if (upset_r != '0) begin
          flipped = u_tmr.g_copy[copy].u_copy.copy_r ^ upset_r;
          force u_tmr.g_copy[copy].u_copy.copy_r = flipped;
          #1;
          release u_tmr.g_copy[copy].u_copy.copy_r;
        end
      end
`endif
    end

    // Follow the written value
    always_ff @(posedge i_clk) begin
      if (!rst_n) begin
        value_ref[register] <= RESET_VALUE;
      end else if (i_load[register]) begin
        value_ref[register] <= i_d[register];
      end
    end

    always_ff @(posedge i_clk) begin
      loaded_r[register]   <= rst_n && i_load[register];
      loaded_d_r[register] <= i_d[register];
    end

    // Bits upset in two copies at one edge
    assign double_upset[register] = (i_upset[register][0] & i_upset[register][1])
        | (i_upset[register][0] & i_upset[register][2]) | (i_upset[register][1] & i_upset[register][2]);

    assign copies_equal[register] = copy_q[register][0] == value_ref[register]
        && copy_q[register][1] == value_ref[register] && copy_q[register][2] == value_ref[register];
    assign single_diff[register] = (((copy_q[register][0] ^ value_ref[register])
        & (copy_q[register][1] ^ value_ref[register])) | ((copy_q[register][0] ^ value_ref[register])
        & (copy_q[register][2] ^ value_ref[register])) | ((copy_q[register][1] ^ value_ref[register])
        & (copy_q[register][2] ^ value_ref[register]))) == '0;
  end

  // Report, register and count as the group does
  assign report = |disagree;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      report_r      <= 1'b0;
      report_late_r <= 1'b0;
    end else begin
      report_r      <= report;
      report_late_r <= report_r;
    end
  end

  // Follow the edges at which an upset landed
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      landed_r      <= 1'b0;
      landed_mid_r  <= 1'b0;
      landed_late_r <= 1'b0;
    end else begin
      landed_r      <= i_upset != '0;
      landed_mid_r  <= landed_r;
      landed_late_r <= landed_mid_r;
    end
  end

`ifdef FORMAL
  // Upset at most one copy of each bit at an edge
  always_comb begin
    assume (double_upset == '0);
  end

  always_comb begin
    if (started) begin
      p_vote : assert (voted == value_ref);
      p_report : assert (report == landed_r);
      p_count : assert (report_late_r == landed_late_r);
    end
  end

  for (genvar register = 0; register < REGISTERS; register++) begin : g_write
    always_comb begin
      if (started && loaded_r[register] && !landed_r) begin
        p_write : assert (copy_q[register] == {COPIES{loaded_d_r[register]}});
      end
    end
  end

  // Strengthen the induction: every copy holds the written value, but for at most one copy of each bit
  always_comb begin
    if (started) begin
      q_single : assert (single_diff == '1);
      q_equal : assert (landed_r || copies_equal == '1);
      q_chain : assert (report_r == landed_mid_r);
    end
  end
`else
  // Check the same in the simulator
  a_stimulus :
  assert property (@(posedge i_clk) double_upset == '0)
  else $error("formal_cfg_tmr: double upset in the stimulus");

  a_vote :
  assert property (@(posedge i_clk) disable iff (!started) voted == value_ref)
  else $error("formal_cfg_tmr: voted value %h, written %h", voted, value_ref);

  a_report :
  assert property (@(posedge i_clk) disable iff (!started) report == landed_r)
  else $error("formal_cfg_tmr: copy disagreement %0d after an upset %0d", report, landed_r);

  a_count :
  assert property (@(posedge i_clk) disable iff (!started) report_late_r == landed_late_r)
  else $error("formal_cfg_tmr: count step %0d after an upset %0d", report_late_r, landed_late_r);

  for (genvar register = 0; register < REGISTERS; register++) begin : g_write
    a_write :
    assert property (@(posedge i_clk) disable iff (!started)
        loaded_r[register] && !landed_r |-> copy_q[register] == {COPIES{loaded_d_r[register]}})
    else $error("formal_cfg_tmr: write of register %0d left copies %h", register, copy_q[register]);
  end
`endif

endmodule
