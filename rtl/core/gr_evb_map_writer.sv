// Train map writer

module gr_evb_map_writer
  import gr_pkg::*;
#(
    parameter int CHANNELS = TRAIN_CHANNELS,
    parameter int COLUMNS = TRAIN_COLUMNS,
    localparam int SLOTS = CHANNELS * COLUMNS,
    localparam int DEPTH = SLOTS + COLUMNS,
    localparam int ADDR_W = $clog2(DEPTH),
    localparam int MAP_W = 2 + 2 * CODE_W,
    localparam int INDEX_W = $clog2(COLUMNS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    // Core stream
    input  logic      i_c_valid,
    output logic      o_c_ready,
    input  core_ent_t i_c_data,

    // Map RAM port, held by the writer while the reader is idle
    input  logic              i_map_busy,
    output logic              o_wr_req,
    output logic [ADDR_W-1:0] o_wr_addr,
    output logic [ MAP_W-1:0] o_wr_data,

    // Complete map for the reader
    output logic                                           o_map_done,
    output logic          [CHAIN_NCOL_W-1:0]               o_ncol,
    output chain_header_t                                  o_header,
    output chain_eoe_t                                     o_eoe,
    output logic          [     COLUMNS-1:0][CHANNELS-1:0] o_written,
    output gain_mode_e                                     o_gain_mode,

    // Return FIFO
    output logic o_r_valid,
    input  logic i_r_ready,
    output ret_t o_r_data
);

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [MAP_HITCNT_W-1:0] hitcnt_t;

  typedef enum logic [1:0] {
    ST_IDLE = 2'd0,
    ST_MAP  = 2'd1,
    ST_END  = 2'd2
  } state_e;

  // BCID words sit above the channel slots
  localparam addr_t BCID_BASE = addr_t'(SLOTS);

  localparam int CHANNEL_W = $bits(core_channel_t);
  localparam int EVENT_W = $bits(ent_event_t);
  localparam int COLUMN_W = $bits(ent_column_t);
  localparam int CONFIG_W = $bits(ent_config_t);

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
  /* verilator lint_off UNUSEDSIGNAL */
  core_channel_t channel;
  ent_event_t event_entry;
  ent_column_t column_entry;
  ent_config_t config_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  // Gain mode of the last CONFIG entry and of the train in the map
  gain_mode_e config_mode_r;
  gain_mode_e map_mode_r;
  logic event_taken;

  // Train in progress
  state_e state_r;
  state_e state_nxt;
  ncol_t ncol_r;
  ncol_t ncol_nxt;
  ncol_t cols_left_r;
  ncol_t cols_left_nxt;
  train_num_t train_r;
  train_num_t train_nxt;
  logic saturated_r;
  logic saturated_nxt;
  logic soft_reset_r;
  logic soft_reset_nxt;
  logic conv_fault_r;
  logic conv_fault_nxt;
  logic ped_stale_r;
  logic ped_stale_nxt;
  hitcnt_t hits_r;
  hitcnt_t hits_nxt;

  // Column in progress
  logic col_open_r;
  logic col_open_nxt;
  col_t col_r;
  col_t col_nxt;
  index_t index_r;
  index_t index_nxt;
  addr_t base_r;
  addr_t base_nxt;

  // Slots written in this train
  logic [COLUMNS-1:0][CHANNELS-1:0] written_r;
  logic clear_written;
  logic mark_written;

  // Outputs
  logic ret_valid_r;
  logic ret_valid_nxt;
  ret_t ret_data_r;
  ret_t ret_data_nxt;
  logic ret_free;
  logic done_r;
  logic done_nxt;
  map_word_t map_word;
  chain_bcid_t bcid_word;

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
  assign config_entry = ent_config_t'(head.payload[CONFIG_W-1:0]);
  assign end_col = head.payload[COL_W-1:0];
  assign end_timeout = head.payload[COL_END_TIMEOUT];
  assign end_stuck = head.payload[COL_END_STUCK];
  assign end_stale = head.payload[COL_END_STALE];

  // Format the RAM words
  assign map_word = '{
          hit: channel.hit,
          gain: channel.gain,
          charge: channel.charge,
          time_code: channel.time_code
      };

  assign bcid_word = '{wrap: column_entry.wrap, bcid: column_entry.bcid};

  // ---------------------------------------------------------------------------
  // Entry processing

  assign ret_free = !ret_valid_r || i_r_ready;

  always_comb begin
    state_nxt = state_r;
    ncol_nxt = ncol_r;
    cols_left_nxt = cols_left_r;
    train_nxt = train_r;
    saturated_nxt = saturated_r;
    soft_reset_nxt = soft_reset_r;
    conv_fault_nxt = conv_fault_r;
    ped_stale_nxt = ped_stale_r;
    hits_nxt = hits_r;
    col_open_nxt = col_open_r;
    col_nxt = col_r;
    index_nxt = index_r;
    base_nxt = base_r;
    ret_valid_nxt = ret_valid_r && !i_r_ready;
    ret_data_nxt = ret_data_r;
    done_nxt = 1'b0;
    clear_written = 1'b0;
    mark_written = 1'b0;
    pop = 1'b0;
    o_wr_req = 1'b0;
    o_wr_addr = base_r + addr_t'(channel.ch);
    o_wr_data = MAP_W'(map_word);

    case (state_r)

      // Start a map once the reader has let go of the previous one. The reader
      // takes a map in the cycle after done_r, so done_r also holds the next back.
      ST_IDLE: begin
        if (head_valid) begin
          if (head_tag == CORE_EVENT) begin
            if (!i_map_busy && !done_r) begin
              pop = 1'b1;
              clear_written = 1'b1;
              ncol_nxt = event_entry.ncol;
              cols_left_nxt = event_entry.ncol;
              train_nxt = event_entry.evnum[TRAIN_NUM_W-1:0];
              saturated_nxt = event_entry.flags.data_lost;
              soft_reset_nxt = event_entry.flags.soft_reset;
              conv_fault_nxt = 1'b0;
              ped_stale_nxt = 1'b0;
              hits_nxt = '0;
              index_nxt = '0;
              base_nxt = '0;
              state_nxt = (event_entry.ncol == '0) ? ST_END : ST_MAP;
            end
          end else begin
            pop = 1'b1;
          end
        end
      end

      ST_MAP: begin
        if (head_valid) begin
          case (head_tag)

            // Store the column's BCID word
            CORE_COLUMN: begin
              pop = 1'b1;
              o_wr_req = 1'b1;
              o_wr_addr = BCID_BASE + addr_t'(index_r);
              o_wr_data = MAP_W'(bcid_word);
              col_open_nxt = 1'b1;
              col_nxt = column_entry.col;
            end

            // Store a channel slot, suppressed ones included
            CORE_CHANNEL: begin
              pop = 1'b1;
              o_wr_req = 1'b1;
              mark_written = 1'b1;
              hits_nxt = hits_r + hitcnt_t'(channel.hit);
              conv_fault_nxt = conv_fault_r || channel.timeout || channel.stuck;
              ped_stale_nxt = ped_stale_r || channel.ped_stale;
            end

            // Return the column and move to the next capture index
            CORE_COL_END: begin
              if (ret_free) begin
                pop = 1'b1;
                col_open_nxt = 1'b0;
                conv_fault_nxt = conv_fault_r || end_timeout || end_stuck;
                ped_stale_nxt = ped_stale_r || end_stale;
                ret_valid_nxt = 1'b1;
                ret_data_nxt = '{kind: RET_COLUMN, col: end_col};
                index_nxt = index_r + index_t'(1);
                base_nxt = base_r + addr_t'(CHANNELS);
                cols_left_nxt = cols_left_r - ncol_t'(1);
                if (cols_left_r == ncol_t'(1)) begin
                  state_nxt = ST_END;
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

      // Report the end of the train event and hand the map to the reader
      ST_END: begin
        if (ret_free) begin
          ret_valid_nxt = 1'b1;
          ret_data_nxt = '{kind: RET_EVENT_END, col: '0};
          done_nxt = 1'b1;
          state_nxt = ST_IDLE;
        end
      end

      default: begin
        state_nxt = ST_IDLE;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Registers

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      state_r <= ST_IDLE;
      col_open_r <= 1'b0;
      ret_valid_r <= 1'b0;
      done_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      col_open_r <= col_open_nxt;
      ret_valid_r <= ret_valid_nxt;
      done_r <= done_nxt;
    end
  end

  // Take the mode of each CONFIG entry and hold it with the next train's map. CONFIG
  // entries arrive only between trains. The modes are kept across an abort.
  assign event_taken = pop && (state_r == ST_IDLE) && (head_tag == CORE_EVENT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      config_mode_r <= CORE_CFG_RESET.gain_mode;
    end else if (pop && !i_abort && head_tag == CORE_CONFIG) begin
      config_mode_r <= config_entry.cfg.gain_mode;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      map_mode_r <= CORE_CFG_RESET.gain_mode;
    end else if (event_taken && !i_abort) begin
      map_mode_r <= config_mode_r;
    end
  end

  // Train and column fields
  always_ff @(posedge i_clk) begin
    ncol_r <= ncol_nxt;
    cols_left_r <= cols_left_nxt;
    train_r <= train_nxt;
    saturated_r <= saturated_nxt;
    soft_reset_r <= soft_reset_nxt;
    conv_fault_r <= conv_fault_nxt;
    ped_stale_r <= ped_stale_nxt;
    hits_r <= hits_nxt;
    col_r <= col_nxt;
    index_r <= index_nxt;
    base_r <= base_nxt;
    ret_data_r <= ret_data_nxt;
  end

  // Clear the written slots at each map start, so a slot the train leaves out reads as zero
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || clear_written) begin
      written_r <= '0;
    end else if (mark_written) begin
      written_r[index_r][channel.ch] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs

  assign o_map_done = done_r;
  assign o_ncol = CHAIN_NCOL_W'(ncol_r);
  assign o_header = '{marker: CHAIN_START_MARKER, ncol: CHAIN_NCOL_W'(ncol_r), chip_id: '0};
  assign o_eoe = '{
          marker: CHAIN_EOE_MARKER,
          conv_fault: conv_fault_r,
          ped_stale: ped_stale_r,
          truncated: 1'b0,
          no_map: 1'b0,
          soft_reset: soft_reset_r,
          saturated: saturated_r,
          hit_count: hits_r,
          train: train_r
      };
  assign o_written = written_r;
  assign o_gain_mode = map_mode_r;
  assign o_r_valid = ret_valid_r;
  assign o_r_data = ret_data_r;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions

  initial begin
    if (COLUMNS != (1 << INDEX_W)) $fatal(1, "gr_evb_map_writer: COLUMNS must be a power of two");
    if (COLUMNS >= (1 << CHAIN_NCOL_W)) $fatal(1, "gr_evb_map_writer: too many columns");
    if (CHANNELS > CH_MAX || MAP_W > $bits(upw_t)) $fatal(1, "gr_evb_map_writer: bad map size");
  end

  // Stream order of a train event
  a_event_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      (pop && state_r == ST_IDLE && head_tag == CORE_EVENT) |->
      int'(event_entry.ncol) <= COLUMNS)
  else $error("gr_evb_map_writer: train of %0d columns", event_entry.ncol);

  a_event_between_trains :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      (head_valid && state_r == ST_MAP) |-> head_tag != CORE_EVENT)
  else $error("gr_evb_map_writer: EVENT entry inside a train");

  a_column_inside_train :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      (head_valid && head_tag == CORE_COLUMN) |-> (state_r == ST_MAP && !col_open_r))
  else $error("gr_evb_map_writer: COLUMN entry outside a train or inside a column");

  a_column_last_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      (pop && state_r == ST_MAP && head_tag == CORE_COLUMN) |->
      (column_entry.last == (cols_left_r == ncol_t'(1))))
  else $error("gr_evb_map_writer: last flag of a COLUMN entry disagrees with the column count");

  a_channel_inside_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      (head_valid && head_tag == CORE_CHANNEL) |-> (state_r == ST_MAP && col_open_r))
  else $error("gr_evb_map_writer: CHANNEL entry outside a column");

  a_col_end_closes_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      (head_valid && head_tag == CORE_COL_END) |->
      (state_r == ST_MAP && col_open_r && end_col == col_r))
  else $error("gr_evb_map_writer: COL_END entry without its column");

  a_config_between_trains :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      (head_valid && state_r == ST_MAP) |-> head_tag != CORE_CONFIG)
  else $error("gr_evb_map_writer: CONFIG entry inside a train");

  // Map slot bounds
  a_slot_in_map :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      mark_written |-> (int'(channel.ch) < CHANNELS && int'(base_r) == int'(index_r) * CHANNELS))
  else $error("gr_evb_map_writer: channel %0d of column %0d outside the map", channel.ch, index_r);

  a_columns_in_map :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      state_r == ST_MAP |-> (cols_left_r != '0 &&
                             int'(index_r) + int'(cols_left_r) == int'(ncol_r)))
  else $error("gr_evb_map_writer: capture index %0d past the train", index_r);

  a_channel_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      mark_written |-> !written_r[index_r][channel.ch])
  else $error("gr_evb_map_writer: channel %0d written twice in one column", channel.ch);

  // Gain bit from the drained entry, and the train's mode held with its map
  /* verilator lint_off UNUSEDSIGNAL */
  map_word_t written_word;
  /* verilator lint_on UNUSEDSIGNAL */
  assign written_word = map_word_t'(o_wr_data);

  a_gain_from_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      mark_written |-> (written_word.gain == channel.gain))
  else $error("gr_evb_map_writer: map word with a gain bit other than the drained entry's");

  a_mode_with_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !event_taken |=> $stable(map_mode_r))
  else $error("gr_evb_map_writer: train mode changed without an EVENT entry");

  // The map and the reader never meet on the port
  a_write_while_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) o_wr_req |-> !i_map_busy)
  else $error("gr_evb_map_writer: map written while the reader holds it");

  a_done_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) done_nxt |-> !i_map_busy)
  else $error("gr_evb_map_writer: map handed over while the reader holds the previous one");

  // Return FIFO handshake
  a_ret_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      (o_r_valid && !i_r_ready) |=> (o_r_valid && $stable(
      o_r_data
  )))
  else $error("gr_evb_map_writer: return entry dropped before it was taken");
`endif

endmodule
