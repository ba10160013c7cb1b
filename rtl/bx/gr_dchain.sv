// Chain readout

module gr_dchain
  import gr_pkg::*;
#(
    localparam int ELAPSED_W = 16,
    localparam int LOST_COUNT_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_hard_rst_n,

    // Chip and train
    input logic       [          7:0] i_chip_id,
    input logic                       i_start_readout,
    input logic                       i_map_valid,
    input logic                       i_map_lost,
    input train_num_t                 i_train_num,
    input logic       [ELAPSED_W-1:0] i_hold_limit,

    // Soft-reset handshake
    input logic i_hold,
    input logic i_cut,
    input logic i_sreset_done,

    // Uplink FIFO read side
    input  logic i_u_valid,
    output logic o_u_ready,
    input  upw_t i_u_data,

    // Chain line
    output logic o_dout,
    output logic o_dout_oe,
    output logic o_end_readout,

    // To the train sequencer and the counters
    output logic                    o_token,
    output logic                    o_token_wrong,
    output logic                    o_idle,
    output logic                    o_dropping,
    output logic                    o_cnt_trunc,
    output logic                    o_cnt_lost_valid,
    output logic [LOST_COUNT_W-1:0] o_cnt_lost_count
);

  typedef enum logic [2:0] {
    ST_IDLE    = 3'd0,
    ST_HEAD    = 3'd1,
    ST_MAP     = 3'd2,
    ST_EOE     = 3'd3,
    ST_RELEASE = 3'd4,
    ST_PASS    = 3'd5,
    ST_END     = 3'd6
  } state_e;

  localparam int BIT_W = 5;
  localparam int WORDS_W = 11;
  localparam int WORDS_PER_COLUMN = 1 + 2 * TRAIN_CHANNELS;
  localparam logic [BIT_W-1:0] WORD_MSB = BIT_W'(CHAIN_WORD_W - 1);
  localparam logic [BIT_W-1:0] EOE_MSB = BIT_W'(CHAIN_EOE_W - 1);
  localparam logic [BIT_W-1:0] NCOL_LSB = BIT_W'(8);

  // A map word that starts at elapsed + 2 ends its record at elapsed + 2 +
  // 16 + 32 + 1 with the end-readout pulse
  localparam int FIT_MARGIN = 2 + CHAIN_WORD_W + CHAIN_EOE_W + 1;
  localparam int SHORTEST = CHAIN_WORD_W + CHAIN_EOE_W + 2;

  // Token input
  logic pin_r;
  logic prev_r;
  logic pend_r;
  logic pend_nxt;
  logic rise;
  logic holding;
  logic want;
  logic start;
  logic token_wrong_r;

  // Record
  state_e state_r;
  state_e state_nxt;
  logic [BIT_W-1:0] bit_r;
  logic [BIT_W-1:0] bit_nxt;
  logic [CHAIN_EOE_W-1:0] word_r;
  logic [CHAIN_EOE_W-1:0] word_nxt;
  logic [ELAPSED_W-1:0] elapsed_r;
  logic [ELAPSED_W-1:0] elapsed_nxt;
  logic [WORDS_W-1:0] total_r;
  logic [WORDS_W-1:0] total_nxt;
  logic [WORDS_W-1:0] sent_r;
  logic [WORDS_W-1:0] sent_nxt;
  chain_eoe_t eoe_r;
  chain_eoe_t eoe_nxt;
  logic head_r;
  logic head_nxt;
  logic eoe_got_r;
  logic eoe_got_nxt;
  logic eof_r;
  logic eof_nxt;
  logic nomap_r;
  logic nomap_nxt;
  logic closed_r;
  logic closed_nxt;
  logic soft_r;
  logic soft_nxt;
  logic trunc_r;
  logic trunc_nxt;
  logic drop_r;
  logic drop_nxt;
  logic drop_head_r;
  logic drop_head_nxt;
  logic cleared_r;
  logic dout_r;
  logic dout_nxt;
  logic oe_r;
  logic oe_nxt;
  logic end_r;
  logic cnt_trunc_r;
  logic cnt_lost_r;

  // Decisions
  logic sending;
  logic pop;
  logic take;
  logic at_last_bit;
  logic more_words;
  logic fits;
  logic [ELAPSED_W:0] limit;
  logic [WORDS_W-1:0] columns_words;
  logic [CHAIN_NCOL_W-1:0] fifo_ncol;
  chain_header_t header;
  chain_eoe_t eoe_word;
  logic trunc_now;
  logic late_head;

  // ---------------------------------------------------------------------------
  // Token

  // Keep a token that arrives during a soft reset until the handshake ends
  assign rise = pin_r && !prev_r;
  assign holding = pend_r || state_r != ST_IDLE;
  assign want = pend_r || (rise && state_r == ST_IDLE);
  assign start = want && i_rst_n && !i_hold && !i_cut && !i_sreset_done;
  assign pend_nxt = want && !start;

  always_ff @(posedge i_clk) begin
    if (!i_hard_rst_n) begin
      pin_r <= 1'b0;
      prev_r <= 1'b0;
      pend_r <= 1'b0;
      token_wrong_r <= 1'b0;
    end else begin
      pin_r <= i_start_readout;
      prev_r <= pin_r;
      pend_r <= pend_nxt;
      token_wrong_r <= rise && holding;
    end
  end

  // ---------------------------------------------------------------------------
  // Record

  assign sending = state_r == ST_HEAD || state_r == ST_MAP || state_r == ST_EOE;
  assign at_last_bit = bit_r == '0;
  assign fifo_ncol = i_u_data.data[CHAIN_WORD_W-4-:CHAIN_NCOL_W];

  // Words of the map behind the header and the end of event
  assign columns_words = WORDS_W'(fifo_ncol) * WORDS_W'(WORDS_PER_COLUMN);

  // Clamp the limit so that header and end of event always go out
  assign limit = (i_hold_limit < ELAPSED_W'(SHORTEST)) ? (ELAPSED_W + 1)'(SHORTEST) :
      {1'b0, i_hold_limit};
  assign fits = ({1'b0, elapsed_r} + (ELAPSED_W + 1)'(FIT_MARGIN)) <= limit;

  assign header = '{marker: CHAIN_START_MARKER, ncol: '0, chip_id: i_chip_id};

  // A header read while the cut map's own header is still to come is that late header
  assign late_head = drop_r && !drop_head_r;

  // Truncated when map words of a map record stay unsent
  assign trunc_now = !nomap_r && (!head_r || sent_nxt < total_r);

  always_comb begin
    eoe_word = eoe_r;
    if (nomap_r || !eoe_got_r) begin
      eoe_word = '{
          marker: CHAIN_EOE_MARKER,
          conv_fault: 1'b0,
          ped_stale: 1'b0,
          truncated: 1'b0,
          no_map: nomap_r,
          soft_reset: 1'b0,
          saturated: 1'b0,
          hit_count: '0,
          train: i_train_num
      };
    end
    eoe_word.truncated  = trunc_now;
    eoe_word.soft_reset = eoe_word.soft_reset || soft_nxt;
  end

  always_comb begin
    state_nxt = state_r;
    bit_nxt = bit_r;
    word_nxt = word_r;
    elapsed_nxt = elapsed_r;
    total_nxt = total_r;
    sent_nxt = sent_r;
    eoe_nxt = eoe_r;
    head_nxt = head_r;
    eoe_got_nxt = eoe_got_r;
    eof_nxt = eof_r;
    nomap_nxt = nomap_r;
    closed_nxt = closed_r;
    soft_nxt = soft_r;
    trunc_nxt = trunc_r;
    drop_nxt = drop_r;
    drop_head_nxt = drop_head_r;
    dout_nxt = 1'b0;
    oe_nxt = 1'b0;
    pop = 1'b0;
    more_words = 1'b0;

    // Close the record at once for a soft reset of either domain
    if ((state_r == ST_HEAD || state_r == ST_MAP) && (i_hold || i_cut)) begin
      closed_nxt = 1'b1;
      soft_nxt   = 1'b1;
    end

    // Header and end of event from the FIFO
    take = i_u_valid && !i_hold && !i_cut && !closed_nxt;

    case (state_r)

      // Take the token and send the first header bit
      ST_IDLE: begin
        if (start) begin
          state_nxt = ST_HEAD;
          bit_nxt = WORD_MSB - BIT_W'(1);
          word_nxt = CHAIN_EOE_W'(header);
          elapsed_nxt = ELAPSED_W'(1);
          total_nxt = '0;
          sent_nxt = '0;
          head_nxt = 1'b0;
          eoe_got_nxt = 1'b0;
          eof_nxt = 1'b0;
          nomap_nxt = !i_map_valid;
          closed_nxt = 1'b0;
          soft_nxt = !i_map_valid && i_map_lost;
          trunc_nxt = 1'b0;
          dout_nxt = header.marker[2];
          oe_nxt = 1'b1;
          if (i_map_valid && i_u_valid && i_u_data.sof && !late_head) begin
            pop = 1'b1;
            head_nxt = 1'b1;
            total_nxt = columns_words;
            eof_nxt = i_u_data.eof;
            word_nxt[CHAIN_WORD_W-4-:CHAIN_NCOL_W] = fifo_ncol;
          end
        end
      end

      // Send the current word; at its last bit load the next one
      ST_HEAD, ST_MAP, ST_EOE: begin
        dout_nxt = word_r[bit_r];
        oe_nxt = 1'b1;
        elapsed_nxt = (elapsed_r == '1) ? elapsed_r : elapsed_r + ELAPSED_W'(1);
        bit_nxt = bit_r - BIT_W'(1);

        // The header word may arrive until its column count goes out
        if (!nomap_r && take) begin
          if (state_r == ST_HEAD && !head_r && !late_head && bit_r > NCOL_LSB + BIT_W'(4) &&
              i_u_data.sof) begin
            pop = 1'b1;
            head_nxt = 1'b1;
            total_nxt = columns_words;
            eof_nxt = i_u_data.eof;
            word_nxt[CHAIN_WORD_W-4-:CHAIN_NCOL_W] = fifo_ncol;
          end else if (head_r && !eoe_got_r && !i_u_data.sof) begin
            pop = 1'b1;
            eoe_got_nxt = 1'b1;
            eoe_nxt = chain_eoe_t'(i_u_data.data);
            eof_nxt = i_u_data.eof;
          end
        end
        if (state_r == ST_HEAD && !head_nxt && bit_r == NCOL_LSB + BIT_W'(4)) begin
          closed_nxt = 1'b1;
        end

        if (at_last_bit) begin
          if (state_r == ST_EOE) begin
            state_nxt = ST_RELEASE;
          end else begin
            more_words = !nomap_r && !closed_nxt && head_nxt && (sent_r < total_nxt);
            if (more_words && !fits) begin
              closed_nxt = 1'b1;
            end else if (more_words && eoe_got_r && !pop && take && !i_u_data.sof) begin
              pop = 1'b1;
              state_nxt = ST_MAP;
              bit_nxt = WORD_MSB;
              word_nxt = CHAIN_EOE_W'(i_u_data.data[CHAIN_WORD_W-1:0]);
              sent_nxt = sent_r + WORDS_W'(1);
              eof_nxt = i_u_data.eof;
            end else if (more_words) begin
              closed_nxt = 1'b1;
            end
            if (state_nxt != ST_MAP || sent_nxt == sent_r) begin
              state_nxt = ST_EOE;
              bit_nxt   = EOE_MSB;
              word_nxt  = eoe_word;
              trunc_nxt = trunc_now;
            end
          end
        end
      end

      // Release the line after the last bit and start dropping a cut map.
      // A drop still in progress goes on, because only a no-map record can
      // start during it. A FIFO clear seen during the record has already
      // removed the rest of the map, and a drop then would take the next one.
      ST_RELEASE: begin
        elapsed_nxt = elapsed_r + ELAPSED_W'(1);
        state_nxt   = ST_PASS;
        if (!drop_r) begin
          drop_nxt = !nomap_r && !eof_r && !i_cut && !cleared_r;
          drop_head_nxt = head_r;
        end
      end

      // Pass the token one cycle after the release
      ST_PASS: begin
        elapsed_nxt = elapsed_r + ELAPSED_W'(1);
        state_nxt   = ST_END;
      end

      ST_END: begin
        state_nxt = ST_IDLE;
      end

      default: begin
        state_nxt = ST_IDLE;
      end
    endcase

    // Drop the rest of a cut record up to its end of event, with its header
    // if that came too late; a second header belongs to the next map
    if (drop_r && !pop && i_u_valid && !i_cut && !(drop_head_r && i_u_data.sof)) begin
      pop = 1'b1;
      drop_head_nxt = drop_head_r || i_u_data.sof;
      if (i_u_data.eof) begin
        drop_nxt = 1'b0;
      end
    end
    if (drop_r && (i_cut || (i_u_valid && drop_head_r && i_u_data.sof))) begin
      drop_nxt = 1'b0;
    end
  end

  assign o_u_ready = pop && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      bit_r <= '0;
      elapsed_r <= '0;
      total_r <= '0;
      sent_r <= '0;
      head_r <= 1'b0;
      eoe_got_r <= 1'b0;
      eof_r <= 1'b0;
      nomap_r <= 1'b0;
      closed_r <= 1'b0;
      soft_r <= 1'b0;
      trunc_r <= 1'b0;
      drop_r <= 1'b0;
      drop_head_r <= 1'b0;
      dout_r <= 1'b0;
      oe_r <= 1'b0;
      end_r <= 1'b0;
      cnt_trunc_r <= 1'b0;
      cnt_lost_r <= 1'b0;
      cleared_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      bit_r <= bit_nxt;
      elapsed_r <= elapsed_nxt;
      total_r <= total_nxt;
      sent_r <= sent_nxt;
      head_r <= head_nxt;
      eoe_got_r <= eoe_got_nxt;
      eof_r <= eof_nxt;
      nomap_r <= nomap_nxt;
      closed_r <= closed_nxt;
      soft_r <= soft_nxt;
      trunc_r <= trunc_nxt;
      drop_r <= drop_nxt;
      drop_head_r <= drop_head_nxt;
      dout_r <= dout_nxt;
      oe_r <= oe_nxt;
      end_r <= state_r == ST_PASS;
      cnt_trunc_r <= state_r == ST_RELEASE && trunc_r;
      cnt_lost_r <= state_r == ST_RELEASE && nomap_r && soft_r;
      cleared_r <= state_r != ST_IDLE && (cleared_r || i_cut);
    end
  end

  // Word registers need no reset
  always_ff @(posedge i_clk) begin
    word_r <= word_nxt;
    eoe_r  <= eoe_nxt;
  end

  assign o_dout = dout_r;
  assign o_dout_oe = oe_r;
  assign o_end_readout = end_r;
  assign o_token = start;
  assign o_token_wrong = token_wrong_r;
  assign o_idle = state_r == ST_IDLE;
  assign o_dropping = drop_r;
  assign o_cnt_trunc = cnt_trunc_r;
  assign o_cnt_lost_valid = cnt_lost_r;

  // Add one per record, because a chip holds at most one map and the record
  // stands for that lost train. The continuous build adds an event-number gap.
  assign o_cnt_lost_count = LOST_COUNT_W'(1);

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions

  int line_bits;

  // Bits sent in the current record
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r == ST_IDLE) line_bits <= 0;
    else if (o_dout_oe) line_bits <= line_bits + 1;
  end

  a_oe_holds_token :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dout_oe |-> holding)
  else $error("gr_dchain: line driven without the token");

  a_end_after_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_end_readout |-> !o_dout_oe && $past(
      !o_dout_oe
  ) && $past(
      o_dout_oe, 2
  ))
  else $error("gr_dchain: end-readout not one cycle after the release");

  a_end_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_end_readout |=> !o_end_readout)
  else $error("gr_dchain: end-readout longer than one cycle");

  a_hold_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_end_readout |-> ({1'b0, elapsed_r} <= limit))
  else $error("gr_dchain: end-readout %0d cycles after the token, limit %0d", elapsed_r, limit);

  a_one_bit_per_clock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (sending && !at_last_bit) |=> (sending && bit_r == $past(
      bit_r
  ) - BIT_W'(1)))
  else $error("gr_dchain: bit counter skipped");

  a_record_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_PASS |-> line_bits == CHAIN_WORD_W * (1 + int'(sent_r)) + CHAIN_EOE_W)
  else $error("gr_dchain: record of %0d bits with %0d map words", line_bits, sent_r);

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_u_ready |-> i_u_valid)
  else $error("gr_dchain: read from an empty FIFO");

  a_token_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_token |-> !(i_hold || i_cut))
  else $error("gr_dchain: token taken during a soft reset");

  a_hold_keeps_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_idle && i_hold) |=> o_idle)
  else $error("gr_dchain: record started under hold");

  a_eof_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_u_ready && !drop_r && state_r != ST_IDLE && head_r) |->
      (i_u_data.eof == (eoe_got_r ? sent_nxt == total_r : total_r == '0)))
  else $error("gr_dchain: end of event flag at map word %0d of %0d", sent_nxt, total_r);

  a_lost_at_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cnt_lost_valid |-> !o_dout_oe && $past(
      o_dout_oe
  ) && nomap_r && soft_r)
  else $error("gr_dchain: lost-map count outside the release of a no-map record");

  a_late_head_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_u_ready && late_head && i_u_data.sof) |-> drop_head_nxt && !head_nxt)
  else $error("gr_dchain: late header of a cut map taken for the next map");

  // A map record starts only once no drop is in progress, and a drop starts only
  // at a release, so none is in progress at the release of a cut map record.
  a_one_map_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_RELEASE && !nomap_r && !eof_r && !i_cut) |-> !drop_r)
  else $error("gr_dchain: map record cut while the previous map is still dropped");

  // The train sequencer offers a map only after the drop of a cut map has ended
  a_map_after_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (start && i_map_valid) |-> !drop_r)
  else $error("gr_dchain: map record started while a cut map is still dropped");

  a_drop_to_eof :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (drop_r && !drop_nxt) |->
      i_cut || (o_u_ready && i_u_data.eof) || (i_u_valid && drop_head_r && i_u_data.sof))
  else $error("gr_dchain: drop of a cut map ended before its end of event");
`endif

endmodule
