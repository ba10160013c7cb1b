// Trigger-primitive sums

module gr_tp
  import gr_pkg::*;
#(
    parameter int CHANNELS = CONT_CHANNELS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_hard_rst_n,

    // Discriminators, bunch count and trigger masks
    input logic [CHANNELS-1:0] i_disc,
    input ts_t                 i_ts,
    input logic [CHANNELS-1:0] i_mask,

    // Settings window, indirect target 3
    input  logic     i_mreq_valid,
    input  ind_req_t i_mreq_data,
    output logic     o_mrsp_valid,
    output ind_rsp_t o_mrsp_data,

    // Settings scan and writes
    input  logic [TP_SCAN_INDEX_W-1:0] i_scan_index,
    output logic [      TP_SCAN_W-1:0] o_scan_data,
    output logic                       o_table_write,

    // Result array write
    output logic      o_res_valid,
    output tp_slot_t  o_res_slot,
    output tp_entry_t o_res_data,

    // Lost closures, one pulse each
    output logic o_cnt_lost
);

  // Keep RING_SLOTS above TP_FINAL_AGE, so that a slot is finalized before its reuse. Forty slots
  // leave the age check a margin of five bunches.
  localparam int RING_SLOTS = 40;
  localparam int SLOT_W = $clog2(RING_SLOTS);

  logic step;
  logic [SLOT_W-1:0] slot;

  logic [CHANNELS-1:0][TP_OFFSET_W-1:0] offset;
  tp_cell_t [CHANNELS-1:0] map;
  logic [CHANNELS-1:0] enable;
  tp_sum_t [TP_CELLS-1:0] thr;

  logic [CHANNELS-1:0] disc_sync;
  logic [CHANNELS-1:0] request;
  logic [CHANNELS-1:0] pop;
  logic [CHANNELS-1:0][SLOT_W-1:0] pop_slot;
  logic [CHANNELS-1:0][TP_TOT_W-1:0] pop_energy;
  logic [CHANNELS-1:0] loss;
  logic [CHANNELS-1:0][SLOT_W-1:0] loss_slot;

  logic [TP_CELLS-1:0][CHANNELS-1:0] grant;
  logic fin_valid;
  logic [SLOT_W-1:0] fin_slot;
  tp_sum_t [TP_CELLS-1:0] fin_sum;

  // ---------------------------------------------------------------------------
  // Channels

  // Reset the synchronizers high, so that a channel arms only after it has been seen low
  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
    gr_cell_sync #(
        .STAGES(2),
        .RESET_VALUE(1'b1)
    ) u_sync (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_d    (i_disc[channel]),
        .o_q    (disc_sync[channel])
    );

    gr_tp_chan #(
        .SLOT_W(SLOT_W)
    ) u_chan (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_disc      (disc_sync[channel]),
        .i_slot      (slot),
        .i_enable    (enable[channel]),
        .i_mask      (i_mask[channel]),
        .i_offset    (offset[channel]),
        .i_pop       (pop[channel]),
        .o_request   (request[channel]),
        .o_pop_slot  (pop_slot[channel]),
        .o_pop_energy(pop_energy[channel]),
        .o_loss      (loss[channel]),
        .o_loss_slot (loss_slot[channel])
    );
  end

  // Pop the channel that its own cell granted
  always_comb begin
    pop = '0;
    for (int cell_index = 0; cell_index < TP_CELLS; cell_index++) begin
      pop = pop | grant[cell_index];
    end
  end

  // ---------------------------------------------------------------------------
  // Cells

  for (genvar cell_index = 0; cell_index < TP_CELLS; cell_index++) begin : g_cell
    gr_tp_cell #(
        .CHANNELS  (CHANNELS),
        .CELL      (cell_index),
        .RING_SLOTS(RING_SLOTS)
    ) u_cell (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_slot      (slot),
        .i_request   (request),
        .i_map       (map),
        .o_grant     (grant[cell_index]),
        .i_pop_slot  (pop_slot),
        .i_pop_energy(pop_energy),
        .i_fin_valid (fin_valid),
        .i_fin_slot  (fin_slot),
        .o_fin_sum   (fin_sum[cell_index])
    );
  end

  // ---------------------------------------------------------------------------
  // Finalization and settings

  gr_tp_final #(
      .CHANNELS  (CHANNELS),
      .RING_SLOTS(RING_SLOTS)
  ) u_final (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_hard_rst_n(i_hard_rst_n),
      .i_ts        (i_ts),
      .o_step      (step),
      .o_slot      (slot),
      .i_loss      (loss),
      .i_loss_slot (loss_slot),
      .o_fin_valid (fin_valid),
      .o_fin_slot  (fin_slot),
      .i_fin_sum   (fin_sum),
      .i_thr       (thr),
      .o_res_valid (o_res_valid),
      .o_res_slot  (o_res_slot),
      .o_res_data  (o_res_data),
      .o_cnt_lost  (o_cnt_lost)
  );

  gr_tp_cfg #(
      .CHANNELS(CHANNELS)
  ) u_cfg (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_hard_rst_n(i_hard_rst_n),
      .i_step      (step),
      .i_mreq_valid(i_mreq_valid),
      .i_mreq_data (i_mreq_data),
      .o_mrsp_valid(o_mrsp_valid),
      .o_mrsp_data (o_mrsp_data),
      .i_scan_index(i_scan_index),
      .o_scan_data (o_scan_data),
      .o_write     (o_table_write),
      .o_offset    (offset),
      .o_map       (map),
      .o_enable    (enable),
      .o_thr       (thr)
  );

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions

  logic [CHANNELS-1:0] granted_twice;
  always_comb begin
    granted_twice = '0;
    for (int first = 0; first < TP_CELLS; first++) begin
      for (int second = first + 1; second < TP_CELLS; second++) begin
        granted_twice = granted_twice | (grant[first] & grant[second]);
      end
    end
  end

  a_one_cell_per_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) granted_twice == '0)
  else $error("gr_tp: channel granted by two cells");

  a_result_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_res_valid |-> (o_res_slot == o_res_data.tag[TP_SLOT_W-1:0]))
  else $error("gr_tp: result written to slot %0d of tag %0d", o_res_slot, o_res_data.tag);
`endif

endmodule
