// Trigger-primitive finalization

module gr_tp_final
  import gr_pkg::*;
#(
    parameter int CHANNELS = CONT_CHANNELS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_hard_rst_n,

    // Core copy of the bunch count
    input  ts_t  i_ts,
    output logic o_step,

    // Closures lost to a full queue
    input logic     [CHANNELS-1:0] i_loss,
    input tp_slot_t [CHANNELS-1:0] i_loss_slot,

    // Cell sums of the finalized slot
    output logic                    o_fin_valid,
    output tp_slot_t                o_fin_slot,
    input  tp_sum_t  [TP_CELLS-1:0] i_fin_sum,
    input  tp_sum_t  [TP_CELLS-1:0] i_thr,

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

  // Compress a sum to exponent and mantissa, the exponent counting the set bits above bit 2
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

  logic started_r;
  ts_t ts_prev_r;
  logic step;
  logic [HOLD_W-1:0] hold_r;

  logic fin_valid_r;
  logic fin_write_r;
  ts_t fin_tag_r;
  tp_slot_t fin_slot;

  logic [TP_SLOTS-1:0] error_r;
  logic [TP_SLOTS-1:0] error_set;
  logic [TP_SLOTS-1:0] error_clear;
  tp_code_t [TP_CELLS-1:0] code;

  logic res_valid_r;
  tp_slot_t res_slot_r;
  tp_entry_t res_data_r;

  loss_count_t loss_count_r;
  logic [PENDING_W-1:0] pending_r;
  logic [PENDING_W:0] pending_sum;

  // ---------------------------------------------------------------------------
  // Bunch steps

  // Follow the bunch count through the reset too, so that no step shows at its end
  always_ff @(posedge i_clk) begin
    ts_prev_r <= i_ts;
  end

  assign step   = started_r && (i_ts != ts_prev_r);
  assign o_step = step;

  // Hold back the writes of bunches that started before the reset ended
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
      hold_r <= HOLD_W'(TP_FINAL_AGE);
    end else begin
      started_r <= 1'b1;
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
    end
  end

  assign fin_slot = fin_tag_r[TP_SLOT_W-1:0];
  assign o_fin_valid = fin_valid_r;
  assign o_fin_slot = fin_slot;

  // ---------------------------------------------------------------------------
  // Error bits

  always_comb begin
    error_set = '0;
    for (int slot = 0; slot < TP_SLOTS; slot++) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (i_loss[channel] && i_loss_slot[channel] == tp_slot_t'(slot)) begin
          error_set[slot] = 1'b1;
        end
      end
    end
  end

  assign error_clear = fin_valid_r ? (TP_SLOTS'(1) << fin_slot) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_r <= '0;
    end else begin
      error_r <= (error_r & ~error_clear) | error_set;
    end
  end

  // ---------------------------------------------------------------------------
  // Threshold, compression and array write

  always_comb begin
    for (int cell_index = 0; cell_index < TP_CELLS; cell_index++) begin
      code[cell_index] = (i_fin_sum[cell_index] < i_thr[cell_index]) ? '0 :
          compress(i_fin_sum[cell_index]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_valid_r <= 1'b0;
    end else begin
      res_valid_r <= fin_valid_r && fin_write_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fin_valid_r) begin
      res_slot_r <= fin_slot;
      res_data_r.tag <= fin_tag_r;
      res_data_r.error <= error_r[fin_slot];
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
    tp_slot_t age;
    loss_too_old = 1'b0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      age = i_ts[TP_SLOT_W-1:0] - i_loss_slot[channel];
      if (i_loss[channel] && int'(age) >= TP_FINAL_AGE) begin
        loss_too_old = 1'b1;
      end
    end
  end

  initial begin
    if ((1 << $clog2(CHANNELS)) != CHANNELS || CHANNELS > CH_MAX) begin
      $fatal(1, "gr_tp_final: %0d channels not supported", CHANNELS);
    end
  end

  a_one_write_per_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_res_valid |-> $past(step, 2))
  else $error("gr_tp_final: array write without a bunch step");

  a_loss_before_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !loss_too_old)
  else $error("gr_tp_final: closure lost into a slot at or past its finalization age");

`endif

endmodule
