// Trigger-primitive finalization

module gr_tp_final
  import gr_pkg::*;
#(
    parameter int CHANNELS = CONT_CHANNELS,
    parameter int RING_SLOTS = 40,
    localparam int SLOT_W = $clog2(RING_SLOTS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_hard_rst_n,

    // Core copy of the bunch count, its steps and the ring slot of the current bunch
    input  ts_t               i_ts,
    output logic              o_step,
    output logic [SLOT_W-1:0] o_slot,

    // Closures lost to a full queue
    input logic [CHANNELS-1:0]             i_loss,
    input logic [CHANNELS-1:0][SLOT_W-1:0] i_loss_slot,

    // Cell sums of the finalized slot
    output logic                   o_fin_valid,
    output logic    [  SLOT_W-1:0] o_fin_slot,
    input  tp_sum_t [TP_CELLS-1:0] i_fin_sum,
    input  tp_sum_t [TP_CELLS-1:0] i_thr,

    // Result array write
    output logic      o_res_valid,
    output tp_slot_t  o_res_slot,
    output tp_entry_t o_res_data,

    // Lost closures, one pulse each
    output logic o_cnt_lost
);

  localparam int HOLD_W = $clog2(TP_FINAL_AGE + 1);
  localparam int LOSS_COUNT_W = $clog2(CHANNELS + 1);
  localparam int PENDING_W = 16;
  localparam int PENDING_MAX = (1 << PENDING_W) - 1;
  localparam ts_t FINAL_AGE = ts_t'(TP_FINAL_AGE);
  localparam int FINAL_OFFSET = RING_SLOTS - TP_FINAL_AGE;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [LOSS_COUNT_W-1:0] loss_count_t;

  // Add up the loss bits as a balanced tree
  function automatic loss_count_t count_losses(logic [CHANNELS-1:0] loss);
    loss_count_t partial[CHANNELS];
    for (int channel = 0; channel < CHANNELS; channel++) begin
      partial[channel] = loss_count_t'(loss[channel]);
    end
    for (int width = CHANNELS >> 1; width >= 1; width = width >> 1) begin
      for (int index = 0; index < width; index++) begin
        partial[index] = partial[2*index] + partial[2*index+1];
      end
    end
    return partial[0];
  endfunction

  // Compress a sum to exponent and mantissa. Below 8 the code is the sum itself,
  // and from 8 on the exponent is the leading one's position less 2 and the
  // mantissa the three bits below the leading one.
  function automatic tp_code_t compress(tp_sum_t sum);
    logic [ TP_EXP_W-1:0] exponent;
    logic [TP_MANT_W-1:0] mantissa;
    exponent = '0;
    for (int position = TP_MANT_W; position < TP_SUM_W; position++) begin
      exponent = exponent + TP_EXP_W'((sum >> position) != '0);
    end
    mantissa = TP_MANT_W'((exponent == '0) ? sum : (sum >> (exponent - TP_EXP_W'(1))));
    return {exponent, mantissa};
  endfunction

  // Step a ring slot forward, with wrap-around
  function automatic slot_t slot_add(slot_t slot, int step);
    return (int'(slot) + step >= RING_SLOTS) ? slot_t'(int'(slot) + step - RING_SLOTS)
        : slot_t'(int'(slot) + step);
  endfunction

  logic started_r;
  ts_t ts_prev_r;
  logic step;
  slot_t slot_r;
  slot_t slot_now;
  logic [HOLD_W-1:0] hold_r;

  logic fin_valid_r;
  logic fin_write_r;
  ts_t fin_tag_r;
  slot_t fin_slot_r;

  logic read_valid_r;
  logic read_write_r;
  ts_t read_tag_r;
  logic read_error_r;
  tp_sum_t [TP_CELLS-1:0] read_sum_r;

  logic [RING_SLOTS-1:0] error_r;
  logic [RING_SLOTS-1:0] error_set;
  logic [RING_SLOTS-1:0] error_clear;
  logic fin_error;
  tp_code_t [TP_CELLS-1:0] code;

  logic res_valid_r;
  tp_slot_t res_slot_r;
  tp_entry_t res_data_r;

  loss_count_t loss_count_r;
  logic [PENDING_W-1:0] pending_r;
  logic [PENDING_W:0] pending_sum;

  // ---------------------------------------------------------------------------
  // Bunch steps and ring slots

  // Follow the bunch count through the reset too, so that no step shows at its end
  always_ff @(posedge i_clk) begin
    ts_prev_r <= i_ts;
  end

  assign step = started_r && (i_ts != ts_prev_r);
  assign slot_now = step ? slot_add(slot_r, 1) : slot_r;
  assign o_step = step;
  assign o_slot = slot_now;

  // Hold back the writes of bunches that started before the reset ended
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
      slot_r <= '0;
      hold_r <= HOLD_W'(TP_FINAL_AGE);
    end else begin
      started_r <= 1'b1;
      slot_r <= slot_now;
      if (step && hold_r != '0) begin
        hold_r <= hold_r - HOLD_W'(1);
      end
    end
  end

  // Register the slot that the step finalizes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fin_valid_r <= 1'b0;
    end else begin
      fin_valid_r <= step;
    end
  end

  always_ff @(posedge i_clk) begin
    if (step) begin
      fin_write_r <= (hold_r == '0);
      fin_tag_r   <= i_ts - FINAL_AGE;
      fin_slot_r  <= slot_add(slot_now, FINAL_OFFSET);
    end
  end

  assign o_fin_valid = fin_valid_r;
  assign o_fin_slot  = fin_slot_r;

  // ---------------------------------------------------------------------------
  // Error bits

  // Shift each loss into place, a slot number past the ring dropping out. Shift only under the
  // loss, because the slot of a channel that has not seen a pulse since the reset is unknown.
  always_comb begin
    error_set = '0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (i_loss[channel]) begin
        error_set = error_set | (RING_SLOTS'(1) << i_loss_slot[channel]);
      end
    end
  end

  always_comb begin
    fin_error = 1'b0;
    for (int slot = 0; slot < RING_SLOTS; slot++) begin
      if (fin_slot_r == slot_t'(slot)) begin
        fin_error = error_r[slot];
      end
    end
  end

  assign error_clear = fin_valid_r ? (RING_SLOTS'(1) << fin_slot_r) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_r <= '0;
    end else begin
      error_r <= (error_r & ~error_clear) | error_set;
    end
  end

  // ---------------------------------------------------------------------------
  // Read of the finalized slot

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
    end else begin
      read_valid_r <= fin_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fin_valid_r) begin
      read_write_r <= fin_write_r;
      read_tag_r   <= fin_tag_r;
      read_error_r <= fin_error;
      read_sum_r   <= i_fin_sum;
    end
  end

  // ---------------------------------------------------------------------------
  // Threshold, compression and array write

  always_comb begin
    for (int cell_index = 0; cell_index < TP_CELLS; cell_index++) begin
      code[cell_index] = (read_sum_r[cell_index] < i_thr[cell_index]) ? '0 :
          compress(read_sum_r[cell_index]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_valid_r <= 1'b0;
    end else begin
      res_valid_r <= read_valid_r && read_write_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_valid_r) begin
      res_slot_r <= read_tag_r[TP_SLOT_W-1:0];
      res_data_r.tag <= read_tag_r;
      res_data_r.error <= read_error_r;
      res_data_r.code <= code;
    end
  end

  assign o_res_valid = res_valid_r;
  assign o_res_slot = res_slot_r;
  assign o_res_data = res_data_r;

  // ---------------------------------------------------------------------------
  // Lost-closure count, kept through a soft reset

  assign pending_sum = {1'b0, pending_r} + (PENDING_W + 1)'(loss_count_r)
      - (PENDING_W + 1)'(pending_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_hard_rst_n) begin
      loss_count_r <= '0;
      pending_r <= '0;
    end else begin
      loss_count_r <= count_losses(i_loss);
      pending_r <= pending_sum[PENDING_W] ? PENDING_W'(PENDING_MAX) : pending_sum[PENDING_W-1:0];
    end
  end

  assign o_cnt_lost = (pending_r != '0);

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions

  logic loss_too_old;
  always_comb begin
    int age;
    loss_too_old = 1'b0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      age = int'(slot_now) - int'(i_loss_slot[channel]);
      if (age < 0) begin
        age = age + RING_SLOTS;
      end
      if (i_loss[channel] && age >= TP_FINAL_AGE) begin
        loss_too_old = 1'b1;
      end
    end
  end

  initial begin
    if ((1 << $clog2(CHANNELS)) != CHANNELS || CHANNELS > CH_MAX) begin
      $fatal(1, "gr_tp_final: %0d channels not supported", CHANNELS);
    end
    if (RING_SLOTS <= TP_FINAL_AGE || RING_SLOTS > TP_SLOTS) begin
      $fatal(1, "gr_tp_final: %0d ring slots do not cover the finalization age", RING_SLOTS);
    end
  end

  a_one_write_per_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_res_valid |-> $past(step, 3))
  else $error("gr_tp_final: array write without a bunch step");

  a_loss_before_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !loss_too_old)
  else $error("gr_tp_final: closure lost into a slot at or past its finalization age");

  a_slot_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(slot_r) < RING_SLOTS)
  else $error("gr_tp_final: ring slot %0d beyond %0d", slot_r, RING_SLOTS);
`endif

endmodule
