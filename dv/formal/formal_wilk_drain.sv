// Conversion drain and gain pick proof harness

module formal_wilk_drain
  import gr_pkg::*;
#(
    parameter int CHANNELS = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    input col_t             i_col,
    input chmask_t          i_enable,
    input chmask_t          i_hit,
    input chmask_t          i_gain,
    input logic       [2:0] i_shift,
    input gain_mode_e       i_mode,
    input logic             i_fine,

    input logic    [CHANNELS-1:0][CODE_W-1:0] i_high_code,
    input chmask_t                            i_high_fired,
    input chmask_t                            i_high_timeout,
    input chmask_t                            i_high_stuck,
    input logic    [CHANNELS-1:0][CODE_W-1:0] i_low_code,
    input chmask_t                            i_low_timeout,
    input chmask_t                            i_low_stuck,

    input logic i_copy,
    input logic i_switch_clear,
    input logic i_switch_mark,
    input logic i_runs_end,

    input logic         i_issue,
    input ch_t          i_pick_ch,
    input logic         i_end,
    input logic         i_move,
    input fine_rd_rsp_t i_stamp,
    input logic         i_col_no_stamp
);

  logic [1:0] edges_r = '0;
  logic started;
  logic rst_n;

  code_t high_code[CHANNELS];
  code_t low_code[CHANNELS];
  core_ent_t entry;
  logic cnt_timeout;
  logic cnt_stuck;
  logic cnt_gain_low;

  // Reference state, kept from the inputs alone
  code_t hold_ref[CHANNELS];
  logic copied_r;
  chmask_t hold_timeout_ref;
  chmask_t hold_stuck_ref;
  chmask_t under_ref;
  ch_t ch_ref;
  logic low_count_ref;

  // Expected channel word
  core_channel_t word;
  logic dual;
  code_t high_bin;
  code_t low_bin;
  logic high_timed_out;
  logic pick_low;
  logic gain_expected;
  logic timeout_expected;
  logic stuck_expected;
  logic code_known;
  logic hold_same;

  // Hold the drain in reset for the first two edges
  always_ff @(posedge i_clk) if (edges_r != 2'd2) edges_r <= edges_r + 2'd1;

  assign started = edges_r == 2'd2;
  assign rst_n   = started && i_rst_n;

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_code
    assign high_code[channel] = i_high_code[channel];
    assign low_code[channel]  = i_low_code[channel];
  end

  gr_wilk_drain #(
      .CHANNELS(CHANNELS)
  ) u_drain (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_abort       (i_abort),
      .i_col         (i_col),
      .i_enable      (i_enable),
      .i_hit         (i_hit),
      .i_gain        (i_gain),
      .i_shift       (i_shift),
      .i_mode        (i_mode),
      .i_fine        (i_fine),
      .i_high_code   (high_code),
      .i_high_fired  (i_high_fired),
      .i_high_timeout(i_high_timeout),
      .i_high_stuck  (i_high_stuck),
      .i_low_code    (low_code),
      .i_low_timeout (i_low_timeout),
      .i_low_stuck   (i_low_stuck),
      .i_copy        (i_copy),
      .i_switch_clear(i_switch_clear),
      .i_switch_mark (i_switch_mark),
      .i_runs_end    (i_runs_end),
      .i_issue       (i_issue),
      .i_pick_ch     (i_pick_ch),
      .i_end         (i_end),
      .i_move        (i_move),
      .i_stamp       (i_stamp),
      .i_col_no_stamp(i_col_no_stamp),
      .o_entry       (entry),
      .o_cnt_timeout (cnt_timeout),
      .o_cnt_stuck   (cnt_stuck),
      .o_cnt_gain_low(cnt_gain_low)
  );

  // Convert a Gray code to binary from the top bit down
  function automatic code_t gray_value(code_t gray);
    code_t value;
    value[CODE_W-1] = gray[CODE_W-1];
    for (int bit_index = CODE_W - 2; bit_index >= 0; bit_index--) begin
      value[bit_index] = value[bit_index+1] ^ gray[bit_index];
    end
    return value;
  endfunction

  // Follow the high-gain charge results copied for the time run
  always_ff @(posedge i_clk) begin
    if (i_copy) begin
      for (int channel = 0; channel < CHANNELS; channel++) hold_ref[channel] <= high_code[channel];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!started) begin
      copied_r <= 1'b0;
    end else if (i_copy) begin
      copied_r <= 1'b1;
    end
  end

  // Follow the flags, the channels fired below SWITCH, the drained channel and the low pick count
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      hold_timeout_ref <= '0;
      hold_stuck_ref <= '0;
      under_ref <= '0;
    end else begin
      if (i_copy) begin
        hold_timeout_ref <= i_high_timeout;
        hold_stuck_ref   <= i_high_stuck;
      end
      if (i_switch_clear) under_ref <= '1;
      else if (i_switch_mark) under_ref <= i_high_fired;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n || i_abort) begin
      ch_ref <= '0;
      low_count_ref <= 1'b0;
    end else begin
      if (i_issue) ch_ref <= i_pick_ch;
      low_count_ref <= i_move && !i_end && i_mode == GAIN_MODE_AUTO && word.gain == GAIN_LOW;
    end
  end

  // Expected pick, codes and flags of the drained channel
  always_comb begin
    dual = i_mode != GAIN_MODE_EXTERNAL;
    high_bin = '0;
    low_bin = '0;
    high_timed_out = 1'b0;
    code_known = 1'b0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (ch_ref == ch_t'(channel)) begin
        high_bin = gray_value(i_fine ? high_code[channel] : hold_ref[channel]);
        low_bin = gray_value(low_code[channel]);
        high_timed_out = i_fine ? i_high_timeout[ch_ref] : hold_timeout_ref[ch_ref];
        code_known = i_fine || copied_r;
      end
    end
    case (i_mode)
      GAIN_MODE_AUTO: pick_low = high_timed_out || !under_ref[ch_ref];
      GAIN_MODE_LOW: pick_low = 1'b1;
      default: pick_low = 1'b0;
    endcase
    gain_expected = dual ? !pick_low : i_gain[ch_ref];
    timeout_expected = (!i_fine && i_high_timeout[ch_ref]) || (pick_low ? i_low_timeout[ch_ref] : high_timed_out);
    stuck_expected = (!i_fine && i_high_stuck[ch_ref]) || (i_fine ? i_high_stuck[ch_ref] : hold_stuck_ref[ch_ref])
        || (dual && i_low_stuck[ch_ref]);
  end

  always_comb begin
    hold_same = 1'b1;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (hold_ref[channel] != u_drain.hold_code_r[channel]) hold_same = 1'b0;
    end
  end

  assign word = core_channel_t'(entry.payload[$bits(core_channel_t)-1:0]);

`ifdef FORMAL
  // Drain only channels that exist
  always_comb begin
    if (i_issue) assume (int'(i_pick_ch) < CHANNELS);
  end

  always_comb begin
    if (started && rst_n && !i_end) begin
      p_tag : assert (entry.tag == CORE_CHANNEL && word.ch == ch_ref);
      p_gain : assert (word.gain == gain_expected);
      p_code : assert (!code_known || word.charge == code_t'((pick_low ? low_bin : high_bin) << i_shift));
      p_other :
      assert (!code_known || word.other_code == (dual ? code_t'((pick_low ? high_bin : low_bin) << i_shift) : '0));
      p_flags : assert (word.timeout == timeout_expected && word.stuck == stuck_expected);
    end
    if (started) begin
      p_count : assert (cnt_gain_low == low_count_ref);
    end
  end

  // Strengthen the induction: the references follow the drain's own registers
  always_comb begin
    if (started) begin
      q_follow :
      assert (ch_ref == u_drain.d0_ch_r && under_ref == u_drain.under_switch_r
          && hold_timeout_ref == u_drain.hold_timeout_r && hold_stuck_ref == u_drain.hold_stuck_r
          && int'(ch_ref) < CHANNELS);
      q_hold : assert (!copied_r || hold_same);
    end
  end
`else
  // Check the same in the simulator
  a_tag :
  assert property (@(posedge i_clk) disable iff (!rst_n) !i_end |-> entry.tag == CORE_CHANNEL && word.ch == ch_ref)
  else $error("formal_wilk_drain: entry tag %0d for channel %0d", entry.tag, word.ch);

  a_gain :
  assert property (@(posedge i_clk) disable iff (!rst_n) !i_end |-> word.gain == gain_expected)
  else $error("formal_wilk_drain: pick of gain %0d, expected %0d", word.gain, gain_expected);

  a_code :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      !i_end && code_known |-> word.charge == code_t'((pick_low ? low_bin : high_bin) << i_shift))
  else $error("formal_wilk_drain: code %0d of the other bank", word.charge);

  a_other :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      !i_end && code_known |-> word.other_code == (dual ? code_t'((pick_low ? high_bin : low_bin) << i_shift) : '0))
  else $error("formal_wilk_drain: other code %0d", word.other_code);

  a_flags :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      !i_end |-> word.timeout == timeout_expected && word.stuck == stuck_expected)
  else
    $error(
        "formal_wilk_drain: flags %0d %0d, expected %0d %0d", word.timeout, word.stuck, timeout_expected, stuck_expected
    );

  a_count :
  assert property (@(posedge i_clk) disable iff (!started) cnt_gain_low == low_count_ref)
  else $error("formal_wilk_drain: low-gain count %0d, expected %0d", cnt_gain_low, low_count_ref);
`endif

  logic unused;
  assign unused = ^{cnt_timeout, cnt_stuck, i_enable, i_hit, i_col, i_stamp, i_col_no_stamp, i_runs_end};

endmodule
