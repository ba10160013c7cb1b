// Event builder write side

module gr_evb_writer
  import gr_pkg::*;
#(
    parameter int CHANNELS = 64,
    parameter int DEPTH = DERAND_DEPTH,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    // Core stream
    input  logic      i_c_valid,
    output logic      o_c_ready,
    input  core_ent_t i_c_data,

    // Derandomizer port, granted unless the reader takes the next cycle
    input  logic              i_slot_free,
    output logic              o_wr_req,
    output logic [ADDR_W-1:0] o_wr_addr,
    output upw_t              o_wr_data,

    // Read side
    input  logic            i_rd_issue,
    output logic [ADDR_W:0] o_commit_ptr,

    // Return FIFO
    output logic o_r_valid,
    input  logic i_r_ready,
    output ret_t o_r_data,

    // Status
    output logic o_room,
    output logic o_derand_hw,
    output logic o_evt_built,
    output logic o_evt_truncated
);

  typedef logic [ADDR_W:0] ptr_t;
  typedef logic [ADDR_W:0] fill_t;
  typedef logic [HITCNT_W-1:0] hitcnt_t;
  typedef logic [6:0] kept_t;

  typedef enum logic [1:0] {
    ST_RUN   = 2'd0,
    ST_EOE   = 2'd1,
    ST_HEAD1 = 2'd2,
    ST_HEAD0 = 2'd3
  } state_e;

  // Frame words around the payload: two headers, end of event and CRC
  localparam int FRAME_OVERHEAD = 4;

  // Words stored per event outside the payload: two headers and end of event
  localparam int EVENT_RESERVE = 3;

  // o_room leaves space for a full column, a following event's reserve and
  // the entries still inside gr_ped when gr_wilk decides: about eight
  // entries, each reserving at most three words
  localparam int ROOM_MARGIN = 24;
  localparam int ROOM_WORDS = 1 + CHANNELS + EVENT_RESERVE + 1 + ROOM_MARGIN;

  localparam int CHANNEL_W = $bits(core_channel_t);
  localparam int EVENT_W = $bits(ent_event_t);
  localparam int COLUMN_W = $bits(ent_column_t);
  localparam int CONFIG_W = $bits(ent_config_t);

  localparam res_t RES_TOP = res_t'(RES_MAX - RES_MIN);

  // Input queue
  logic pop;
  core_ent_t head;
  logic head_valid;

  // Decoded head entry, of which each kind uses a few fields
  core_tag_e head_tag;
  col_t end_col;
  logic end_timeout;
  logic end_stuck;
  logic end_stale;
  logic end_no_stamp;
  /* verilator lint_off UNUSEDSIGNAL */
  core_channel_t channel;
  ent_event_t event_entry;
  ent_column_t column_entry;
  core_cfg_t config_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  // Settings
  wcnt_t payload_limit_r;
  wcnt_t payload_limit_nxt;
  wcnt_t high_water_r;
  wcnt_t high_water_nxt;
  res_t res_r;
  res_t res_nxt;
  time_src_e time_src_r;
  time_src_e time_src_nxt;
  gain_mode_e mode_r;
  gain_mode_e mode_nxt;

  // Event in progress
  state_e state_r;
  state_e state_nxt;
  logic open_r;
  logic open_nxt;
  logic [ADDR_W-1:0] base_r;
  logic [ADDR_W-1:0] base_nxt;
  evnum_t evnum_r;
  evnum_t evnum_nxt;
  bcid_t bcid_r;
  bcid_t bcid_nxt;
  flags_t flags_r;
  flags_t flags_nxt;
  ncol_t cols_left_r;
  ncol_t cols_left_nxt;
  wcnt_t left_r;
  wcnt_t left_nxt;
  wcnt_t wcount_r;
  wcnt_t wcount_nxt;
  hitcnt_t hits_r;
  hitcnt_t hits_nxt;

  // Column in progress
  logic col_open_r;
  logic col_open_nxt;
  logic col_keep_r;
  logic col_keep_nxt;
  logic [ADDR_W-1:0] col_addr_r;
  logic [ADDR_W-1:0] col_addr_nxt;
  col_t col_r;
  col_t col_nxt;
  offset_t offset_r;
  offset_t offset_nxt;
  kept_t kept_r;
  kept_t kept_nxt;

  // Ring pointers and fill
  ptr_t wr_ptr_r;
  ptr_t wr_ptr_nxt;
  ptr_t commit_r;
  ptr_t commit_nxt;
  fill_t used_r;
  fill_t used_nxt;
  logic [1:0] reserve;
  logic space_event;
  logic space_word;
  logic payload_room;

  // Outputs
  logic ret_valid_r;
  logic ret_valid_nxt;
  ret_t ret_data_r;
  ret_t ret_data_nxt;
  logic ret_free;
  logic built_nxt;
  logic built_r;
  logic truncated_r;
  logic room_r;
  logic high_r;

  // Frame words
  column_word_t column_word;
  header0_t header0;
  header1_t header1;
  eoe_word_t eoe_word;
  channel_word_t channel_word;
  flags_t flags_out;

  // ---------------------------------------------------------------------------
  // Input queue
  gr_evb_inq u_inq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_abort     (i_abort),
      .i_c_valid   (i_c_valid),
      .o_c_ready   (o_c_ready),
      .i_c_data    (i_c_data),
      .o_head_valid(head_valid),
      .o_head      (head),
      .i_pop       (pop)
  );

  // Decode the head entry
  assign head_tag = head.tag;
  assign channel = core_channel_t'(head.payload[CHANNEL_W-1:0]);
  assign event_entry = ent_event_t'(head.payload[EVENT_W-1:0]);
  assign column_entry = ent_column_t'(head.payload[COLUMN_W-1:0]);
  assign config_entry = core_cfg_t'(head.payload[CONFIG_W-1:0]);
  assign end_col = head.payload[COL_W-1:0];
  assign end_timeout = head.payload[COL_END_TIMEOUT];
  assign end_stuck = head.payload[COL_END_STUCK];
  assign end_stale = head.payload[COL_END_STALE];
  assign end_no_stamp = head.payload[COL_END_NO_STAMP];

  // ---------------------------------------------------------------------------
  // Entry processing

  // Check space: an event reserves its headers and end of event at once
  assign space_event = used_r <= fill_t'(DEPTH - EVENT_RESERVE);
  assign space_word = used_r <= fill_t'(DEPTH - 1);
  assign payload_room = left_r != '0;
  assign ret_free = !ret_valid_r || i_r_ready;

  always_comb begin
    state_nxt = state_r;
    payload_limit_nxt = payload_limit_r;
    high_water_nxt = high_water_r;
    res_nxt = res_r;
    time_src_nxt = time_src_r;
    mode_nxt = mode_r;
    open_nxt = open_r;
    base_nxt = base_r;
    evnum_nxt = evnum_r;
    bcid_nxt = bcid_r;
    flags_nxt = flags_r;
    cols_left_nxt = cols_left_r;
    left_nxt = left_r;
    wcount_nxt = wcount_r;
    hits_nxt = hits_r;
    col_open_nxt = col_open_r;
    col_keep_nxt = col_keep_r;
    col_addr_nxt = col_addr_r;
    col_nxt = col_r;
    offset_nxt = offset_r;
    kept_nxt = kept_r;
    wr_ptr_nxt = wr_ptr_r;
    commit_nxt = commit_r;
    reserve = 2'd0;
    ret_valid_nxt = ret_valid_r && !i_r_ready;
    ret_data_nxt = ret_data_r;
    built_nxt = 1'b0;
    pop = 1'b0;
    o_wr_req = 1'b0;
    o_wr_addr = wr_ptr_r[ADDR_W-1:0];
    o_wr_data = '0;

    case (state_r)
      ST_RUN: begin
        if (head_valid) begin
          case (head_tag)

            // Take settings for every later event
            CORE_CONFIG: begin
              pop = 1'b1;
              payload_limit_nxt = (config_entry.trunc_limit > wcnt_t'(FRAME_OVERHEAD)) ?
                  config_entry.trunc_limit - wcnt_t'(FRAME_OVERHEAD) : '0;
              high_water_nxt = config_entry.derand_high_water;
              res_nxt = (config_entry.res_code > RES_TOP) ? RES_TOP : config_entry.res_code;
              time_src_nxt = config_entry.time_src;
              mode_nxt = config_entry.gain_mode;
            end

            // Open an event and reserve its header slots
            CORE_EVENT: begin
              if (space_event) begin
                pop = 1'b1;
                reserve = 2'd3;
                open_nxt = 1'b1;
                base_nxt = wr_ptr_r[ADDR_W-1:0];
                wr_ptr_nxt = wr_ptr_r + ptr_t'(2);
                evnum_nxt = event_entry.evnum;
                bcid_nxt = event_entry.bcid;
                flags_nxt = event_entry.flags;
                flags_nxt.no_stamp = 1'b0;
                cols_left_nxt = event_entry.ncol;
                left_nxt = payload_limit_r;
                wcount_nxt = wcnt_t'(FRAME_OVERHEAD);
                hits_nxt = '0;
                if (event_entry.ncol == '0) begin
                  state_nxt = ST_EOE;
                end
              end
            end

            // Open a column and reserve its column word unless truncated
            CORE_COLUMN: begin
              if (!payload_room || space_word) begin
                pop = 1'b1;
                col_open_nxt = 1'b1;
                col_keep_nxt = payload_room;
                col_addr_nxt = wr_ptr_r[ADDR_W-1:0];
                col_nxt = column_entry.col;
                offset_nxt = column_entry.offset;
                kept_nxt = '0;
                if (payload_room) begin
                  reserve = 2'd1;
                  wr_ptr_nxt = wr_ptr_r + ptr_t'(1);
                  left_nxt = left_r - wcnt_t'(1);
                  wcount_nxt = wcount_r + wcnt_t'(1);
                end else begin
                  flags_nxt.truncated = 1'b1;
                end
              end
            end

            // Write a channel word, or drop it past the limit
            CORE_CHANNEL: begin
              if (col_keep_r && payload_room) begin
                if (space_word && i_slot_free) begin
                  pop = 1'b1;
                  o_wr_req = 1'b1;
                  o_wr_data = '{sof: 1'b0, eof: 1'b0, data: word_t'(channel_word)};
                  reserve = 2'd1;
                  wr_ptr_nxt = wr_ptr_r + ptr_t'(1);
                  left_nxt = left_r - wcnt_t'(1);
                  wcount_nxt = wcount_r + wcnt_t'(1);
                  kept_nxt = kept_r + kept_t'(1);
                  hits_nxt = hits_r + hitcnt_t'(channel.hit);
                end
              end else begin
                pop = 1'b1;
                flags_nxt.truncated = flags_r.truncated || col_open_r;
              end
              if (pop) begin
                flags_nxt.conv_timeout = flags_r.conv_timeout || channel.timeout;
                flags_nxt.conv_stuck = flags_r.conv_stuck || channel.stuck;
                flags_nxt.ped_stale = flags_r.ped_stale || channel.ped_stale;
              end
            end

            // Fill in the column word, return the column, close the event
            CORE_COL_END: begin
              if (ret_free && (!col_keep_r || i_slot_free)) begin
                pop = 1'b1;
                o_wr_req = col_keep_r;
                o_wr_addr = col_addr_r;
                o_wr_data = '{sof: 1'b0, eof: 1'b0, data: word_t'(column_word)};
                col_open_nxt = 1'b0;
                col_keep_nxt = 1'b0;
                flags_nxt.conv_timeout = flags_r.conv_timeout || end_timeout;
                flags_nxt.conv_stuck = flags_r.conv_stuck || end_stuck;
                flags_nxt.ped_stale = flags_r.ped_stale || end_stale;
                flags_nxt.no_stamp = flags_r.no_stamp || end_no_stamp;
                ret_valid_nxt = 1'b1;
                ret_data_nxt = '{kind: RET_COLUMN, col: end_col};
                if (open_r) begin
                  cols_left_nxt = cols_left_r - ncol_t'(1);
                  if (cols_left_r == ncol_t'(1)) begin
                    state_nxt = ST_EOE;
                  end
                end
              end
            end

            // Drop anything else
            default: begin
              pop = 1'b1;
            end
          endcase
        end
      end

      // Write the end-of-event word after the payload
      ST_EOE: begin
        if (i_slot_free) begin
          o_wr_req   = 1'b1;
          o_wr_data  = '{sof: 1'b0, eof: 1'b1, data: word_t'(eoe_word)};
          wr_ptr_nxt = wr_ptr_r + ptr_t'(1);
          state_nxt  = ST_HEAD1;
        end
      end

      // Write the second header into its slot
      ST_HEAD1: begin
        if (i_slot_free) begin
          o_wr_req  = 1'b1;
          o_wr_addr = base_r + ADDR_W'(1);
          o_wr_data = '{sof: 1'b0, eof: 1'b0, data: word_t'(header1)};
          state_nxt = ST_HEAD0;
        end
      end

      // Write the first header and hand the event to the reader
      ST_HEAD0: begin
        if (i_slot_free) begin
          o_wr_req   = 1'b1;
          o_wr_addr  = base_r;
          o_wr_data  = '{sof: 1'b1, eof: 1'b0, data: word_t'(header0)};
          commit_nxt = wr_ptr_r;
          open_nxt   = 1'b0;
          built_nxt  = 1'b1;
          state_nxt  = ST_RUN;
        end
      end

      default: begin
        state_nxt = ST_RUN;
      end
    endcase
  end

  // Count reserved and unread words
  assign used_nxt = used_r + fill_t'(reserve) - fill_t'(i_rd_issue);

  // ---------------------------------------------------------------------------
  // Frame words

  assign flags_out = '{
          no_stamp: flags_r.no_stamp,
          bcid_unknown: flags_r.bcid_unknown,
          ped_stale: flags_r.ped_stale,
          config_change: flags_r.config_change,
          soft_reset: flags_r.soft_reset,
          conv_stuck: flags_r.conv_stuck,
          conv_timeout: flags_r.conv_timeout,
          cmd_error: flags_r.cmd_error,
          truncated: flags_r.truncated,
          overflow: flags_r.overflow,
          data_lost: flags_r.data_lost
      };

  assign channel_word = '{
          ch: channel.ch,
          hit: channel.hit,
          gain: channel.gain,
          charge: channel.charge,
          time_code: channel.time_code
      };

  assign column_word = '{
          marker: COLUMN_MARKER,
          gain_mode: mode_r,
          reserved_hi: '0,
          col: col_r,
          reserved_mid: '0,
          offset: offset_r,
          reserved_lo: 1'b0,
          kept: kept_r
      };

  assign header0 = '{
          marker: HEADER_MARKER,
          time_src: time_src_r,
          res_code: res_r,
          evnum: evnum_r
      };

  assign header1 = '{bcid: bcid_r, flags: flags_out, wcount: wcount_r};

  assign eoe_word = '{
          marker: EOE_MARKER,
          hit_count: hits_r,
          truncated: flags_r.truncated,
          conv_error: flags_r.conv_timeout || flags_r.conv_stuck,
          data_lost: flags_r.data_lost,
          evnum: evnum_r[EOE_EVNUM_W-1:0]
      };

  // ---------------------------------------------------------------------------
  // Registers

  // Keep the settings across an abort, since no CONFIG entry repeats them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      payload_limit_r <= CORE_CFG_RESET.trunc_limit - wcnt_t'(FRAME_OVERHEAD);
      high_water_r <= CORE_CFG_RESET.derand_high_water;
      res_r <= CORE_CFG_RESET.res_code;
      time_src_r <= CORE_CFG_RESET.time_src;
      mode_r <= CORE_CFG_RESET.gain_mode;
    end else if (!i_abort) begin
      payload_limit_r <= payload_limit_nxt;
      high_water_r <= high_water_nxt;
      res_r <= res_nxt;
      time_src_r <= time_src_nxt;
      mode_r <= mode_nxt;
    end
  end

  // Drop the event in progress and every stored event on an abort
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      state_r <= ST_RUN;
      open_r <= 1'b0;
      col_open_r <= 1'b0;
      col_keep_r <= 1'b0;
      wr_ptr_r <= '0;
      commit_r <= '0;
      used_r <= '0;
      ret_valid_r <= 1'b0;
      built_r <= 1'b0;
      truncated_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      open_r <= open_nxt;
      col_open_r <= col_open_nxt;
      col_keep_r <= col_keep_nxt;
      wr_ptr_r <= wr_ptr_nxt;
      commit_r <= commit_nxt;
      used_r <= used_nxt;
      ret_valid_r <= ret_valid_nxt;
      built_r <= built_nxt;
      truncated_r <= built_nxt && flags_r.truncated;
    end
  end

  // Event and column fields
  always_ff @(posedge i_clk) begin
    base_r <= base_nxt;
    evnum_r <= evnum_nxt;
    bcid_r <= bcid_nxt;
    flags_r <= flags_nxt;
    cols_left_r <= cols_left_nxt;
    left_r <= left_nxt;
    wcount_r <= wcount_nxt;
    hits_r <= hits_nxt;
    col_addr_r <= col_addr_nxt;
    col_r <= col_nxt;
    offset_r <= offset_nxt;
    kept_r <= kept_nxt;
    ret_data_r <= ret_data_nxt;
  end

  // Flag room and high water from the fill
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      room_r <= 1'b0;
      high_r <= 1'b0;
    end else begin
      room_r <= used_r <= fill_t'(DEPTH - ROOM_WORDS);
      high_r <= used_r >= fill_t'(high_water_r);
    end
  end

  assign o_commit_ptr = commit_r;
  assign o_r_valid = ret_valid_r;
  assign o_r_data = ret_data_r;
  assign o_room = room_r;
  assign o_derand_hw = high_r;
  assign o_evt_built = built_r;
  assign o_evt_truncated = truncated_r;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions

  initial begin
    if (DEPTH != (1 << ADDR_W)) $fatal(1, "gr_evb_writer: DEPTH must be a power of two");
    if (DEPTH - ROOM_WORDS < 0) $fatal(1, "gr_evb_writer: derandomizer smaller than a column");
  end

  // Fill stays in range
  a_used_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used_r <= fill_t'(DEPTH))
  else $error("gr_evb_writer: derandomizer fill %0d above its depth", used_r);

  a_used_matches_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_RUN |-> used_r >= fill_t'(wr_ptr_r - commit_r))
  else $error("gr_evb_writer: fill below the words of the open event");

  a_commit_behind_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_t'(wr_ptr_r - commit_r) <= fill_t'(DEPTH))
  else $error("gr_evb_writer: write pointer more than the depth ahead of the commit pointer");

  // Stream order
  a_event_closed_before_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      (pop && head_tag == CORE_EVENT) |-> !open_r)
  else $error("gr_evb_writer: EVENT entry while an event is open");

  a_column_inside_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      (pop && head_tag == CORE_COLUMN) |-> (open_r && !col_open_r && cols_left_r != '0))
  else $error("gr_evb_writer: COLUMN entry outside an event");

  a_column_last_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      (pop && head_tag == CORE_COLUMN) |-> (column_entry.last == (cols_left_r == ncol_t'(1))))
  else $error("gr_evb_writer: last flag of a COLUMN entry disagrees with the column count");

  a_channel_inside_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      (pop && head_tag == CORE_CHANNEL) |-> col_open_r)
  else $error("gr_evb_writer: CHANNEL entry outside a column");

  a_col_end_closes_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      (pop && head_tag == CORE_COL_END) |-> (col_open_r && end_col == col_r))
  else $error("gr_evb_writer: COL_END entry without its column");

  a_no_stamp_fine_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      (pop && head_tag == CORE_COL_END && end_no_stamp) |-> time_src_r == TIME_SRC_FINE)
  else $error("gr_evb_writer: column without stamps under the Wilkinson time source");

  a_known_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      head_valid |-> head_tag inside {CORE_CONFIG, CORE_EVENT, CORE_COLUMN, CORE_CHANNEL,
                                      CORE_COL_END})
  else $error("gr_evb_writer: unknown stream tag %0d", head_tag);

  // Truncation keeps the event inside the frame limit
  a_wcount_in_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      open_r |-> (wcount_r <= payload_limit_r + wcnt_t'(FRAME_OVERHEAD)) ||
                 (payload_limit_r == '0 && wcount_r == wcnt_t'(FRAME_OVERHEAD)))
  else $error("gr_evb_writer: word count %0d past the limit", wcount_r);

  a_kept_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      col_open_r |-> kept_r <= kept_t'(CHANNELS))
  else $error("gr_evb_writer: kept count above the channel count");

  // Writes only with the port
  a_write_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) o_wr_req |-> i_slot_free)
  else $error("gr_evb_writer: write without the port");

  // Return FIFO handshake
  a_ret_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      (o_r_valid && !i_r_ready) |=> (o_r_valid && $stable(
      o_r_data
  )))
  else $error("gr_evb_writer: return entry dropped before it was taken");

  // Gain bit from the drained entry and mode field from the CONFIG entry
  /* verilator lint_off UNUSEDSIGNAL */
  channel_word_t written_channel;
  column_word_t  written_column;
  /* verilator lint_on UNUSEDSIGNAL */
  assign written_channel = channel_word_t'(o_wr_data.data);
  assign written_column  = column_word_t'(o_wr_data.data);

  a_gain_from_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      (o_wr_req && state_r == ST_RUN && head_tag == CORE_CHANNEL) |->
      (written_channel.gain == channel.gain))
  else $error("gr_evb_writer: channel word with a gain bit other than the drained entry's");

  a_column_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      (o_wr_req && state_r == ST_RUN && head_tag == CORE_COL_END) |->
      (written_column.gain_mode == mode_r))
  else $error("gr_evb_writer: column word without the mode of the CONFIG entry");

  a_external_mode_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      (o_wr_req && state_r == ST_RUN && head_tag == CORE_COL_END && mode_r == GAIN_MODE_EXTERNAL)
      |-> (written_column.gain_mode == GAIN_MODE_EXTERNAL))
  else $error("gr_evb_writer: mode field not 0 in EXTERNAL");

  a_built_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_evt_truncated |-> o_evt_built)
  else $error("gr_evb_writer: truncated pulse without an event");
`endif

endmodule
