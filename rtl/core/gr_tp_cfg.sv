// Trigger-primitive settings

module gr_tp_cfg
  import gr_pkg::*;
#(
    parameter int CHANNELS = CONT_CHANNELS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_hard_rst_n,

    // Bunch step, when a write takes effect
    input logic i_step,

    // Indirect access, target 3
    input  logic     i_mreq_valid,
    input  ind_req_t i_mreq_data,
    output logic     o_mrsp_valid,
    output ind_rsp_t o_mrsp_data,

    // Settings scan and writes
    input  logic [TP_SCAN_INDEX_W-1:0] i_scan_index,
    output logic [      TP_SCAN_W-1:0] o_scan_data,
    output logic                       o_write,

    // Settings in force
    output logic     [CHANNELS-1:0][TP_OFFSET_W-1:0] o_offset,
    output tp_cell_t [CHANNELS-1:0]                  o_map,
    output logic     [CHANNELS-1:0]                  o_enable,
    output tp_sum_t  [TP_CELLS-1:0]                  o_thr
);

  localparam int INDEX_W = $bits(i_mreq_data.index);
  localparam int DATA_W = $bits(i_mreq_data.data);
  localparam logic [INDEX_W-1:0] CHANNEL_BASE = INDEX_W'(TP_IND_CHANNEL_BASE);
  localparam logic [INDEX_W-1:0] THR_BASE = INDEX_W'(TP_IND_THR_BASE);

  typedef logic [TP_IND_COUNT-1:0][TP_SCAN_W-1:0] words_t;

  logic busy_r;
  ind_req_t req_r;
  logic [INDEX_W-1:0] channel_offset;
  logic [INDEX_W-1:0] thr_offset;
  logic is_channel;
  logic is_thr;
  logic is_error;
  logic apply;
  logic answer;
  tp_channel_cfg_t write_channel;
  logic rsp_valid_r;
  ind_rsp_t rsp_data_r;
  logic [TP_SCAN_W-1:0] scan_data_r;
  logic write_r;

  logic [TP_OFFSET_W-1:0] offset_r[CHANNELS];
  tp_cell_t map_r[CHANNELS];
  logic [CHANNELS-1:0] enable_r;
  tp_sum_t thr_r[TP_CELLS];
  words_t settings_word;

  // Pick a settings word by its window index, 0 outside the window
  function automatic logic [TP_SCAN_W-1:0] pick_word(words_t words, logic [INDEX_W-1:0] index);
    pick_word = '0;
    for (int word = 0; word < TP_IND_COUNT; word++) begin
      if (index == INDEX_W'(word)) begin
        pick_word = words[word];
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Request decode

  assign channel_offset = req_r.index - CHANNEL_BASE;
  assign thr_offset = req_r.index - THR_BASE;
  assign is_channel = (req_r.target == IND_TP_SETTINGS) && (channel_offset < INDEX_W'(CHANNELS));
  assign is_thr = (req_r.target == IND_TP_SETTINGS) && (thr_offset < INDEX_W'(TP_CELLS));
  assign is_error = !(is_channel || is_thr);

  // Apply a write at the next bunch step; answer reads and errors at once
  assign apply = busy_r && req_r.write && !is_error && i_step;
  assign answer = busy_r && (is_error || !req_r.write || i_step);

  assign write_channel = tp_channel_cfg_t'(req_r.data[$bits(tp_channel_cfg_t)-1:0]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      rsp_valid_r <= 1'b0;
    end else begin
      rsp_valid_r <= answer;
      if (i_mreq_valid) begin
        busy_r <= 1'b1;
      end else if (answer) begin
        busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_mreq_valid) begin
      req_r <= i_mreq_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Settings, kept through a soft reset

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
    logic write;
    assign write = apply && is_channel && (channel_offset == INDEX_W'(channel));

    always_ff @(posedge i_clk) begin
      if (!i_hard_rst_n) begin
        offset_r[channel] <= '0;
        map_r[channel]    <= tp_cell_t'(channel / TP_CHANNELS_PER_CELL);
        enable_r[channel] <= 1'b1;
      end else if (write) begin
        offset_r[channel] <= write_channel.offset;
        map_r[channel]    <= write_channel.cell_index;
        enable_r[channel] <= write_channel.enable;
      end
    end

    assign o_offset[channel] = offset_r[channel];
    assign o_map[channel] = map_r[channel];
  end

  for (genvar cell_index = 0; cell_index < TP_CELLS; cell_index++) begin : g_cell
    logic write;
    assign write = apply && is_thr && (thr_offset == INDEX_W'(cell_index));

    always_ff @(posedge i_clk) begin
      if (!i_hard_rst_n) begin
        thr_r[cell_index] <= '0;
      end else if (write) begin
        thr_r[cell_index] <= req_r.data[TP_SUM_W-1:0];
      end
    end

    assign o_thr[cell_index] = thr_r[cell_index];
  end

  assign o_enable = enable_r;

  // ---------------------------------------------------------------------------
  // Settings words as target 3 reads them

  always_comb begin
    tp_channel_cfg_t channel_word;
    settings_word = '0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      channel_word = '0;
      channel_word.offset = offset_r[channel];
      channel_word.cell_index = map_r[channel];
      channel_word.enable = enable_r[channel];
      settings_word[TP_IND_CHANNEL_BASE+channel] = TP_SCAN_W'(channel_word);
    end
    for (int cell_index = 0; cell_index < TP_CELLS; cell_index++) begin
      settings_word[TP_IND_THR_BASE+cell_index] = TP_SCAN_W'(thr_r[cell_index]);
    end
  end

  // Answer the scan one cycle after its index
  always_ff @(posedge i_clk) begin
    scan_data_r <= pick_word(settings_word, INDEX_W'(i_scan_index));
  end

  // Report a write in the cycle the new value is in the flops
  always_ff @(posedge i_clk) begin
    if (!i_hard_rst_n) begin
      write_r <= 1'b0;
    end else begin
      write_r <= apply;
    end
  end

  assign o_scan_data = scan_data_r;
  assign o_write = write_r;

  // ---------------------------------------------------------------------------
  // Answer

  always_ff @(posedge i_clk) begin
    if (answer) begin
      rsp_data_r.error <= is_error;
      if (is_error) begin
        rsp_data_r.data <= '0;
      end else if (req_r.write) begin
        rsp_data_r.data <= req_r.data;
      end else begin
        rsp_data_r.data <= DATA_W'(pick_word(settings_word, req_r.index));
      end
    end
  end

  assign o_mrsp_valid = rsp_valid_r;
  assign o_mrsp_data  = rsp_data_r;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions

  initial begin
    if (CHANNELS > TP_IND_THR_BASE - TP_IND_CHANNEL_BASE
        || TP_IND_COUNT != TP_IND_THR_BASE + TP_CELLS) begin
      $fatal(1, "gr_tp_cfg: %0d channels overlap the threshold indices", CHANNELS);
    end
  end

  a_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mreq_valid |-> !busy_r)
  else $error("gr_tp_cfg: request while another is pending");

  a_answer_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mrsp_valid |=> !o_mrsp_valid)
  else $error("gr_tp_cfg: answer longer than one cycle");

  // Write report in the cycle the settings change
  a_change_reported :
  assert property (@(posedge i_clk) disable iff (!i_hard_rst_n) $changed(settings_word) |-> o_write)
  else $error("gr_tp_cfg: settings changed without a write report");

  a_report_after_write :
  assert property (@(posedge i_clk) disable iff (!i_hard_rst_n) o_write |-> $past(apply))
  else $error("gr_tp_cfg: write report without a write");

  a_answer_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mrsp_valid |-> $past(busy_r))
  else $error("gr_tp_cfg: answer without a request");

`endif

endmodule
