// Trigger-primitive link

module gr_tplink
  import gr_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_hard_rst_n,
    input  tp_ctrl_t                  i_ctrl,
    input  logic      [TP_BCID_W-1:0] i_bcid,
    output ts_t                       o_ts_gray,
    output tp_slot_t                  o_rd_slot,
    input  tp_entry_t                 i_rd_data,
    output word_t                     o_tp_data,
    output logic                      o_cnt_missing
);

  localparam int FILL_W = TP_LAT_W + 1;
  localparam int FILL_MAX = TP_LAT_MAX + TP_START_IDLE;

  typedef logic [TP_BCID_W-1:0] tp_bcid_t;
  typedef logic [FILL_W-1:0] fill_t;

  // Bunch count
  ts_t count_r;
  ts_t count_nxt;
  ts_t gray_r;

  // Link state
  logic run_r;
  logic start;
  fill_t fill_r;
  fill_t fill_nxt;
  ts_t last_r;
  ts_t last_nxt;
  ts_t described;
  ts_t ahead;
  logic describe;
  logic later;
  logic found;
  tp_word_t word;
  word_t word_nxt;
  word_t word_r;
  logic missing;

  // BCID history
  tp_bcid_t bcid_r[TP_SLOTS];
  tp_slot_t previous;

  // Count every bunch; only the hard reset restarts the count
  assign count_nxt = count_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_hard_rst_n) begin
      count_r <= '0;
      gray_r  <= '0;
    end else begin
      count_r <= count_nxt;
      gray_r  <= count_nxt ^ (count_nxt >> 1);
    end
  end

  // Keep the low BCID bits of the last bunches. gr_fcmd holds the BCID of the
  // previous bunch, so it is stored under the previous count.
  assign previous = tp_slot_t'(count_r - 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int slot = 0; slot < TP_SLOTS; slot++) begin
        bcid_r[slot] <= '0;
      end
    end else begin
      bcid_r[previous] <= i_bcid;
    end
  end

  // Work out the next bunch's word. i_ctrl is the setting in force from the
  // next bunch on, so a boundary acts in the bunch where the shadow changes.
  assign start = i_ctrl.enable && !run_r;
  assign ahead = count_nxt;
  assign described = ahead - ts_t'(i_ctrl.latency);

  always_comb begin
    fill_nxt = fill_r;
    if (start) begin
      fill_nxt = '0;
    end else if (fill_r != fill_t'(FILL_MAX)) begin
      fill_nxt = fill_r + 1'b1;
    end
  end

  assign describe = i_ctrl.enable && (fill_nxt >= fill_t'(i_ctrl.latency) + fill_t'(TP_START_IDLE));

  // Compare bunches across the count wrap
  function automatic logic is_later(ts_t bunch, ts_t reference);
    ts_t difference;
    difference = bunch - reference;
    return !difference[TS_W-1] && (difference != '0);
  endfunction

  assign later = is_later(described, last_r);
  assign found = i_rd_data.tag == described;

  // Read the entry of the described bunch through the crossing
  assign o_rd_slot = tp_slot_t'(described);

  // Choose the word
  always_comb begin
    word = '0;
    word.error = 1'b1;
    word.bcid = bcid_r[tp_slot_t'(described)];
    missing = 1'b0;
    if (describe && later) begin
      if (found) begin
        word.error = i_rd_data.error;
        word.code  = i_rd_data.code;
      end else begin
        missing = 1'b1;
      end
    end
  end

  assign word_nxt = describe ? word_t'(word) : TP_IDLE_WORD;

  // Remember the last bunch described; a start puts it just before the first one
  always_comb begin
    last_nxt = last_r;
    if (start) begin
      last_nxt = ahead + ts_t'(TP_START_IDLE - 1);
    end else if (describe && later) begin
      last_nxt = described;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r  <= 1'b0;
      fill_r <= '0;
      last_r <= '0;
      word_r <= TP_IDLE_WORD;
    end else begin
      run_r  <= i_ctrl.enable;
      fill_r <= fill_nxt;
      last_r <= last_nxt;
      word_r <= word_nxt;
    end
  end

  assign o_ts_gray = gray_r;
  assign o_tp_data = word_r;
  // Count only a word that leaves; a reset at the next edge replaces it with the idle word
  assign o_cnt_missing = missing && i_rst_n;

`ifndef SYNTHESIS
  // Bunch described by the word on the link, for the checks below
  logic checked_r;
  tp_lat_t latency_r;
  ts_t described_r;
  logic described_valid_r;
  logic data_r;
  ts_t tag_r;

  always_ff @(posedge i_clk) begin
    checked_r <= i_rst_n;
    latency_r <= i_ctrl.latency;
    described_r <= described;
    described_valid_r <= describe;
    data_r <= describe && later && found;
    tag_r <= i_rd_data.tag;
  end

  a_latency_clamped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ctrl.latency >= tp_lat_t'(TP_LAT_MIN));

  a_idle_while_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !run_r |-> o_tp_data == TP_IDLE_WORD);

  a_idle_while_filling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checked_r && fill_r < fill_t'(latency_r) + fill_t'(TP_START_IDLE) |-> o_tp_data == TP_IDLE_WORD);

  a_word_every_bunch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) checked_r |-> !$isunknown(o_tp_data));

  a_described_bunch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checked_r && described_valid_r |-> described_r == ts_t'(count_r - ts_t'(latency_r)));

  a_data_word_tagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checked_r && data_r |-> tag_r == described_r && o_tp_data != TP_IDLE_WORD);

  a_read_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_slot == tp_slot_t'(count_r + 1'b1 - ts_t'(i_ctrl.latency)));

  a_missing_is_error_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cnt_missing |=> o_tp_data[WORD_W-1] && o_tp_data[TP_CELLS*TP_CODE_W-1:0] == '0);
`endif

endmodule
