// Chain readout proof harness

module formal_dchain
  import gr_pkg::*;
#(
    parameter int CHIPS = 3,
    parameter int LIMIT_MAX = 96
) (
    input logic        i_clk,
    input logic        i_start_readout,
    input logic [15:0] i_hold_limit,
    input logic [ 7:0] i_chip_id     [CHIPS],
    input logic        i_map_valid   [CHIPS],
    input logic        i_map_lost    [CHIPS],
    input train_num_t  i_train_num   [CHIPS],
    input logic        i_hold        [CHIPS],
    input logic        i_cut         [CHIPS],
    input logic        i_srst        [CHIPS],
    input logic        i_sreset_done [CHIPS],
    input logic        i_u_valid     [CHIPS],
    input upw_t        i_u_data      [CHIPS]
);

  // Header, end of event, released cycle and end-readout pulse
  localparam int SHORTEST = CHAIN_WORD_W + CHAIN_EOE_W + 2;

  typedef logic [7:0] wait_t;
  typedef logic [CHAIN_NCOL_W-1:0] ncol_t;

  logic [1:0] edges_r = '0;
  logic hard_rst_n;
  logic start_prev_r;
  logic [15:0] hold_limit_r;
  logic daq_rise;
  logic chain_busy_r;
  logic [CHIPS-1:0] oe;
  logic [CHIPS-1:0] end_readout;
  logic [CHIPS-1:0] token;
  logic [CHIPS-1:0] idle;
  logic [CHIPS-1:0] ready;
  logic [CHIPS-1:0] dropping;
  logic [CHIPS-1:0] sending;
  logic [CHIPS-1:0] drained_r;
  logic [CHIPS-1:0] rst_n;
  logic [CHIPS-1:0] start_readout;
  logic [CHIPS-1:0] taken_r;
  logic [CHIPS-1:0] head_offered;
  logic [CHIPS-1:0] head_offered_r;
  logic [CHIPS-1:0] head_taken;
  ncol_t fifo_ncol[CHIPS];
  ncol_t fifo_ncol_r[CHIPS];
  ncol_t sent_ncol[CHIPS];
  wait_t waited_r[CHIPS];
  wait_t bound;
  logic one_driver;
  logic in_bound;
  logic ended_in_bound;
  logic header_kept;

  // Hard reset for two edges
  always_ff @(posedge i_clk) if (edges_r != 2'd2) edges_r <= edges_r + 2'd1;

  assign hard_rst_n = edges_r == 2'd2;

  // Chain the chips as on the board
  for (genvar chip = 0; chip < CHIPS; chip++) begin : g_chip
    if (chip == 0) begin : g_first
      assign start_readout[chip] = i_start_readout;
    end else begin : g_next
      assign start_readout[chip] = end_readout[chip-1];
    end

    // Reset the unit only after the hold has found it idle
    always_ff @(posedge i_clk) begin
      if (!hard_rst_n || !i_hold[chip]) drained_r[chip] <= 1'b0;
      else if (idle[chip]) drained_r[chip] <= 1'b1;
    end

    assign rst_n[chip] = hard_rst_n && !(i_srst[chip] && drained_r[chip]);

    gr_dchain u_dchain (
        .i_clk          (i_clk),
        .i_rst_n        (rst_n[chip]),
        .i_hard_rst_n   (hard_rst_n),
        .i_chip_id      (i_chip_id[chip]),
        .i_start_readout(start_readout[chip]),
        .i_map_valid    (i_map_valid[chip]),
        .i_map_lost     (i_map_lost[chip]),
        .i_train_num    (i_train_num[chip]),
        .i_hold_limit   (i_hold_limit),
        .i_hold         (i_hold[chip]),
        .i_cut          (i_cut[chip]),
        .i_sreset_done  (i_sreset_done[chip]),
        .i_u_valid      (i_u_valid[chip]),
        .o_u_ready      (ready[chip]),
        .i_u_data       (i_u_data[chip]),
        .o_dout         (),
        .o_dout_oe      (oe[chip]),
        .o_end_readout  (end_readout[chip]),
        .o_token        (token[chip]),
        .o_token_wrong  (),
        .o_idle         (idle[chip]),
        .o_dropping     (dropping[chip]),
        .o_cnt_trunc     (),
        .o_cnt_lost_valid(),
        .o_cnt_lost_count()
    );

    assign sending[chip] = u_dchain.sending;

    // Note a map token with the map's header at the FIFO read side, and the
    // column count that the record then carries
    assign head_offered[chip] = token[chip] && i_map_valid[chip] && i_u_valid[chip]
        && i_u_data[chip].sof;
    assign fifo_ncol[chip] = i_u_data[chip].data[CHAIN_WORD_W-4-:CHAIN_NCOL_W];
    assign head_taken[chip] = u_dchain.head_r;
    assign sent_ncol[chip] = u_dchain.word_r[CHAIN_WORD_W-4-:CHAIN_NCOL_W];

    always_ff @(posedge i_clk) begin
      if (!hard_rst_n) head_offered_r[chip] <= 1'b0;
      else head_offered_r[chip] <= head_offered[chip];
      fifo_ncol_r[chip] <= fifo_ncol[chip];
    end

    // Count the edges from the token taken to the end-readout pulse. Only the
    // hard reset clears the count, because a soft reset must not lose a token.
    always_ff @(posedge i_clk) begin
      if (!hard_rst_n) begin
        taken_r[chip]  <= 1'b0;
        waited_r[chip] <= '0;
      end else if (token[chip]) begin
        taken_r[chip]  <= 1'b1;
        waited_r[chip] <= wait_t'(1);
      end else if (end_readout[chip]) begin
        taken_r[chip]  <= 1'b0;
        waited_r[chip] <= '0;
      end else if (taken_r[chip] && waited_r[chip] != '1) begin
        waited_r[chip] <= waited_r[chip] + wait_t'(1);
      end
    end
  end

  // Keep the limit of the last edge
  always_ff @(posedge i_clk) hold_limit_r <= i_hold_limit;

  // Note a readout of the chain from the DAQ's rise to the last end-readout
  always_ff @(posedge i_clk) begin
    if (!hard_rst_n) begin
      start_prev_r <= 1'b0;
      chain_busy_r <= 1'b0;
    end else begin
      start_prev_r <= i_start_readout;
      if (daq_rise) chain_busy_r <= 1'b1;
      else if (end_readout[CHIPS-1]) chain_busy_r <= 1'b0;
    end
  end

  assign daq_rise = i_start_readout && !start_prev_r;
  assign bound = (i_hold_limit < 16'(SHORTEST)) ? wait_t'(SHORTEST) : wait_t'(i_hold_limit);

`ifdef FORMAL
  // Start a readout only on an idle chain or while the first chip sends, and
  // keep the hold limit small and constant
  always_comb begin
    if (hard_rst_n) begin
      assume (!daq_rise || !chain_busy_r || sending[0]);
      assume (i_hold_limit <= 16'(LIMIT_MAX));
      assume (i_hold_limit == hold_limit_r);
    end
  end

  // Offer a map only while the chip drops no cut map, as the train sequencer does.
  // The FIFO words stay free, so a drop may also end at an eof word before the
  // map's last announced word, as the core's end of a cut map does.
  always_comb begin
    if (hard_rst_n) begin
      for (int chip = 0; chip < CHIPS; chip++) assume (!i_map_valid[chip] || !dropping[chip]);
    end
  end
`endif

  // Check one driver and the bound
  assign one_driver = (oe & (oe - 1'b1)) == '0;

  always_comb begin
    in_bound = 1'b1;
    ended_in_bound = 1'b1;
    header_kept = 1'b1;
    for (int chip = 0; chip < CHIPS; chip++) begin
      if (taken_r[chip] && waited_r[chip] > bound) in_bound = 1'b0;
      if (end_readout[chip] && !(taken_r[chip] && waited_r[chip] <= bound)) ended_in_bound = 1'b0;
      if (head_offered_r[chip] && !(head_taken[chip] && sent_ncol[chip] == fifo_ncol_r[chip])) begin
        header_kept = 1'b0;
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (hard_rst_n) begin
      p_one_driver : assert (one_driver);
      p_token_bound : assert (in_bound);
      p_end_after_token : assert (ended_in_bound);
      p_map_header : assert (header_kept);
    end
  end

  // Strengthen the induction: the token is in one place, the line and the
  // pulse follow the state, and the record cannot outrun the limit
  typedef logic [16:0] span_t;

  logic [CHIPS-1:0] holds_token;
  logic [CHIPS-1:0] chip_legal;

  for (genvar chip = 0; chip < CHIPS; chip++) begin : g_invariant
    logic [2:0] state;
    logic [4:0] bit_index;
    span_t elapsed;
    span_t limit;

    assign state = g_chip[chip].u_dchain.state_r;
    assign bit_index = g_chip[chip].u_dchain.bit_r;
    assign elapsed = span_t'(g_chip[chip].u_dchain.elapsed_r);
    assign limit = span_t'(bound);
    assign holds_token[chip] = state != 3'd0 || g_chip[chip].u_dchain.pend_r
        || (g_chip[chip].u_dchain.pin_r && !g_chip[chip].u_dchain.prev_r);

    always_comb begin
      chip_legal[chip] = state <= 3'd6 && oe[chip] == (state >= 3'd1 && state <= 3'd4)
          && end_readout[chip] == (state == 3'd6) && taken_r[chip] == (state != 3'd0)
          && (state == 3'd0 || span_t'(waited_r[chip]) == elapsed)
          && (!drained_r[chip] || state == 3'd0)
          && (!g_chip[chip].u_dchain.pend_r || state == 3'd0)
          && (chip == 0 || !(g_chip[chip].u_dchain.pin_r && g_chip[chip].u_dchain.prev_r));
      case (state)
        3'd1: if (bit_index > 5'd14 || elapsed + span_t'(bit_index) != span_t'(15)) chip_legal[chip] = 1'b0;
        3'd2: if (bit_index > 5'd15 || elapsed + span_t'(bit_index) + span_t'(35) > limit) chip_legal[chip] = 1'b0;
        3'd3: if (elapsed + span_t'(bit_index) + span_t'(3) > limit) chip_legal[chip] = 1'b0;
        3'd4: if (elapsed + span_t'(2) > limit) chip_legal[chip] = 1'b0;
        3'd5: if (elapsed + span_t'(1) > limit) chip_legal[chip] = 1'b0;
        3'd6: if (elapsed > limit) chip_legal[chip] = 1'b0;
        default: ;
      endcase
    end
  end

  always_comb begin
    if (hard_rst_n) begin
      q_chip_legal : assert (&chip_legal);
      q_one_token : assert ((holds_token & (holds_token - 1'b1)) == '0);
      q_busy : assert (chain_busy_r == |holds_token);
      q_first_input : assert (g_chip[0].u_dchain.pin_r == start_prev_r);
    end
  end
`else
  // Check the same in the simulator
  a_one_driver :
  assert property (@(posedge i_clk) disable iff (!hard_rst_n) $onehot0(oe))
  else $error("formal_dchain: two chips drive the line");

  for (genvar chip = 0; chip < CHIPS; chip++) begin : g_check
    a_token_bound :
    assert property (@(posedge i_clk) disable iff (!hard_rst_n)
        token[chip] |-> ##[1:SHORTEST + LIMIT_MAX] end_readout[chip])
    else $error("formal_dchain: chip %0d took the token and sent no end-readout", chip);

    a_end_after_token :
    assert property (@(posedge i_clk) disable iff (!hard_rst_n)
        end_readout[chip] |-> taken_r[chip] && waited_r[chip] <= bound)
    else $error("formal_dchain: chip %0d ended %0d edges after its token, limit %0d", chip,
                waited_r[chip], bound);

    a_map_header :
    assert property (@(posedge i_clk) disable iff (!hard_rst_n)
        head_offered[chip] |=> head_taken[chip] && sent_ncol[chip] == fifo_ncol_r[chip])
    else
      $error("formal_dchain: chip %0d left the map header at the FIFO read side at its token",
             chip);
  end
`endif

endmodule
