// Stream writer

module gr_l1m_stream
  import gr_pkg::*;
#(
    parameter build_e BUILD = BUILD_CONT,
    parameter int COLUMNS = CONT_COLUMNS,
    parameter int NCOL_BITS = $clog2(MAX_MATCH + 1)
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_quiesce,
    input  logic                      i_sreset_done,
    input  logic                      i_accept_lost,
    input  logic                      i_accept_saved,
    output logic                      o_flag_accept,
    output logic                      o_flag_clear,
    input  logic                      i_head_valid,
    input  logic                      i_head_is_cfg,
    input  evnum_t                    i_head_evnum,
    input  bcid_t                     i_head_bcid,
    input  flags_t                    i_head_flags,
    input  logic      [NCOL_BITS-1:0] i_head_ncol,
    input  col_t                      i_head_cols   [MAX_MATCH],
    input  offset_t                   i_head_offsets[MAX_MATCH],
    input  core_cfg_t                 i_head_cfg,
    input  evnum_t                    i_head_ovf,
    input  logic                      i_ovf_valid,
    input  evnum_t                    i_ovf_evnum,
    input  bcid_t                     i_ovf_bcid,
    input  flags_t                    i_ovf_flags,
    input  col_t                      i_list_col,
    input  colmask_t                  i_list_members,
    output logic                      o_list_pop,
    output logic                      o_cut,
    output col_t                      o_rd_col,
    input  bcid_t                     i_rd_bcid,
    input  wrap_t                     i_rd_wrap,
    input  chmask_t                   i_rd_hit,
    input  chmask_t                   i_rd_gain,
    output logic                      o_s_valid,
    input  logic                      i_s_ready,
    output stream_t                   o_s_data,
    output logic                      o_pop,
    output logic                      o_ovf_pop,
    output logic                      o_unknown_pop,
    output logic                      o_sent_valid,
    output col_t                      o_sent_col,
    output colmask_t                  o_release
);

  localparam bit TRAIN = BUILD == BUILD_TRAIN;
  localparam int EVENT_COLUMNS = TRAIN ? COLUMNS : MAX_MATCH;
  localparam int TAKE_W = NCOL_BITS;
  localparam int INDEX_W = $clog2(EVENT_COLUMNS);
  localparam colmask_t BUILT = colmask_t'((64'd1 << COLUMNS) - 1);

  typedef logic [TAKE_W-1:0] take_t;
  typedef logic [INDEX_W-1:0] index_t;

  typedef enum logic [1:0] {
    PHASE_HEAD     = 2'd0,
    PHASE_COLUMN   = 2'd1,
    PHASE_OVERFLOW = 2'd2
  } phase_e;

  // Position inside the head entry
  phase_e phase_r;
  phase_e phase_nxt;
  index_t index_r;
  index_t index_nxt;
  evnum_t left_r;
  evnum_t left_nxt;

  // Flags and settings carried across entries
  logic resend_r;
  logic resend_nxt;
  logic soft_reset_r;
  logic soft_reset_nxt;
  logic lost_r;
  logic lost_nxt;
  logic owed_r;
  logic owed_nxt;
  logic queued_r;
  logic queued_nxt;
  core_cfg_t sent_cfg_r;
  evnum_t last_evnum_r;
  evnum_t last_evnum_nxt;

  // Entry selection
  logic head_cfg_unsent;
  logic send_resend;
  logic soft_reset_now;
  logic flag_move;
  logic owed_now;
  logic head_flag;
  logic record_flag;
  logic stored_write;
  logic have;
  logic write;
  logic event_write;
  logic unknown_record;
  logic last_column;
  col_t column;
  offset_t offset;
  stream_t entry;
  ent_event_t event_entry;
  ent_column_t column_entry;
  ent_config_t config_entry;
  logic finish;
  logic drop;
  colmask_t drop_mask;

  // Resend the settings after a clear unless a CONFIG entry is next anyway
  assign head_cfg_unsent = i_head_valid && (phase_r == PHASE_HEAD) && i_head_is_cfg;
  assign send_resend = resend_r && !head_cfg_unsent;

  // Place the soft-reset flag. After a handshake that numbered an accept the
  // flag moves to the next accept stored with its flags, because the queued
  // events are older than the lost ones. Otherwise the next event written
  // takes it, unless a later event already owes or holds it.
  assign flag_move = i_sreset_done && (lost_r || i_accept_lost);
  assign owed_now = owed_r || flag_move;
  assign soft_reset_now = !flag_move && (soft_reset_r || (i_sreset_done && !owed_r && !queued_r));
  assign head_flag = i_head_flags.soft_reset && !flag_move;
  assign record_flag = i_ovf_flags.soft_reset && !flag_move;

  // Pick the column being sent. A train event takes its columns from the
  // head of the pending list, in capture order.
  if (TRAIN) begin : g_train_column
    logic [MAX_MATCH-1:0] unused_offsets;

    assign column = i_list_col;
    assign offset = '0;

    for (genvar index = 0; index < MAX_MATCH; index++) begin : g_unused_offsets
      assign unused_offsets[index] = ^i_head_offsets[index];
    end
  end else begin : g_event_column
    assign column = i_head_cols[index_r];
    assign offset = i_head_offsets[index_r];

    logic unused_list;
    assign unused_list = ^i_list_col;
  end

  assign last_column = take_t'(index_r) + 1'b1 == i_head_ncol;
  assign o_rd_col = (phase_r == PHASE_COLUMN) ? column : '0;

  // Build the next entry
  always_comb begin
    have = 1'b0;
    entry = '0;
    event_entry = '0;
    column_entry = '0;
    config_entry = '0;
    if (send_resend) begin
      have = 1'b1;
      config_entry.cfg = sent_cfg_r;
      entry = '{tag: ENT_CONFIG, payload: config_entry};
    end else if (i_head_valid) begin
      have = 1'b1;
      case (phase_r)
        PHASE_HEAD: begin
          if (i_head_is_cfg) begin
            config_entry.cfg = i_head_cfg;
            entry = '{tag: ENT_CONFIG, payload: config_entry};
          end else begin
            event_entry.ncol = ncol_t'(i_head_ncol);
            event_entry.evnum = i_head_evnum;
            event_entry.bcid = i_head_bcid;
            event_entry.flags = i_head_flags;
            event_entry.flags.soft_reset = head_flag || soft_reset_now;
            entry = '{tag: ENT_EVENT, payload: event_entry};
          end
        end
        PHASE_COLUMN: begin
          column_entry.col = column;
          column_entry.bcid = i_rd_bcid;
          column_entry.wrap = i_rd_wrap;
          column_entry.offset = offset;
          column_entry.last = last_column;
          column_entry.hit = i_rd_hit;
          column_entry.gain = i_rd_gain;
          entry = '{tag: ENT_COLUMN, payload: column_entry};
        end
        default: begin
          if (i_ovf_valid) begin
            event_entry.evnum = i_ovf_evnum;
            event_entry.bcid = i_ovf_bcid;
            event_entry.flags = i_ovf_flags;
            event_entry.flags.soft_reset = record_flag || soft_reset_now;
          end else begin
            event_entry.evnum = last_evnum_r + 1'b1;
            event_entry.flags.overflow = 1'b1;
            event_entry.flags.bcid_unknown = 1'b1;
          end
          entry = '{tag: ENT_EVENT, payload: event_entry};
        end
      endcase
    end
  end

  assign o_s_valid = have && !i_quiesce;
  assign o_s_data = entry;
  assign write = o_s_valid && i_s_ready;
  assign event_write = write && (entry.tag == ENT_EVENT);

  // Carry the soft-reset flag on the next event written, other than a record
  // beyond the overflow FIFO, which has room for its two flags only
  assign unknown_record = (phase_r == PHASE_OVERFLOW) && !i_ovf_valid && !send_resend;

  // Drop the rest of an event cut by a clear of the stream.
  // Its EVENT entry is lost with the crossing, so its unsent columns are
  // released and only its overflow records are still sent. A train event is
  // dropped before its EVENT entry as well, because the handshake ends in
  // CONVERSION and loses the map.
  assign drop = i_quiesce && i_head_valid &&
      (phase_r == PHASE_COLUMN || (TRAIN && phase_r == PHASE_HEAD && !i_head_is_cfg));

  always_comb begin
    drop_mask = '0;
    if (TRAIN) begin
      if (drop) drop_mask = i_list_members;
    end else begin
      for (int index = 0; index < MAX_MATCH; index++) begin
        if (drop && index_t'(index) >= index_r && take_t'(index) < i_head_ncol)
          drop_mask = drop_mask | (colmask_t'(1) << i_head_cols[index]);
      end
    end
  end

  // Step through the head entry
  always_comb begin
    phase_nxt = phase_r;
    index_nxt = index_r;
    left_nxt = left_r;
    finish = 1'b0;
    o_pop = 1'b0;
    o_ovf_pop = 1'b0;
    o_unknown_pop = 1'b0;
    if (drop) begin
      finish = 1'b1;
    end else if (write && !send_resend) begin
      case (phase_r)
        PHASE_HEAD: begin
          if (!i_head_is_cfg && i_head_ncol != '0) begin
            phase_nxt = PHASE_COLUMN;
            index_nxt = '0;
          end else begin
            finish = 1'b1;
          end
        end
        PHASE_COLUMN: begin
          index_nxt = index_r + 1'b1;
          finish = last_column;
        end
        default: begin
          o_ovf_pop = i_ovf_valid;
          o_unknown_pop = !i_ovf_valid;
          left_nxt = left_r - 1'b1;
          if (left_r == evnum_t'(1)) begin
            phase_nxt = PHASE_HEAD;
            o_pop = 1'b1;
          end
        end
      endcase
    end

    // Go on to the overflow records of the entry, or to the next entry
    if (finish) begin
      if (i_head_ovf != '0) begin
        phase_nxt = PHASE_OVERFLOW;
        left_nxt  = i_head_ovf;
      end else begin
        phase_nxt = PHASE_HEAD;
        o_pop = 1'b1;
      end
    end
  end

  // Track the resend, the soft-reset flag and the last event number
  always_comb begin
    resend_nxt = resend_r;
    if (i_quiesce) begin
      resend_nxt = 1'b1;
    end else if (write && (send_resend || head_cfg_unsent)) begin
      resend_nxt = 1'b0;
    end
  end

  assign soft_reset_nxt = (event_write && !unknown_record) ? 1'b0 : soft_reset_now;
  assign last_evnum_nxt = event_write ? event_entry.evnum : last_evnum_r;

  // Follow the flag owed to an accept until its event is written
  assign stored_write = event_write && ((phase_r == PHASE_HEAD) ? head_flag : (i_ovf_valid && record_flag));
  assign lost_nxt = !i_sreset_done && (lost_r || i_accept_lost);
  assign owed_nxt = owed_now && !i_accept_saved;
  assign queued_nxt = (owed_now && i_accept_saved) || (queued_r && !flag_move && !stored_write);

  assign o_flag_accept = owed_now;
  assign o_flag_clear = flag_move;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= PHASE_HEAD;
      index_r <= '0;
      left_r <= '0;
      resend_r <= 1'b0;
      soft_reset_r <= 1'b0;
      lost_r <= 1'b0;
      owed_r <= 1'b0;
      queued_r <= 1'b0;
      last_evnum_r <= '0;
    end else begin
      phase_r <= phase_nxt;
      index_r <= index_nxt;
      left_r <= left_nxt;
      resend_r <= resend_nxt;
      soft_reset_r <= soft_reset_nxt;
      lost_r <= lost_nxt;
      owed_r <= owed_nxt;
      queued_r <= queued_nxt;
      last_evnum_r <= last_evnum_nxt;
    end
  end

  // Remember the settings last sent, for the resend
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_cfg_r <= CORE_CFG_RESET;
    end else if (write && entry.tag == ENT_CONFIG) begin
      sent_cfg_r <= config_entry.cfg;
    end
  end

  assign o_sent_valid = write && (entry.tag == ENT_COLUMN);
  assign o_sent_col = column;
  assign o_release = drop_mask & BUILT;
  assign o_list_pop = TRAIN && o_sent_valid;
  assign o_cut = drop;

`ifndef SYNTHESIS

  logic cfg_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_seen_r <= 1'b0;
    end else if (write && entry.tag == ENT_CONFIG) begin
      cfg_seen_r <= 1'b1;
    end
  end

  a_quiet_when_quiesced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_s_valid && i_quiesce))
  else $error("gr_l1m_stream: stream write while quiesced");

  a_config_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (write && !cfg_seen_r) |-> entry.tag == ENT_CONFIG)
  else $error("gr_l1m_stream: first entry after reset is not CONFIG");

  a_column_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_head_valid && !i_head_is_cfg) |-> i_head_ncol <= take_t'(EVENT_COLUMNS))
  else $error("gr_l1m_stream: event with more columns than the build allows");

  a_phase_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (phase_r != PHASE_HEAD) |-> i_head_valid && !(phase_r == PHASE_COLUMN && i_head_is_cfg))
  else $error("gr_l1m_stream: entry position without an entry");

  a_flag_one_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {soft_reset_r, owed_r, queued_r}
  ))
  else $error("gr_l1m_stream: soft-reset flag owed in more than one place");

  a_flag_stored_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stored_write |-> queued_r)
  else $error("gr_l1m_stream: stored soft-reset flag written without being owed");

  a_overflow_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (phase_r == PHASE_OVERFLOW) |-> left_r != '0)
  else $error("gr_l1m_stream: overflow phase with no record left");

`endif

endmodule
