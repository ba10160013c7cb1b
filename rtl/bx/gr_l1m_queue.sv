// Accept queue and overflow records

module gr_l1m_queue
  import gr_pkg::*;
#(
    parameter int NCOL_BITS = $clog2(MAX_MATCH + 1),
    parameter int AQ_SLOTS  = AQ_DEPTH,
    parameter int OVF_SLOTS = OVF_DEPTH
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_cfg_push,
    input  core_cfg_t                          i_cfg,
    input  logic                               i_accept,
    input  evnum_t                             i_evnum,
    input  bcid_t                              i_bcid,
    input  flags_t                             i_flags,
    input  logic      [         NCOL_BITS-1:0] i_ncol,
    input  col_t                               i_cols        [MAX_MATCH],
    input  offset_t                            i_offsets     [MAX_MATCH],
    input  logic                               i_pop,
    input  logic                               i_ovf_pop,
    input  logic                               i_unknown_pop,
    input  logic                               i_flag_clear,
    output logic                               o_overflow,
    output logic                               o_beyond,
    output logic      [$clog2(AQ_SLOTS+1)-1:0] o_count,
    output logic                               o_head_valid,
    output logic                               o_head_is_cfg,
    output evnum_t                             o_head_evnum,
    output bcid_t                              o_head_bcid,
    output flags_t                             o_head_flags,
    output logic      [         NCOL_BITS-1:0] o_head_ncol,
    output col_t                               o_head_cols   [MAX_MATCH],
    output offset_t                            o_head_offsets[MAX_MATCH],
    output core_cfg_t                          o_head_cfg,
    output evnum_t                             o_head_ovf,
    output logic                               o_ovf_valid,
    output evnum_t                             o_ovf_evnum,
    output bcid_t                              o_ovf_bcid,
    output flags_t                             o_ovf_flags
);

  localparam int PTR_W = $clog2(AQ_SLOTS);
  localparam int COUNT_W = $clog2(AQ_SLOTS + 1);
  localparam int OVF_PTR_W = $clog2(OVF_SLOTS);
  localparam int OVF_COUNT_W = $clog2(OVF_SLOTS + 1);
  localparam int SKIP_W = EVNUM_W;
  localparam int EVENT_INFO_W = EVNUM_W + BCID_W + FLAGS_W;
  localparam int INFO_W = (CORE_CFG_W > EVENT_INFO_W) ? CORE_CFG_W : EVENT_INFO_W;

  // Events may fill the queue up to this level, leaving one slot for a CONFIG entry
  localparam int EVENT_LIMIT = AQ_SLOTS - 1;

  localparam flags_t SOFT_RESET_FLAG = '{soft_reset: 1'b1, default: 1'b0};

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [OVF_PTR_W-1:0] ovf_ptr_t;
  typedef logic [OVF_COUNT_W-1:0] ovf_count_t;
  typedef logic [SKIP_W-1:0] skip_t;
  typedef logic [NCOL_BITS-1:0] take_t;
  typedef logic [INFO_W-1:0] info_t;

  // Queue entries in flops. The info word holds the CONFIG snapshot of a
  // CONFIG entry, or the event number, header BCID and flags of an event.
  logic is_cfg_r[AQ_SLOTS];
  info_t info_r[AQ_SLOTS];
  take_t ncol_r[AQ_SLOTS];
  col_t cols_r[AQ_SLOTS][MAX_MATCH];
  offset_t offsets_r[AQ_SLOTS][MAX_MATCH];
  evnum_t ovf_r[AQ_SLOTS];
  ptr_t head_r;
  ptr_t tail_r;
  count_t count_r;

  // Overflow FIFO and the records beyond it. Each stored record holds the
  // count of records beyond the FIFO that leave before it, and the records
  // beyond the FIFO behind the last stored one are counted apart.
  evnum_t rec_evnum_r[OVF_SLOTS];
  bcid_t rec_bcid_r[OVF_SLOTS];
  flags_t rec_flags_r[OVF_SLOTS];
  skip_t rec_skip_r[OVF_SLOTS];
  ovf_ptr_t rec_head_r;
  ovf_ptr_t rec_tail_r;
  ovf_count_t rec_count_r;
  skip_t unknown_r;
  logic skip_pop;
  logic tail_pop;
  skip_t unknown_left;

  // Push decisions
  ptr_t last;
  logic tail_is_cfg;
  logic replace;
  logic cfg_new;
  count_t count_with_cfg;
  logic overflow;
  logic event_new;
  ptr_t event_slot;
  logic store;
  flags_t event_flags;

  // Find the last entry and decide where a CONFIG entry goes.
  // A CONFIG entry with no accept since it replaces the previous one. In a
  // full queue the last entry is always a CONFIG entry, which is replaced
  // even if overflow records are counted on it.
  assign last = head_r + ptr_t'(count_r - 1'b1);
  assign tail_is_cfg = (count_r != '0) && is_cfg_r[last];
  assign replace = i_cfg_push && tail_is_cfg && !(i_pop && count_r == count_t'(1))
      && (ovf_r[last] == '0 || count_r == count_t'(AQ_SLOTS));
  assign cfg_new = i_cfg_push && !replace;
  assign count_with_cfg = count_r + count_t'(cfg_new);

  // Queue the accept or count it as an overflow record
  assign overflow = i_accept && (count_with_cfg >= count_t'(EVENT_LIMIT));
  assign event_new = i_accept && !overflow;
  assign event_slot = tail_r + ptr_t'(cfg_new);

  always_comb begin
    event_flags = i_flags;
    event_flags.overflow = overflow;
  end

  // Store the record while the overflow FIFO has room
  assign store = overflow && (rec_count_r < ovf_count_t'(OVF_SLOTS));

  // Update the queue pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      head_r  <= head_r + ptr_t'(i_pop);
      tail_r  <= tail_r + ptr_t'(cfg_new) + ptr_t'(event_new);
      count_r <= count_r + count_t'(cfg_new) + count_t'(event_new) - count_t'(i_pop);
    end
  end

  // Write the entries and count overflow records on the last one.
  // A clear of the soft-reset flags comes first, so that the event queued in
  // the same cycle keeps its own flag.
  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < AQ_SLOTS; slot++) begin
      if (i_flag_clear && !is_cfg_r[slot]) begin
        info_r[slot] <= info_r[slot] & ~info_t'(SOFT_RESET_FLAG);
      end
    end
    if (cfg_new) begin
      is_cfg_r[tail_r] <= 1'b1;
      info_r[tail_r]   <= info_t'(i_cfg);
      ovf_r[tail_r]    <= evnum_t'(overflow);
    end
    if (replace) begin
      info_r[last] <= info_t'(i_cfg);
    end
    if (overflow && !cfg_new) begin
      ovf_r[last] <= ovf_r[last] + 1'b1;
    end
    if (event_new) begin
      is_cfg_r[event_slot] <= 1'b0;
      info_r[event_slot]   <= info_t'({i_evnum, i_bcid, event_flags});
      ncol_r[event_slot]   <= i_ncol;
      cols_r[event_slot]   <= i_cols;
      offsets_r[event_slot] <= i_offsets;
      ovf_r[event_slot]    <= '0;
    end
  end

  // Take a record beyond the FIFO from the count of the oldest stored
  // record, or from those behind the last one when the FIFO is empty
  assign skip_pop = i_unknown_pop && (rec_count_r != '0);
  assign tail_pop = i_unknown_pop && (rec_count_r == '0);
  assign unknown_left = unknown_r - skip_t'(tail_pop);

  // Keep the overflow FIFO and the count of records beyond it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_head_r  <= '0;
      rec_tail_r  <= '0;
      rec_count_r <= '0;
      unknown_r   <= '0;
    end else begin
      rec_head_r  <= rec_head_r + ovf_ptr_t'(i_ovf_pop);
      rec_tail_r  <= rec_tail_r + ovf_ptr_t'(store);
      rec_count_r <= rec_count_r + ovf_count_t'(store) - ovf_count_t'(i_ovf_pop);
      if (store) begin
        unknown_r <= '0;
      end else begin
        unknown_r <= unknown_left + skip_t'(overflow);
      end
    end
  end

  // Write a stored record with the records beyond the FIFO ahead of it.
  // A store never meets a count step in one slot, because the FIFO is then
  // either empty or full.
  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < OVF_SLOTS; slot++) begin
      if (i_flag_clear) begin
        rec_flags_r[slot].soft_reset <= 1'b0;
      end
    end
    if (store) begin
      rec_evnum_r[rec_tail_r] <= i_evnum;
      rec_bcid_r[rec_tail_r]  <= i_bcid;
      rec_flags_r[rec_tail_r] <= event_flags;
      rec_skip_r[rec_tail_r]  <= unknown_left;
    end
    if (skip_pop) begin
      rec_skip_r[rec_head_r] <= rec_skip_r[rec_head_r] - 1'b1;
    end
  end

  // Present the head entry and the oldest stored record
  assign o_overflow = overflow;
  assign o_beyond = overflow && !store;
  assign o_count = count_r;
  assign o_head_valid = count_r != '0;
  assign o_head_is_cfg = is_cfg_r[head_r];
  assign {o_head_evnum, o_head_bcid, o_head_flags} = info_r[head_r][EVENT_INFO_W-1:0];
  assign o_head_cfg = core_cfg_t'(info_r[head_r][CORE_CFG_W-1:0]);
  assign o_head_ncol = ncol_r[head_r];
  assign o_head_cols = cols_r[head_r];
  assign o_head_offsets = offsets_r[head_r];
  assign o_head_ovf = ovf_r[head_r];
  assign o_ovf_valid = (rec_count_r != '0) && (rec_skip_r[rec_head_r] == '0);
  assign o_ovf_evnum = rec_evnum_r[rec_head_r];
  assign o_ovf_bcid = rec_bcid_r[rec_head_r];
  assign o_ovf_flags = rec_flags_r[rec_head_r];

`ifndef SYNTHESIS

  a_cfg_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cfg_new |-> count_r < count_t'(AQ_SLOTS))
  else $error("gr_l1m_queue: no slot for a CONFIG entry");

  a_full_ends_cfg :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (count_r == count_t'(AQ_SLOTS)) |-> tail_is_cfg)
  else $error("gr_l1m_queue: full queue without a CONFIG entry last");

  a_event_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) event_new |-> count_with_cfg < count_t'(EVENT_LIMIT))
  else $error("gr_l1m_queue: event queued into the reserved slot");

  a_overflow_has_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) overflow |-> (count_with_cfg != '0) && !(i_pop && count_r == count_t'(1) && !cfg_new))
  else $error("gr_l1m_queue: overflow record without a last entry");

  a_overflow_not_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (overflow && !cfg_new) |-> last != head_r)
  else $error("gr_l1m_queue: overflow record counted on the head entry");

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> count_r != '0)
  else $error("gr_l1m_queue: pop of an empty queue");

  a_record_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_ovf_pop && i_unknown_pop) && (!i_ovf_pop || o_ovf_valid)
          && (!i_unknown_pop || (!o_ovf_valid && (rec_count_r != '0 || unknown_r != '0))))
  else $error("gr_l1m_queue: overflow record taken out of order");

  a_record_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_beyond |-> rec_count_r == ovf_count_t'(OVF_SLOTS))
  else $error("gr_l1m_queue: record beyond the overflow FIFO while it has room");

  a_record_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rec_count_r <= ovf_count_t'(OVF_SLOTS))
  else $error("gr_l1m_queue: overflow FIFO count out of range");

  a_skip_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_beyond |-> unknown_r != '1)
  else $error("gr_l1m_queue: count of records beyond the overflow FIFO wraps");

  a_count_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (overflow && !cfg_new) |-> ovf_r[last] != '1)
  else $error("gr_l1m_queue: overflow count wraps");

  initial begin
    if ((1 << PTR_W) != AQ_SLOTS || (1 << OVF_PTR_W) != OVF_SLOTS)
      $fatal(1, "gr_l1m_queue: queue depths must be powers of two");
  end

`endif

endmodule
