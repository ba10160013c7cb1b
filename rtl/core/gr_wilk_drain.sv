// Conversion drain and gain pick

module gr_wilk_drain
  import gr_pkg::*;
#(
    parameter int CHANNELS = 64
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    // Column settings
    input col_t             i_col,
    input chmask_t          i_enable,
    input chmask_t          i_hit,
    input chmask_t          i_gain,
    input logic       [2:0] i_shift,
    input gain_mode_e       i_mode,
    input logic             i_fine,

    // Capture banks
    input code_t   i_high_code   [CHANNELS],
    input chmask_t i_high_fired,
    input chmask_t i_high_timeout,
    input chmask_t i_high_stuck,
    input code_t   i_low_code    [CHANNELS],
    input chmask_t i_low_timeout,
    input chmask_t i_low_stuck,

    // Run timing from the sequencer
    input logic i_copy,
    input logic i_switch_clear,
    input logic i_switch_mark,
    input logic i_runs_end,

    // Drained channel
    input  logic         i_issue,
    input  ch_t          i_pick_ch,
    input  logic         i_end,
    input  logic         i_move,
    input  fine_rd_rsp_t i_stamp,
    input  logic         i_col_no_stamp,
    output core_ent_t    o_entry,

    // Counts
    output logic o_cnt_timeout,
    output logic o_cnt_stuck,
    output logic o_cnt_gain_low
);

  // Convert a Gray code to binary, each bit as its own XOR tree
  function automatic code_t gray_to_bin(code_t gray);
    code_t bin;
    for (int bit_index = 0; bit_index < CODE_W; bit_index++) begin
      bin[bit_index] = ^(gray >> bit_index);
    end
    return bin;
  endfunction

  // Charge results of the high gain, kept through the time run
  code_t hold_code_r[CHANNELS];
  chmask_t hold_timeout_r;
  chmask_t hold_stuck_r;

  // Pick and flags of every channel
  chmask_t under_switch_r;
  logic dual;
  chmask_t high_timeout;
  chmask_t high_stuck;
  chmask_t time_timeout;
  chmask_t time_stuck;
  chmask_t pick_low;
  chmask_t channel_gain;
  chmask_t channel_timeout;
  chmask_t channel_stuck;
  logic col_timeout;
  logic col_stuck;
  logic time_end_r;

  // Drained channel
  ch_t d0_ch_r;
  logic cnt_gain_low_r;

  // ---------------------------------------------------------------------------
  // Hold bank

  // Copy the charge results during the ramp reset of the time run
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_timeout_r <= '0;
      hold_stuck_r   <= '0;
    end else if (i_copy) begin
      hold_timeout_r <= i_high_timeout;
      hold_stuck_r   <= i_high_stuck;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_copy) begin
      hold_code_r <= i_high_code;
    end
  end

  // ---------------------------------------------------------------------------
  // Gain pick

  // Note which high-gain comparators fired below the switch level. The
  // sequencer marks the tick whose delayed count is the first code at or
  // above it, so a channel not yet fired then has such a code or times out,
  // and no code compare is needed in the drain.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      under_switch_r <= '0;
    end else if (i_switch_clear) begin
      under_switch_r <= '1;
    end else if (i_switch_mark) begin
      under_switch_r <= i_high_fired;
    end
  end

  // Take the high gain's charge flags from the capture bank when the column had no time run
  assign dual = (i_mode != GAIN_MODE_EXTERNAL);
  assign high_timeout = i_fine ? i_high_timeout : hold_timeout_r;
  assign high_stuck = i_fine ? i_high_stuck : hold_stuck_r;
  assign time_timeout = i_fine ? '0 : i_high_timeout;
  assign time_stuck = i_fine ? '0 : i_high_stuck;

  // Pick the low gain by the rule in AUTO and always in LOW
  always_comb begin
    case (i_mode)
      GAIN_MODE_AUTO: pick_low = high_timeout | ~under_switch_r;
      GAIN_MODE_LOW: pick_low = '1;
      default: pick_low = '0;
    endcase
  end

  // Flag each channel by its picked gain
  assign channel_gain = dual ? ~pick_low : i_gain;
  assign channel_timeout = time_timeout | (pick_low & i_low_timeout) | (~pick_low & high_timeout);
  assign channel_stuck = time_stuck | high_stuck | (dual ? i_low_stuck : '0);
  assign col_timeout = |(channel_timeout & i_enable);
  assign col_stuck = |(channel_stuck & i_enable);

  // Count the column's faults one cycle after its last run, once the last captures have landed
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      time_end_r <= 1'b0;
    end else begin
      time_end_r <= i_runs_end;
    end
  end

  assign o_cnt_timeout = time_end_r && i_rst_n && !i_abort && col_timeout;
  assign o_cnt_stuck   = time_end_r && i_rst_n && !i_abort && col_stuck;

  // ---------------------------------------------------------------------------
  // Drained channel

  // Hold the number of the channel in the drain stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      d0_ch_r <= '0;
    end else if (i_issue) begin
      d0_ch_r <= i_pick_ch;
    end
  end

  // Format a drained channel or the column end. Both gains are converted in
  // parallel and the pick only steers the two codes.
  always_comb begin
    core_channel_t channel_word;
    code_t high_bin;
    code_t low_bin;
    code_t time_bin;
    logic [PAYLOAD_W-1:0] end_payload;
    code_t hold_gray;
    code_t cap_gray;
    code_t low_gray;
    hold_gray = '0;
    cap_gray  = '0;
    low_gray  = '0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (int'(d0_ch_r) == channel) begin
        hold_gray = hold_code_r[channel];
        cap_gray  = i_high_code[channel];
        low_gray  = i_low_code[channel];
      end
    end

    // Take the charge from the capture bank and the time from the store in interpolator mode
    high_bin = gray_to_bin(i_fine ? cap_gray : hold_gray);
    low_bin = gray_to_bin(low_gray);
    time_bin = gray_to_bin(cap_gray);
    channel_word.ch = d0_ch_r;
    channel_word.hit = i_hit[d0_ch_r];
    channel_word.gain = channel_gain[d0_ch_r];
    channel_word.charge = (pick_low[d0_ch_r] ? low_bin : high_bin) << i_shift;
    channel_word.other_code = '0;
    if (dual) begin
      channel_word.other_code = (pick_low[d0_ch_r] ? high_bin : low_bin) << i_shift;
    end
    channel_word.time_code = time_bin << i_shift;
    if (i_fine) begin
      channel_word.time_code = (i_hit[d0_ch_r] && i_stamp.valid) ? i_stamp.stamp : FINE_NO_STAMP;
    end
    channel_word.timeout = channel_timeout[d0_ch_r];
    channel_word.stuck = channel_stuck[d0_ch_r];
    channel_word.ped_stale = 1'b0;
    end_payload = '0;
    end_payload[COL_W-1:0] = i_col;
    end_payload[COL_END_TIMEOUT] = col_timeout;
    end_payload[COL_END_STUCK] = col_stuck;
    end_payload[COL_END_NO_STAMP] = i_col_no_stamp;
    if (i_end) begin
      o_entry.tag = CORE_COL_END;
      o_entry.payload = end_payload;
    end else begin
      o_entry.tag = CORE_CHANNEL;
      o_entry.payload = PAYLOAD_W'(channel_word);
    end
  end

  // Count the channels that AUTO sent in low gain, with the entry's output register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      cnt_gain_low_r <= 1'b0;
    end else begin
      cnt_gain_low_r <= i_move && !i_end && (i_mode == GAIN_MODE_AUTO) && pick_low[d0_ch_r];
    end
  end

  assign o_cnt_gain_low = cnt_gain_low_r;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions

  // Read the drained channel's codes straight from the banks
  code_t check_high;
  code_t check_low;
  core_channel_t check_word;

  always_comb begin
    check_high = '0;
    check_low  = '0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (d0_ch_r == ch_t'(channel)) begin
        check_high = gray_to_bin(i_fine ? i_high_code[channel] : hold_code_r[channel]) << i_shift;
        check_low  = gray_to_bin(i_low_code[channel]) << i_shift;
      end
    end
  end

  assign check_word = o_entry.payload[$bits(core_channel_t)-1:0];

  logic unused_check;
  assign unused_check = ^{check_word.ch, check_word.hit, check_word.time_code, check_word.timeout,
                          check_word.stuck, check_word.ped_stale};

  a_picked_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) (i_move && !i_end && dual)
      |-> (check_word.charge == ((check_word.gain == GAIN_HIGH) ? check_high : check_low)) &&
      (check_word.other_code == ((check_word.gain == GAIN_HIGH) ? check_low : check_high)))
  else $error("gr_wilk_drain: channel %0d sent a code of the other gain", d0_ch_r);

  a_external_one_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) (i_move && !i_end && !dual)
      |-> (check_word.other_code == '0) && (check_word.gain == i_gain[d0_ch_r]) &&
      (check_word.charge == check_high))
  else $error("gr_wilk_drain: channel %0d in EXTERNAL apart from its gain bit", d0_ch_r);

  a_fixed_gain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      (i_move && !i_end && (i_mode == GAIN_MODE_HIGH || i_mode == GAIN_MODE_LOW))
      |-> (check_word.gain == (i_mode == GAIN_MODE_HIGH)))
  else $error("gr_wilk_drain: fixed gain mode sent the other gain");

  a_gain_low_auto :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) o_cnt_gain_low |-> $past(
      i_mode == GAIN_MODE_AUTO && check_word.gain == GAIN_LOW
  ))
  else $error("gr_wilk_drain: low-gain count without an AUTO low pick");
`endif

endmodule
