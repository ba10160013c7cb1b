// Trigger-primitive link proof harness

module formal_tplink
  import gr_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_srst,
    input tp_ctrl_t             i_ctrl,
    input logic [TP_BCID_W-1:0] i_bcid,
    input tp_entry_t            i_rd_data,
    input ts_t                  i_watch
);

  typedef logic [6:0] steady_t;
  typedef logic [TP_BCID_W-1:0] tp_bcid_t;

  logic [1:0] edges_r = '0;
  logic hard_rst_n;
  logic rst_n;
  ts_t watch_r;

  word_t tp_data;
  logic cnt_missing;

  // Bunch count and the inputs of the last edge
  ts_t count_r;
  logic rst_at_r;
  logic enable_at_r;
  tp_lat_t latency_at_r;
  tp_entry_t entry_at_r;
  logic missing_at_r;
  steady_t steady_r;

  // BCID history slot of the watched bunch
  tp_bcid_t watch_bcid_r;
  tp_bcid_t watch_bcid_at_r;

  // Data word of the watched bunch sent
  logic watch_sent_r;

  tp_word_t word;
  ts_t described;
  logic is_idle;
  logic is_error_word;
  logic is_data;
  logic steady;

  // Hard reset for two edges
  always_ff @(posedge i_clk) if (edges_r != 2'd2) edges_r <= edges_r + 2'd1;

  assign hard_rst_n = edges_r == 2'd2;
  assign rst_n = hard_rst_n && !i_srst;

  gr_tplink u_link (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_hard_rst_n (hard_rst_n),
      .i_ctrl       (i_ctrl),
      .i_bcid       (i_bcid),
      .o_ts_gray    (),
      .o_rd_slot    (),
      .i_rd_data    (i_rd_data),
      .o_tp_data    (tp_data),
      .o_cnt_missing(cnt_missing)
  );

  // Count the bunches as the link does, from the hard reset on
  always_ff @(posedge i_clk) begin
    if (!hard_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_r + 1'b1;
    end
  end

  // Keep the inputs that the word of this bunch was chosen from
  always_ff @(posedge i_clk) begin
    watch_r <= i_watch;
    rst_at_r <= rst_n;
    enable_at_r <= i_ctrl.enable;
    latency_at_r <= i_ctrl.latency;
    entry_at_r <= i_rd_data;
    missing_at_r <= cnt_missing;
    watch_bcid_at_r <= watch_bcid_r;
  end

  // Count the edges since a reset, a disable or a latency change
  always_ff @(posedge i_clk) begin
    if (!rst_n || !i_ctrl.enable) begin
      steady_r <= '0;
    end else if (!enable_at_r || !rst_at_r || i_ctrl.latency != latency_at_r) begin
      steady_r <= steady_t'(1);
    end else if (steady_r != '1) begin
      steady_r <= steady_r + 1'b1;
    end
  end

  // Keep the BCID of the watched slot, given one bunch late and cleared by a reset
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      watch_bcid_r <= '0;
    end else if (tp_slot_t'(count_r - 1'b1) == tp_slot_t'(i_watch)) begin
      watch_bcid_r <= i_bcid;
    end
  end

  // Classify the word on the link
  assign word = tp_word_t'(tp_data);
  assign described = count_r - ts_t'(latency_at_r);
  assign is_idle = tp_data == TP_IDLE_WORD;
  assign is_error_word = word.error && word.code == '0;
  assign is_data = !is_idle && !is_error_word;
  assign steady = steady_r >= steady_t'(latency_at_r) + steady_t'(TP_START_IDLE + 1);

  // Note a data word of the watched bunch until the bunch leaves the latency range
  always_ff @(posedge i_clk) begin
    if (!hard_rst_n) begin
      watch_sent_r <= 1'b0;
    end else if (is_data && described == watch_r) begin
      watch_sent_r <= 1'b1;
    end else if (count_r - watch_r == ts_t'(TP_SLOTS)) begin
      watch_sent_r <= 1'b0;
    end
  end

`ifdef FORMAL
  // Keep the watched bunch constant and the latency in its clamped range. An entry never holds
  // four codes of 7F, because no sum compresses to exponent 15, so no data word equals the idle word.
  always_comb begin
    if (edges_r != '0) assume (i_watch == watch_r);
    assume (i_ctrl.latency >= tp_lat_t'(TP_LAT_MIN));
    assume (i_rd_data.code != '1);
  end

  always_comb begin
    if (hard_rst_n && rst_at_r) begin
      p_idle : assert (enable_at_r || is_idle);
      p_tagged : assert (!is_data || (entry_at_r.tag == described && word.error == entry_at_r.error
          && word.code == entry_at_r.code));
      p_bcid : assert (is_idle || tp_slot_t'(described) != tp_slot_t'(watch_r)
          || word.bcid == watch_bcid_at_r);
      p_once : assert (!(is_data && described == watch_r && watch_sent_r));
      p_steady : assert (!steady || (entry_at_r.tag == described ? (is_data || is_error_word)
          && word.error == entry_at_r.error && word.code == entry_at_r.code && !missing_at_r
          : is_error_word && missing_at_r));
    end
    if (hard_rst_n && !rst_at_r) begin
      p_reset_idle : assert (is_idle);
    end
  end

  // Strengthen the induction: the harness follows the count, the BCID slot and the run flag of the
  // link, the last bunch described stays within the latency range behind the count, and the fill
  // and the repeats after a latency change end within the steady count
  localparam int FILL_MAX = TP_LAT_MAX + TP_START_IDLE;

  function automatic logic is_later(ts_t bunch, ts_t reference);
    ts_t difference;
    difference = bunch - reference;
    return !difference[TS_W-1] && difference != '0;
  endfunction

  ts_t behind;
  ts_t watch_age;
  ts_t watch_lead;
  ts_t first_later;
  steady_t fill_least;

  assign behind = count_r + 1'b1 - u_link.last_r;
  assign watch_age = count_r - watch_r;
  assign watch_lead = u_link.last_r - watch_r;
  assign first_later = count_r + ts_t'(3) - ((steady_r > steady_t'(latency_at_r) + steady_t'(TP_START_IDLE))
      ? ts_t'(latency_at_r) + ts_t'(TP_START_IDLE) : ts_t'(steady_r));
  assign fill_least = (steady_r > steady_t'(FILL_MAX + 1)) ? steady_t'(FILL_MAX) : steady_r - 1'b1;

  always_comb begin
    if (edges_r != '0) begin
      q_follow : assert (edges_r != 2'd3 && count_r == u_link.count_r
          && watch_bcid_r == u_link.bcid_r[tp_slot_t'(watch_r)] && u_link.run_r == (rst_at_r && enable_at_r)
          && latency_at_r >= tp_lat_t'(TP_LAT_MIN) && int'(u_link.fill_r) <= FILL_MAX);
      q_behind : assert (!u_link.run_r || (behind <= ts_t'(u_link.fill_r) && behind <= ts_t'(TP_LAT_MAX + 1)));
      q_data_last : assert (!(rst_at_r && is_data) || u_link.last_r == described);
      q_steady : assert (steady_r == '0 || (rst_at_r && enable_at_r
          && steady_t'(u_link.fill_r) >= fill_least && is_later(first_later, u_link.last_r)));
      q_sent : assert (!watch_sent_r || (watch_age > ts_t'(TP_LAT_MIN) && watch_age <= ts_t'(TP_SLOTS)
          && (!u_link.run_r || watch_lead <= ts_t'(FILL_MAX))));
    end
  end
`else
  // Check the same in the simulator
  a_idle :
  assert property (@(posedge i_clk) disable iff (!hard_rst_n) rst_at_r && !enable_at_r |-> is_idle)
  else $error("formal_tplink: disabled link sent %h", tp_data);

  a_reset_idle :
  assert property (@(posedge i_clk) disable iff (!hard_rst_n) !rst_at_r |-> is_idle)
  else $error("formal_tplink: reset edge followed by %h", tp_data);

  a_tagged :
  assert property (@(posedge i_clk) disable iff (!hard_rst_n)
      rst_at_r && is_data |-> entry_at_r.tag == described && word.error == entry_at_r.error
      && word.code == entry_at_r.code)
  else $error("formal_tplink: data word %h for bunch %0d from an entry of tag %0d", tp_data, described,
              entry_at_r.tag);

  a_bcid :
  assert property (@(posedge i_clk) disable iff (!hard_rst_n)
      rst_at_r && !is_idle && tp_slot_t'(described) == tp_slot_t'(watch_r) |-> word.bcid == watch_bcid_at_r)
  else $error("formal_tplink: BCID %0d for bunch %0d, expected %0d", word.bcid, described, watch_bcid_at_r);

  a_once :
  assert property (@(posedge i_clk) disable iff (!hard_rst_n)
      rst_at_r && is_data && described == watch_r |-> !watch_sent_r)
  else $error("formal_tplink: bunch %0d described twice with data", described);

  a_steady :
  assert property (@(posedge i_clk) disable iff (!hard_rst_n)
      rst_at_r && steady |-> (entry_at_r.tag == described ? (is_data || is_error_word)
      && word.error == entry_at_r.error && word.code == entry_at_r.code && !missing_at_r
      : is_error_word && missing_at_r))
  else $error("formal_tplink: steady setting gave %h for bunch %0d from an entry of tag %0d", tp_data, described,
              entry_at_r.tag);
`endif

endmodule
