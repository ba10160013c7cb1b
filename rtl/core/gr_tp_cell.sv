// Trigger-primitive cell sums

module gr_tp_cell
  import gr_pkg::*;
#(
    parameter int CHANNELS = CONT_CHANNELS,
    parameter int CELL = 0,
    parameter int RING_SLOTS = 40,
    localparam int SLOT_W = $clog2(RING_SLOTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Slot of the current bunch, for the age check
    input logic [SLOT_W-1:0] i_slot,

    // Queued closures of every channel
    input  logic     [CHANNELS-1:0]               i_request,
    input  tp_cell_t [CHANNELS-1:0]               i_map,
    output logic     [CHANNELS-1:0]               o_grant,
    input  logic     [CHANNELS-1:0][  SLOT_W-1:0] i_pop_slot,
    input  logic     [CHANNELS-1:0][TP_TOT_W-1:0] i_pop_energy,

    // Finalization read and clear
    input  logic                 i_fin_valid,
    input  logic    [SLOT_W-1:0] i_fin_slot,
    output tp_sum_t              o_fin_sum
);

  localparam int INDEX_W = $clog2(CHANNELS);

  typedef logic [CHANNELS-1:0] reqmask_t;
  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [SLOT_W-1:0] slot_t;

  // Set every bit at or above the lowest set bit, with a log-depth prefix OR
  function automatic reqmask_t at_or_above(reqmask_t mask);
    reqmask_t spread;
    spread = mask;
    for (int span = 1; span < CHANNELS; span = span * 2) begin
      spread = spread | (spread << span);
    end
    return spread;
  endfunction

  reqmask_t request;
  reqmask_t from_pointer;
  logic wrap;
  reqmask_t search;
  reqmask_t above;
  reqmask_t grant;
  reqmask_t pointer_r;
  index_t grant_index;

  logic grant_valid_r;
  index_t grant_index_r;
  logic read_valid_r;
  slot_t read_slot_r;
  logic [TP_TOT_W-1:0] read_energy_r;

  tp_sum_t sum_r[RING_SLOTS];
  logic [RING_SLOTS-1:0] valid_r;
  tp_sum_t add_base;
  tp_sum_t fin_sum;
  logic [TP_SUM_W:0] total;
  tp_sum_t add_result;

  // ---------------------------------------------------------------------------
  // Round-robin grant

  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      request[channel] = i_request[channel] && (i_map[channel] == tp_cell_t'(CELL));
    end
  end

  // Keep the pointer as a mask of the channels from the next one up. The bits above the granted
  // channel are the next pointer, so that no encoder, adder or second prefix sits in the loop.
  assign from_pointer = request & pointer_r;
  assign wrap = (from_pointer == '0);
  assign search = wrap ? request : from_pointer;
  assign above = wrap ? at_or_above(request << 1) : at_or_above(from_pointer << 1);
  assign grant = search & ~above;
  assign o_grant = grant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pointer_r <= '1;
      grant_valid_r <= 1'b0;
    end else begin
      grant_valid_r <= (request != '0);
      if (request != '0) begin
        pointer_r <= above;
      end
    end
  end

  // Encode the grant for the read
  always_comb begin
    grant_index = '0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      grant_index = grant_index | (grant[channel] ? index_t'(channel) : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    grant_index_r <= grant_index;
  end

  // ---------------------------------------------------------------------------
  // Read the popped entry

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
    end else begin
      read_valid_r <= grant_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    read_slot_r   <= i_pop_slot[grant_index_r];
    read_energy_r <= i_pop_energy[grant_index_r];
  end

  // ---------------------------------------------------------------------------
  // Saturating add into the ring

  // Read through a multiplexer of the ring's own slots, so that a slot number past the ring reads 0
  always_comb begin
    add_base = '0;
    fin_sum  = '0;
    for (int slot = 0; slot < RING_SLOTS; slot++) begin
      if (read_slot_r == slot_t'(slot) && valid_r[slot]) begin
        add_base = sum_r[slot];
      end
      if (i_fin_slot == slot_t'(slot) && valid_r[slot]) begin
        fin_sum = sum_r[slot];
      end
    end
  end

  assign total = {1'b0, add_base} + (TP_SUM_W + 1)'(read_energy_r);
  assign add_result = total[TP_SUM_W] ? tp_sum_t'(TP_SUM_MAX) : total[TP_SUM_W-1:0];

  always_ff @(posedge i_clk) begin
    if (read_valid_r) begin
      sum_r[read_slot_r] <= add_result;
    end
  end

  // Mark the added slot valid and drop the finalized one
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      if (read_valid_r) begin
        valid_r[read_slot_r] <= 1'b1;
      end
      if (i_fin_valid) begin
        valid_r[i_fin_slot] <= 1'b0;
      end
    end
  end

  assign o_fin_sum = fin_sum;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions

  int add_age;
  assign add_age = (i_slot >= read_slot_r) ? int'(i_slot) - int'(read_slot_r)
      : int'(i_slot) + RING_SLOTS - int'(read_slot_r);

  initial begin
    if (CELL >= TP_CELLS || CHANNELS > CH_MAX || (1 << INDEX_W) != CHANNELS) begin
      $fatal(1, "gr_tp_cell: cell %0d or %0d channels not supported", CELL, CHANNELS);
    end
  end

  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant))
  else $error("gr_tp_cell: more than one channel granted");

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((grant & ~request) == '0) && ((request != '0) == (grant != '0)))
  else $error("gr_tp_cell: grant without a request or request without a grant");

  a_slot_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_valid_r |-> (int'(read_slot_r) < RING_SLOTS))
  else $error("gr_tp_cell: slot %0d beyond the ring", read_slot_r);

  a_add_before_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_valid_r |-> (add_age < TP_FINAL_AGE))
  else $error("gr_tp_cell: closure of slot %0d added at age %0d", read_slot_r, add_age);

  a_add_not_finalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (read_valid_r && i_fin_valid) |-> (read_slot_r != i_fin_slot))
  else $error("gr_tp_cell: closure added into slot %0d while it is finalized", read_slot_r);

  a_sum_saturates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_valid_r |-> ((int'(add_base) + int'(read_energy_r) > TP_SUM_MAX)
          ? (int'(add_result) == TP_SUM_MAX)
          : (add_result == add_base + tp_sum_t'(read_energy_r))))
  else $error("gr_tp_cell: sum of slot %0d not saturated at %0d", read_slot_r, TP_SUM_MAX);
`endif

endmodule
