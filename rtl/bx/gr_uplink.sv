// Uplink framer

module gr_uplink
  import gr_pkg::*;
#(
    parameter build_e BUILD = BUILD_CONT,
    localparam int LEVEL_W = $clog2(UPLINK_FIFO_DEPTH) + 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_hard_rst_n,

    // Uplink FIFO read side
    input  logic               i_u_valid,
    output logic               o_u_ready,
    input  upw_t               i_u_data,
    input  logic [LEVEL_W-1:0] i_u_level,

    // Flow control
    input logic       i_throttle,
    input logic [7:0] i_gap,
    input logic       i_hold,
    input logic       i_cut,
    input logic       i_sreset_done,

    output word_t o_up_data,
    output logic  o_idle,

    // Counter pulses
    output logic        o_cnt_frame,
    output logic        o_cnt_trunc,
    output logic        o_lost_valid,
    output logic [15:0] o_lost_count
);

  typedef enum logic [2:0] {
    ST_IDLE  = 3'd0,
    ST_HEAD1 = 3'd1,
    ST_BODY  = 3'd2,
    ST_PAD   = 3'd3,
    ST_CRC   = 3'd4
  } state_e;

  localparam word_t CRC_INIT = 32'hFFFF_FFFF;
  localparam int LOST_W = 16;
  localparam logic [7:0] GAP_MAX = 8'hFF;

  // Frame state
  state_e state_r;
  state_e state_nxt;
  word_t out_r;
  word_t out_nxt;
  wcnt_t pos_r;
  wcnt_t pos_nxt;
  wcnt_t eoe_pos_r;
  wcnt_t eoe_pos_nxt;
  word_t crc_r;
  word_t crc_nxt;
  word_t crc_in;
  word_t crc_step;
  logic cut_r;
  logic cut_nxt;
  logic truncated_r;
  logic truncated_nxt;
  logic [EOE_EVNUM_W-1:0] evnum_r;
  logic [EOE_EVNUM_W-1:0] evnum_nxt;
  logic [7:0] gap_r;
  logic [7:0] gap_nxt;
  logic [7:0] gap_min;

  // Prefetched headers
  word_t head0_r;
  word_t head0_nxt;
  logic head0_valid_r;
  logic head0_valid_nxt;
  word_t head1_r;
  word_t head1_nxt;
  logic head1_valid_r;
  logic head1_valid_nxt;
  evnum_t start_evnum;
  header1_t start_head1;

  // Decisions
  logic pop;
  logic fetch;
  logic headers_ready;
  logic start;
  logic at_eoe;
  logic take;
  eoe_word_t cut_eoe;

  // Lost events, kept across a soft reset
  evnum_t expect_r;
  logic lost_pend_r;
  logic lost_now;
  evnum_t lost_gap;
  logic lost_valid_r;
  logic [LOST_W-1:0] lost_count_r;

  // Counter pulses
  logic cnt_frame_r;
  logic cnt_trunc_r;

  // ---------------------------------------------------------------------------
  // Frame start

  // Wait for both headers and the first word behind them
  assign headers_ready = head0_valid_r && i_u_valid &&
      (head1_valid_r ? (i_u_level >= LEVEL_W'(1)) :
                       (!i_u_data.sof && i_u_level >= LEVEL_W'(2)));
  assign gap_min = (i_gap == 8'd0) ? 8'd1 : i_gap;
  assign start = (state_r == ST_IDLE) && headers_ready && (gap_r >= gap_min) &&
      !i_throttle && !i_hold && !i_cut;

  assign start_evnum = head0_r[EVNUM_W-1:0];
  assign start_head1 = header1_t'(head1_valid_r ? head1_r : i_u_data.data);

  // Fetch headers whenever no frame is reading the FIFO
  assign fetch = (state_r == ST_IDLE || state_r == ST_PAD || state_r == ST_CRC) && !start &&
      !i_cut && i_u_valid && !(head0_valid_r && head1_valid_r);

  // ---------------------------------------------------------------------------
  // Words

  assign at_eoe = (pos_r == eoe_pos_r);
  assign take = i_u_valid && !i_u_data.sof && !i_cut;

  assign cut_eoe = '{
          marker: EOE_MARKER,
          hit_count: '0,
          truncated: 1'b1,
          conv_error: 1'b0,
          data_lost: 1'b0,
          evnum: evnum_r
      };

  always_comb begin
    state_nxt = state_r;
    out_nxt = out_r;
    pos_nxt = pos_r;
    eoe_pos_nxt = eoe_pos_r;
    cut_nxt = cut_r;
    truncated_nxt = truncated_r;
    evnum_nxt = evnum_r;
    gap_nxt = gap_r;
    head0_nxt = head0_r;
    head0_valid_nxt = head0_valid_r;
    head1_nxt = head1_r;
    head1_valid_nxt = head1_valid_r;
    pop = 1'b0;

    case (state_r)

      // Send idle words, then the first header
      ST_IDLE: begin
        if (start) begin
          out_nxt = head0_r;
          state_nxt = ST_HEAD1;
          pos_nxt = wcnt_t'(1);
          eoe_pos_nxt = start_head1.wcount - wcnt_t'(2);
          cut_nxt = 1'b0;
          truncated_nxt = start_head1.flags.truncated;
          evnum_nxt = start_evnum[EOE_EVNUM_W-1:0];
          head0_valid_nxt = 1'b0;
          head1_valid_nxt = 1'b0;
          head1_nxt = word_t'(start_head1);
          pop = !head1_valid_r;
        end else begin
          out_nxt = IDLE_WORD;
          gap_nxt = (gap_r == GAP_MAX) ? GAP_MAX : gap_r + 8'd1;
        end
      end

      // Send the second header from its register
      ST_HEAD1: begin
        out_nxt   = head1_r;
        pos_nxt   = wcnt_t'(2);
        state_nxt = ST_BODY;
      end

      // Send FIFO words up to the end of event, or pad once cut or starved
      ST_BODY: begin
        pos_nxt = pos_r + wcnt_t'(1);
        if (take) begin
          pop = 1'b1;
          out_nxt = i_u_data.data;
          if (at_eoe) begin
            state_nxt = ST_CRC;
          end
        end else begin
          cut_nxt = 1'b1;
          if (at_eoe) begin
            out_nxt   = word_t'(cut_eoe);
            state_nxt = ST_CRC;
          end else begin
            out_nxt   = FILL_WORD;
            state_nxt = ST_PAD;
          end
        end
      end

      // Pad to the announced count, then close with a truncated end of event
      ST_PAD: begin
        pos_nxt = pos_r + wcnt_t'(1);
        if (at_eoe) begin
          out_nxt   = word_t'(cut_eoe);
          state_nxt = ST_CRC;
        end else begin
          out_nxt = FILL_WORD;
        end
      end

      // Close the frame with the CRC
      ST_CRC: begin
        out_nxt   = ~crc_r;
        gap_nxt   = 8'd0;
        state_nxt = ST_IDLE;
      end

      default: begin
        out_nxt   = IDLE_WORD;
        state_nxt = ST_IDLE;
      end
    endcase

    // Prefetch the next headers; words before a start of frame are the
    // remains of a cut frame and are dropped
    if (fetch) begin
      pop = 1'b1;
      if (i_u_data.sof) begin
        head0_nxt = i_u_data.data;
        head0_valid_nxt = 1'b1;
        head1_valid_nxt = 1'b0;
      end else if (head0_valid_r) begin
        head1_nxt = i_u_data.data;
        head1_valid_nxt = 1'b1;
      end
    end

    // Forget prefetched headers while the FIFO is cleared
    if (i_cut) begin
      head0_valid_nxt = 1'b0;
      head1_valid_nxt = 1'b0;
    end
  end

  assign o_u_ready = pop;

  // Run the CRC over every word sent before the CRC word
  assign crc_in = (state_r == ST_IDLE) ? CRC_INIT : crc_r;

  gr_uplink_crc u_crc (
      .i_crc (crc_in),
      .i_word(out_nxt),
      .o_crc (crc_step)
  );

  assign crc_nxt = (start || state_r == ST_HEAD1 || state_r == ST_BODY || state_r == ST_PAD) ?
      crc_step : crc_r;

  // ---------------------------------------------------------------------------
  // Registers

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      out_r <= IDLE_WORD;
      pos_r <= '0;
      eoe_pos_r <= '0;
      cut_r <= 1'b0;
      gap_r <= GAP_MAX;
      head0_valid_r <= 1'b0;
      head1_valid_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      out_r <= out_nxt;
      pos_r <= pos_nxt;
      eoe_pos_r <= eoe_pos_nxt;
      cut_r <= cut_nxt;
      gap_r <= gap_nxt;
      head0_valid_r <= head0_valid_nxt;
      head1_valid_r <= head1_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    crc_r <= crc_nxt;
    truncated_r <= truncated_nxt;
    evnum_r <= evnum_nxt;
    head0_r <= head0_nxt;
    head1_r <= head1_nxt;
  end

  // Count each frame once, on its CRC word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_frame_r <= 1'b0;
      cnt_trunc_r <= 1'b0;
    end else begin
      cnt_frame_r <= state_r == ST_CRC;
      cnt_trunc_r <= (state_r == ST_CRC) && (truncated_r || cut_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Lost events

  // Count the gap of every frame from the end of a handshake up to the frame
  // with the soft-reset flag. A done pulse in the cycle of a start still
  // belongs to that frame.
  assign lost_now = lost_pend_r || i_sreset_done;
  assign lost_gap = start_evnum - expect_r;

  // Take a number below the expected one as a restart at 0 after an ECR, and
  // saturate the count
  function automatic logic [LOST_W-1:0] lost_events(evnum_t gap, evnum_t number);
    evnum_t skipped;
    skipped = gap[EVNUM_W-1] ? number : gap;
    return (skipped > evnum_t'({LOST_W{1'b1}})) ? {LOST_W{1'b1}} : skipped[LOST_W-1:0];
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_hard_rst_n) begin
      expect_r <= '0;
      lost_pend_r <= 1'b0;
      lost_valid_r <= 1'b0;
      lost_count_r <= '0;
    end else begin
      lost_valid_r <= start && i_rst_n && lost_now;
      if (start && i_rst_n) begin
        expect_r <= start_evnum + evnum_t'(1);
        lost_pend_r <= lost_now && !start_head1.flags.soft_reset;
        if (lost_now) begin
          lost_count_r <= lost_events(lost_gap, start_evnum);
        end
      end else if (i_sreset_done) begin
        lost_pend_r <= 1'b1;
      end
    end
  end

  assign o_up_data = out_r;
  assign o_idle = state_r == ST_IDLE;
  assign o_cnt_frame = cnt_frame_r;
  assign o_cnt_trunc = cnt_trunc_r;
  assign o_lost_valid = lost_valid_r;
  assign o_lost_count = lost_count_r;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions

  initial begin
    if (BUILD != BUILD_CONT && BUILD != BUILD_TRAIN) $fatal(1, "gr_uplink: unknown build");
  end

  // FIFO handshake
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_u_ready |-> i_u_valid)
  else $error("gr_uplink: read from an empty FIFO");

  // Frame shape
  a_start_marker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start |-> (head0_r[WORD_W-1-:4] == HEADER_MARKER))
  else $error("gr_uplink: frame started without a header marker");

  a_start_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start |-> (start_head1.wcount >= wcnt_t'(4)))
  else $error("gr_uplink: frame announces %0d words", start_head1.wcount);

  a_start_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start |-> !(i_throttle || i_hold || i_cut))
  else $error("gr_uplink: frame started while held");

  a_inside_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_BODY || state_r == ST_PAD) |-> (pos_r <= eoe_pos_r))
  else $error("gr_uplink: frame ran past its announced count");

  a_end_on_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_BODY && take) |-> (i_u_data.eof == at_eoe))
  else
    $error(
        "gr_uplink: end of event at word %0d of a frame announcing %0d", pos_r + 1, eoe_pos_r + 2
    );

  a_hold_keeps_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_idle && i_hold) |=> o_idle)
  else $error("gr_uplink: frame started under hold");

  a_lost_pulse :
  assert property (@(posedge i_clk) disable iff (!i_hard_rst_n) o_lost_valid |=> !o_lost_valid)
  else $error("gr_uplink: lost count pulse longer than one cycle");
`endif

endmodule
