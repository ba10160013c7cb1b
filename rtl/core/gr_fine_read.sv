// Interpolator readout and tap decode

module gr_fine_read
  import gr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Interpolator
    input  fine_regmask_t i_fine_ready,
    input  fine_taps_t    i_fine_taps,
    input  fine_count_t   i_fine_coarse_rise,
    input  fine_count_t   i_fine_coarse_fall,
    input  logic          i_fine_lock,
    output fine_sel_t     o_fine_sel,
    output logic          o_fine_clear,
    output fine_sel_t     o_fine_clear_sel,
    output fine_count_t   o_fine_count_rise,
    output fine_count_t   o_fine_count_fall,

    // Cycle number
    output fine_cycle_t o_now,

    // Decoded reads and markers
    input  logic       i_hq_room,
    output logic       o_rd_valid,
    output fine_read_t o_rd,

    // Pending registers and selects, for completion
    output logic [CONT_CHANNELS-1:0] o_pending,
    output logic                     o_sel_valid,
    output ch_t                      o_sel,

    // Marker requests
    input  logic i_marker_req,
    input  ts_t  i_marker_ts,
    output logic o_marker_ack,

    // Lock and count pulses
    output logic o_locked,
    output logic o_cnt_bad_taps,
    output logic o_cnt_lock_loss
);

  localparam int HITS = CONT_CHANNELS;
  localparam int HOLD_SLOTS = FINE_HOLDOFF - 1;
  localparam int POP_W = $clog2(FINE_TAPS + 1);
  localparam int RELOCK_W = $clog2(FINE_RELOCK_WAIT + 1);

  typedef enum logic [1:0] {
    SLOT_IDLE,
    SLOT_HIT,
    SLOT_REF,
    SLOT_MARKER
  } slot_e;

  // One read slot as it moves down the pipeline
  typedef struct packed {
    slot_e     kind;
    fine_sel_t register_id;
    logic      discard;
    ts_t       ts;
  } slot_t;

  localparam slot_t SLOT_NONE = '{kind: SLOT_IDLE, register_id: '0, discard: 1'b0, ts: '0};

  // Gray code of a count
  function automatic fine_count_t to_gray(fine_count_t count);
    return count ^ (count >> 1);
  endfunction

  // Binary count of a Gray code
  function automatic fine_count_t from_gray(fine_count_t gray);
    fine_count_t count;
    count[FINE_COUNT_W-1] = gray[FINE_COUNT_W-1];
    for (int bit_index = FINE_COUNT_W - 2; bit_index >= 0; bit_index--) begin
      count[bit_index] = count[bit_index+1] ^ gray[bit_index];
    end
    return count;
  endfunction

  // One bit per register of a slot that selects one
  function automatic fine_regmask_t slot_mask(slot_e kind, fine_sel_t register_id);
    fine_regmask_t mask;
    mask = '0;
    if (kind == SLOT_HIT || kind == SLOT_REF) begin
      mask[register_id] = 1'b1;
    end
    return mask;
  endfunction

  fine_cycle_t now_r;
  fine_count_t count_rise_r;
  fine_count_t count_fall_r;

  fine_regmask_t ready;
  logic lock;
  logic lock_prev_r;
  logic lock_rise;
  logic [RELOCK_W-1:0] relock_r;
  logic relock;

  slot_t slot_r;
  logic slot_reads;
  slot_t held_r[HOLD_SLOTS];
  fine_regmask_t held;
  fine_regmask_t candidate;
  ch_t pointer_r;
  logic [HITS-1:0] upper;
  logic [CH_W:0] upper_pick;
  logic [CH_W:0] any_pick;
  logic hit_found;
  ch_t hit_pick;
  logic take_ref;
  logic take_marker;
  logic take_hit;
  slot_t slot_nxt;
  fine_regmask_t pick_mask;

  fine_regmask_t discard_r;
  fine_regmask_t discard_kept;
  fine_regmask_t discard_nxt;
  logic locked_r;

  fine_sel_t sel_r;
  logic clear_r;
  fine_sel_t clear_sel_r;
  logic [HITS-1:0] pending_r;

  slot_t sample_slot_r;
  fine_taps_t taps_r;
  fine_count_t rise_r;
  fine_count_t fall_r;

  fine_taps_t filtered;
  fine_taps_t falls;
  logic [FINE_TAPS-1:0] fall_any;
  logic [FINE_TAPS-1:0] fall_many;
  logic [POP_W-1:0] ones;
  fine_phase_t phase;
  logic pattern_ok;

  slot_t decode_slot_r;
  fine_phase_t phase_r;
  logic pattern_ok_r;
  fine_count_t rise_bin_r;
  fine_count_t fall_bin_r;

  fine_count_t count;
  fine_count_t age;
  fine_cycle_t cycle;
  logic timed;

  logic rd_valid_r;
  fine_read_t rd_r;
  logic bad_taps_r;
  logic lock_loss_r;

  // ---------------------------------------------------------------------------
  // Cycle number and count outputs

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
      count_rise_r <= '0;
    end else begin
      now_r <= now_r + FINE_CYCLE_W'(1);
      count_rise_r <= to_gray(now_r[FINE_COUNT_W-1:0] + FINE_COUNT_W'(1));
    end
  end

  // Copy the rise count at the falling edge, half a period later
  always_ff @(negedge i_clk) begin
    if (!i_rst_n) begin
      count_fall_r <= '0;
    end else begin
      count_fall_r <= count_rise_r;
    end
  end

  assign o_now = now_r;
  assign o_fine_count_rise = count_rise_r;
  assign o_fine_count_fall = count_fall_r;

  // ---------------------------------------------------------------------------
  // Ready and lock synchronizers

  for (genvar register_index = 0; register_index < FINE_REGS; register_index++) begin : g_ready
    gr_cell_sync u_ready_sync (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_d    (i_fine_ready[register_index]),
        .o_q    (ready[register_index])
    );
  end

  gr_cell_sync u_lock_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (i_fine_lock),
      .o_q    (lock)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_prev_r <= 1'b0;
    end else begin
      lock_prev_r <= lock;
    end
  end

  assign lock_rise = lock && !lock_prev_r;

  // Extend the discard pass over the synchronizer and the latch-to-ready time, so that an edge
  // latched just before the lock rose is still taken when its ready line shows a few cycles late
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      relock_r <= '0;
    end else if (lock_rise) begin
      relock_r <= RELOCK_W'(FINE_RELOCK_WAIT);
    end else if (relock_r != '0) begin
      relock_r <= relock_r - RELOCK_W'(1);
    end
  end

  assign relock = lock_rise || (relock_r != '0);

  // ---------------------------------------------------------------------------
  // Register choice for the next slot

  // Hold off the registers of this slot and the three before it
  always_comb begin
    held = slot_mask(slot_r.kind, slot_r.register_id);
    for (int slot_index = 0; slot_index < HOLD_SLOTS; slot_index++) begin
      held = held | slot_mask(held_r[slot_index].kind, held_r[slot_index].register_id);
    end
  end

  assign slot_reads = (slot_r.kind == SLOT_HIT) || (slot_r.kind == SLOT_REF);
  assign candidate = ready & ~held;

  // Pick the first ready hit register at or after the pointer
  assign upper = candidate[HITS-1:0] & ~((HITS'(1) << pointer_r) - HITS'(1));
  assign upper_pick = fine_lowest_set(upper);
  assign any_pick = fine_lowest_set(candidate[HITS-1:0]);
  assign hit_found = any_pick[CH_W];
  assign hit_pick = upper_pick[CH_W] ? upper_pick[CH_W-1:0] : any_pick[CH_W-1:0];

  // A marker may not take two slots in a row, because its request falls one cycle after the ack
  assign take_ref = candidate[FINE_REF];
  assign take_marker = !take_ref && i_marker_req && i_hq_room && (slot_r.kind != SLOT_MARKER);
  assign take_hit = !take_ref && !take_marker && i_hq_room && hit_found;

  always_comb begin
    slot_nxt = SLOT_NONE;
    if (take_ref) begin
      slot_nxt.kind = SLOT_REF;
      slot_nxt.register_id = fine_sel_t'(FINE_REF);
      slot_nxt.discard = !lock || relock || discard_r[FINE_REF];
    end else if (take_marker) begin
      slot_nxt.kind = SLOT_MARKER;
      slot_nxt.ts   = i_marker_ts;
    end else if (take_hit) begin
      slot_nxt.kind = SLOT_HIT;
      slot_nxt.register_id = fine_sel_t'(hit_pick);
      slot_nxt.discard = !lock || relock || discard_r[FINE_SEL_W'(hit_pick)];
    end
  end

  assign pick_mask = slot_mask(slot_nxt.kind, slot_nxt.register_id);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= SLOT_NONE;
      for (int slot_index = 0; slot_index < HOLD_SLOTS; slot_index++) begin
        held_r[slot_index] <= SLOT_NONE;
      end
      pointer_r <= '0;
    end else begin
      slot_r <= slot_nxt;
      held_r[0] <= slot_r;
      for (int slot_index = 1; slot_index < HOLD_SLOTS; slot_index++) begin
        held_r[slot_index] <= held_r[slot_index-1];
      end
      if (take_hit) begin
        pointer_r <= hit_pick + ch_t'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Discard passes after a reset or a relock

  // Mark at the lock rise every register that is ready or held off, and in the cycles of the
  // extension every register whose ready line rises out of hold-off. Drop a mark once the register
  // is read or holds nothing. The synchronizers restart with the lock low, so the first rise after
  // a reset starts the same pass.
  assign discard_kept = (lock_rise ? '1 : discard_r) & (ready | held);
  assign discard_nxt  = (discard_kept | (relock ? candidate : '0)) & ~pick_mask;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      discard_r <= '0;
      locked_r  <= 1'b0;
    end else begin
      discard_r <= discard_nxt;
      locked_r  <= lock && !relock && (discard_nxt == '0);
    end
  end

  assign o_locked = locked_r;

  // ---------------------------------------------------------------------------
  // Select, clear and pending outputs

  // Keep the select still in idle slots, and clear the previous slot's register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_r <= '0;
      clear_r <= 1'b0;
      clear_sel_r <= '0;
    end else begin
      if (pick_mask != '0) begin
        sel_r <= slot_nxt.register_id;
      end
      clear_r <= slot_reads;
      if (slot_reads) begin
        clear_sel_r <= sel_r;
      end
    end
  end

  assign o_fine_sel = sel_r;
  assign o_fine_clear = clear_r;
  assign o_fine_clear_sel = clear_sel_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      pending_r <= ready[HITS-1:0] | held[HITS-1:0] | pick_mask[HITS-1:0];
    end
  end

  assign o_pending = pending_r;
  assign o_sel_valid = (slot_r.kind == SLOT_HIT);
  assign o_sel = slot_r.register_id[CH_W-1:0];
  assign o_marker_ack = (slot_r.kind == SLOT_MARKER);

  // ---------------------------------------------------------------------------
  // Sample of the selected register

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sample_slot_r <= SLOT_NONE;
    end else begin
      sample_slot_r <= slot_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (slot_reads) begin
      taps_r <= i_fine_taps;
      rise_r <= i_fine_coarse_rise;
      fall_r <= i_fine_coarse_fall;
    end
  end

  // ---------------------------------------------------------------------------
  // Tap decode

  // Filter each tap with its neighbours and mark each fall from 1 to 0
  always_comb begin
    for (int tap = 0; tap < FINE_TAPS; tap++) begin
      filtered[tap] = (taps_r[(tap+FINE_TAPS-1)%FINE_TAPS] & taps_r[tap])
          | (taps_r[tap] & taps_r[(tap+1)%FINE_TAPS])
          | (taps_r[(tap+FINE_TAPS-1)%FINE_TAPS] & taps_r[(tap+1)%FINE_TAPS]);
    end
    for (int tap = 0; tap < FINE_TAPS; tap++) begin
      falls[tap] = filtered[tap] & ~filtered[(tap+1)%FINE_TAPS];
    end
  end

  // Check for exactly one fall, as a tree of "any" and "more than one"
  always_comb begin
    fall_any  = falls;
    fall_many = '0;
    for (int width = FINE_TAPS / 2; width >= 1; width = width / 2) begin
      for (int node = 0; node < width; node++) begin
        fall_many[node] = fall_many[2*node] || fall_many[2*node+1]
            || (fall_any[2*node] && fall_any[2*node+1]);
        fall_any[node] = fall_any[2*node] || fall_any[2*node+1];
      end
    end
  end

  // Count the filtered ones as an adder tree and encode the fall position
  always_comb begin
    logic [POP_W-1:0] partial[FINE_TAPS];
    for (int tap = 0; tap < FINE_TAPS; tap++) begin
      partial[tap] = POP_W'(filtered[tap]);
    end
    for (int width = FINE_TAPS / 2; width >= 1; width = width / 2) begin
      for (int node = 0; node < width; node++) begin
        partial[node] = partial[2*node] + partial[2*node+1];
      end
    end
    ones  = partial[0];
    phase = '0;
    for (int tap = 0; tap < FINE_TAPS; tap++) begin
      phase = phase | (falls[tap] ? fine_phase_t'(tap) : '0);
    end
  end

  assign pattern_ok = fall_any[0] && !fall_many[0] && (ones >= POP_W'(FINE_RUN_MIN))
      && (ones <= POP_W'(FINE_RUN_MAX));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decode_slot_r <= SLOT_NONE;
    end else begin
      decode_slot_r <= sample_slot_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sample_slot_r.kind != SLOT_IDLE) begin
      phase_r <= phase;
      pattern_ok_r <= pattern_ok;
      rise_bin_r <= from_gray(rise_r);
      fall_bin_r <= from_gray(fall_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Count choice and extension

  // Take the count that was not changing at the latch
  always_comb begin
    case (phase_r[FINE_PHASE_W-1:FINE_PHASE_W-2])
      2'b00:   count = fall_bin_r + FINE_COUNT_W'(1);
      2'b11:   count = fall_bin_r;
      default: count = rise_bin_r;
    endcase
  end

  assign age = now_r[FINE_COUNT_W-1:0] - count;
  assign cycle = now_r - FINE_CYCLE_W'(age);
  assign timed = (decode_slot_r.kind == SLOT_HIT || decode_slot_r.kind == SLOT_REF)
      && !decode_slot_r.discard;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
      bad_taps_r <= 1'b0;
    end else begin
      rd_valid_r <= (timed && pattern_ok_r) || (decode_slot_r.kind == SLOT_MARKER);
      bad_taps_r <= timed && !pattern_ok_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (decode_slot_r.kind != SLOT_IDLE) begin
      rd_r.kind <= (decode_slot_r.kind == SLOT_REF) ? FINE_RD_REF :
          (decode_slot_r.kind == SLOT_MARKER) ? FINE_RD_MARKER : FINE_RD_HIT;
      rd_r.ch <= decode_slot_r.register_id[CH_W-1:0];
      rd_r.ts <= decode_slot_r.ts;
      rd_r.time_ext <= {cycle, phase_r};
    end
  end

  assign o_rd_valid = rd_valid_r;
  assign o_rd = rd_r;
  assign o_cnt_bad_taps = bad_taps_r;

  // ---------------------------------------------------------------------------
  // Lock losses

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_loss_r <= 1'b0;
    end else begin
      lock_loss_r <= lock_prev_r && !lock;
    end
  end

  assign o_cnt_lock_loss = lock_loss_r;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions

  a_read_age :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (timed && pattern_ok_r) |-> (int'(age
      ) <= FINE_AGE_MAX))
  else $error("gr_fine_read: read age %0d above %0d cycles", age, FINE_AGE_MAX);

  a_clear_follows_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> (o_fine_clear == $past(
      slot_reads
  )))
  else $error("gr_fine_read: clear without a select in the cycle before, or the reverse");

  a_clear_names_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fine_clear |-> (o_fine_clear_sel == $past(
      o_fine_sel
  )))
  else $error("gr_fine_read: clear names %0d, not the register selected before", o_fine_clear_sel);

  a_select_out_of_holdoff :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pick_mask & held) == '0)
  else $error("gr_fine_read: register selected inside its hold-off");

  a_hits_with_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (take_hit || take_marker) |-> i_hq_room)
  else $error("gr_fine_read: hit or marker slot while the hit queue has no room");
`endif

endmodule
