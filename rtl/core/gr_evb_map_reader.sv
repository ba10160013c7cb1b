// Train map reader

module gr_evb_map_reader
  import gr_pkg::*;
#(
    parameter int CHANNELS = TRAIN_CHANNELS,
    parameter int COLUMNS = TRAIN_COLUMNS,
    parameter int BUFFER_DEPTH = 4,
    localparam int SLOTS = CHANNELS * COLUMNS,
    localparam int DEPTH = SLOTS + COLUMNS,
    localparam int ADDR_W = $clog2(DEPTH),
    localparam int MAP_W = 2 + 2 * CODE_W,
    localparam int INDEX_W = $clog2(COLUMNS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,
    input logic i_drop,

    // Complete map from the writer, held until o_busy falls
    input  logic                                           i_start,
    input  logic          [CHAIN_NCOL_W-1:0]               i_ncol,
    input  chain_header_t                                  i_header,
    input  chain_eoe_t                                     i_eoe,
    input  logic          [     COLUMNS-1:0][CHANNELS-1:0] i_written,
    input  gain_mode_e                                     i_gain_mode,
    output logic                                           o_busy,

    // Map RAM port
    output logic              o_rd_take,
    output logic [ADDR_W-1:0] o_rd_addr,
    input  logic [ MAP_W-1:0] i_rd_data,

    // Uplink FIFO
    output logic o_u_valid,
    input  logic i_u_ready,
    output upw_t o_u_data
);

  localparam int BUF_INDEX_W = $clog2(BUFFER_DEPTH);

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [BUF_INDEX_W:0] count_t;

  // Record words in the order they leave
  typedef enum logic [2:0] {
    ITEM_NONE   = 3'd0,
    ITEM_HEADER = 3'd1,
    ITEM_EOE    = 3'd2,
    ITEM_BCID   = 3'd3,
    ITEM_TIME   = 3'd4,
    ITEM_CHARGE = 3'd5,
    ITEM_END    = 3'd6
  } item_e;

  localparam addr_t BCID_BASE = addr_t'(SLOTS);
  localparam ch_t LAST_CHANNEL = ch_t'(CHANNELS - 1);

  // Issue side
  logic busy_r;
  item_e item_r;
  item_e item_nxt;
  index_t index_r;
  index_t index_nxt;
  ch_t ch_r;
  ch_t ch_nxt;
  addr_t base_r;
  addr_t base_nxt;
  logic last_column;
  logic issue;
  logic issue_eof;

  // Drop of the map by the chain
  logic drop_prev_r;
  logic drop_rise;
  logic cut;

  // Words on their way through the RAM
  logic s1_valid_r;
  item_e s1_item_r;
  logic s1_eof_r;
  index_t s1_index_r;
  ch_t s1_ch_r;
  chmask_t s1_row;
  logic s2_valid_r;
  item_e s2_item_r;
  logic s2_eof_r;
  logic s2_written_r;
  map_word_t s2_word;
  chain_data_t s2_data;
  upw_t s2_out;

  // Buffer for the FIFO
  count_t count;
  count_t pending;
  logic pop;

  // ---------------------------------------------------------------------------
  // Issue

  assign last_column = index_r == index_t'(i_ncol - CHAIN_NCOL_W'(1));
  assign pending = count + count_t'(s1_valid_r) + count_t'(s2_valid_r);
  assign issue = (item_r != ITEM_NONE) && !i_abort && (pending < count_t'(BUFFER_DEPTH));
  assign issue_eof = ((item_r == ITEM_EOE) && (i_ncol == '0)) ||
      ((item_r == ITEM_CHARGE) && (ch_r == LAST_CHANNEL) && last_column) || (item_r == ITEM_END);
  assign o_rd_take = issue && (item_r inside {ITEM_BCID, ITEM_TIME, ITEM_CHARGE});
  assign o_rd_addr = (item_r == ITEM_BCID) ? BCID_BASE + addr_t'(index_r) : base_r + addr_t'(ch_r);

  // Cut the map at a rise of the drop, unless its own eof goes out in this cycle.
  // The word issued in the cycle of the rise still goes out, and no RAM read follows it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_prev_r <= 1'b0;
    end else begin
      drop_prev_r <= i_drop;
    end
  end

  assign drop_rise = i_drop && !drop_prev_r;
  assign cut = drop_rise && !(item_r inside {ITEM_NONE, ITEM_END}) && !(issue && issue_eof);

  // Step through header, end of event, BCID words, then time and charge words per column
  always_comb begin
    item_nxt  = item_r;
    index_nxt = index_r;
    ch_nxt    = ch_r;
    base_nxt  = base_r;
    if (i_start) begin
      item_nxt = ITEM_HEADER;
    end else if (issue) begin
      case (item_r)
        ITEM_HEADER: begin
          item_nxt = ITEM_EOE;
        end
        ITEM_EOE: begin
          item_nxt  = (i_ncol == '0) ? ITEM_NONE : ITEM_BCID;
          index_nxt = '0;
        end
        ITEM_BCID: begin
          index_nxt = index_r + index_t'(1);
          if (last_column) begin
            item_nxt  = ITEM_TIME;
            index_nxt = '0;
            ch_nxt    = '0;
            base_nxt  = '0;
          end
        end
        ITEM_TIME: begin
          ch_nxt = ch_r + ch_t'(1);
          if (ch_r == LAST_CHANNEL) begin
            item_nxt = ITEM_CHARGE;
            ch_nxt   = '0;
          end
        end
        ITEM_CHARGE: begin
          ch_nxt = ch_r + ch_t'(1);
          if (ch_r == LAST_CHANNEL) begin
            item_nxt  = last_column ? ITEM_NONE : ITEM_TIME;
            index_nxt = index_r + index_t'(1);
            ch_nxt    = '0;
            base_nxt  = base_r + addr_t'(CHANNELS);
          end
        end
        ITEM_END: begin
          item_nxt = ITEM_NONE;
        end
        default: begin
          item_nxt = ITEM_NONE;
        end
      endcase
    end
    if (cut) begin
      item_nxt = ITEM_END;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      item_r <= ITEM_NONE;
    end else begin
      item_r <= item_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    index_r <= index_nxt;
    ch_r <= ch_nxt;
    base_r <= base_nxt;
  end

  // Hold the map from the start until its eof has left
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      busy_r <= 1'b0;
    end else if (i_start) begin
      busy_r <= 1'b1;
    end else if (pop && o_u_data.eof) begin
      busy_r <= 1'b0;
    end
  end

  assign o_busy = busy_r;

  // ---------------------------------------------------------------------------
  // Follow each word through the RAM, looking up its written bit meanwhile

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= issue;
      s2_valid_r <= s1_valid_r;
    end
  end

  // Widen the row so that every channel number selects a bit
  assign s1_row = CH_MAX'(i_written[s1_index_r]);

  always_ff @(posedge i_clk) begin
    s1_item_r <= item_r;
    s1_eof_r <= issue_eof;
    s1_index_r <= index_r;
    s1_ch_r <= ch_r;
    s2_item_r <= s1_item_r;
    s2_eof_r <= s1_eof_r;
    s2_written_r <= s1_row[s1_ch_r];
  end

  // Format the word with the train's mode, zero for a slot the train did not write
  assign s2_word = map_word_t'(i_rd_data);

  always_comb begin
    s2_data = '{
        gain_mode: i_gain_mode,
        hit: s2_word.hit,
        gain: s2_word.gain,
        code: (s2_item_r == ITEM_TIME) ? s2_word.time_code : s2_word.charge
    };
    if (!s2_written_r) begin
      s2_data.hit  = 1'b0;
      s2_data.gain = 1'b0;
      s2_data.code = '0;
    end
    s2_out = '{sof: 1'b0, eof: s2_eof_r, data: word_t'(s2_data)};
    case (s2_item_r)
      ITEM_HEADER: s2_out = '{sof: 1'b1, eof: 1'b0, data: word_t'(i_header)};
      ITEM_EOE:    s2_out.data = word_t'(i_eoe);
      ITEM_BCID:   s2_out.data = word_t'(i_rd_data[$bits(chain_bcid_t)-1:0]);
      ITEM_END:    s2_out.data = '0;
      default:     ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Buffer the words for the FIFO

  assign pop = o_u_valid && i_u_ready;

  gr_evb_obuf #(
      .DEPTH(BUFFER_DEPTH)
  ) u_obuf (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_abort  (i_abort),
      .i_push   (s2_valid_r),
      .i_data   (s2_out),
      .o_count  (count),
      .o_u_valid(o_u_valid),
      .i_u_ready(i_u_ready),
      .o_u_data (o_u_data)
  );

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions

  initial begin
    if (BUFFER_DEPTH != (1 << BUF_INDEX_W))
      $fatal(1, "gr_evb_map_reader: BUFFER_DEPTH must be a power of two");
  end

  a_buffer_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending <= count_t'(BUFFER_DEPTH))
  else $error("gr_evb_map_reader: buffer overrun");

  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) i_start |-> !busy_r)
  else $error("gr_evb_map_reader: map started while the previous one is read");

  a_issue_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      item_r != ITEM_NONE |-> busy_r)
  else $error("gr_evb_map_reader: word issued outside a map");

  a_map_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) (busy_r && !i_start && $past(
      busy_r
  )) |-> $stable(
      {i_ncol, i_header, i_eoe, i_written, i_gain_mode}
  ))
  else $error("gr_evb_map_reader: map changed while it is read");

  a_map_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      busy_r |-> int'(i_ncol) <= COLUMNS)
  else $error("gr_evb_map_reader: map of %0d columns", i_ncol);

  a_slot_in_map :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      o_rd_take |-> int'(o_rd_addr) < DEPTH && (item_r == ITEM_BCID ||
                    (int'(ch_r) < CHANNELS && int'(index_r) < int'(i_ncol))))
  else $error("gr_evb_map_reader: read of slot %0d outside the map", o_rd_addr);

  // Mode field of every time and charge word, 0 in EXTERNAL
  /* verilator lint_off UNUSEDSIGNAL */
  chain_data_t sent_data;
  /* verilator lint_on UNUSEDSIGNAL */
  assign sent_data = chain_data_t'(s2_out.data[$bits(chain_data_t)-1:0]);

  a_word_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      (s2_valid_r && s2_item_r inside {ITEM_TIME, ITEM_CHARGE}) |->
      (sent_data.gain_mode == i_gain_mode))
  else $error("gr_evb_map_reader: data word without the train's mode");

  a_external_mode_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      (s2_valid_r && s2_item_r inside {ITEM_TIME, ITEM_CHARGE} && i_gain_mode == GAIN_MODE_EXTERNAL)
      |-> (sent_data.gain_mode == GAIN_MODE_EXTERNAL))
  else $error("gr_evb_map_reader: mode field not 0 in EXTERNAL");

  a_fifo_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      (o_u_valid && !i_u_ready) |=> (o_u_valid && $stable(
      o_u_data
  )))
  else $error("gr_evb_map_reader: uplink word dropped before it was taken");

  // Count the eof words of the map and note a cut
  logic [1:0] eofs_r;
  logic cut_taken_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || i_start) begin
      eofs_r <= '0;
      cut_taken_r <= 1'b0;
    end else begin
      if (issue && issue_eof && eofs_r != '1) eofs_r <= eofs_r + 2'd1;
      if (cut) cut_taken_r <= 1'b1;
    end
  end

  a_one_eof :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      (issue && issue_eof) |-> eofs_r == '0)
  else $error("gr_evb_map_reader: second eof issued for one map");

  a_eof_before_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      (pop && o_u_data.eof) |-> eofs_r == 2'd1)
  else $error("gr_evb_map_reader: map let go without exactly one eof");

  a_cut_ends_map :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      cut |=> item_r == ITEM_END)
  else $error("gr_evb_map_reader: drop of the map not taken");

  a_no_read_after_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      cut_taken_r |-> !o_rd_take && item_r inside {ITEM_NONE, ITEM_END})
  else $error("gr_evb_map_reader: map read on after its drop");

  a_end_word_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      (item_r == ITEM_END && count == '0) |-> issue)
  else $error("gr_evb_map_reader: end word held with an empty buffer");

  a_end_word_value :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      (s2_valid_r && s2_item_r == ITEM_END) |-> s2_out == upw_t'{sof: 1'b0, eof: 1'b1, data: '0})
  else $error("gr_evb_map_reader: end word %09h", s2_out);

  a_rise_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      (drop_rise && item_r == ITEM_NONE) |=> item_r != ITEM_END)
  else $error("gr_evb_map_reader: drop taken outside a map");
`endif

endmodule
