// Saturating status counters

module gr_cfg_counters
  import gr_pkg::*;
#(
    parameter  build_e BUILD   = BUILD_CONT,
    localparam int     COUNT_W = 32
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_wr_valid,
    input  logic         [           7:0] i_wr_addr,
    input  logic         [           7:0] i_rd_addr,
    output logic                          o_rd_hit,
    output logic         [           1:0] o_rd_offset,
    output logic         [   COUNT_W-1:0] o_rd_value,
    input  logic                          i_cnt_sec,
    input  logic                          i_cnt_ded,
    input  logic                          i_cnt_blind,
    input  logic                          i_cnt_overflow,
    input  logic                          i_cnt_veto,
    input  logic         [        CH_W:0] i_cnt_automask_n,
    input  fault_count_t                  i_cnt_timeout,
    input  fault_count_t                  i_cnt_stuck,
    input  logic                          i_cnt_truncated,
    input  logic                          i_cnt_wrong_phase,
    input  logic                          i_cnt_lost_valid,
    input  logic         [          15:0] i_cnt_lost_count,
    input  logic                          i_cnt_frame,
    input  fault_count_t                  i_cnt_ped_stale,
    input  logic                          i_cnt_dropped_hits,
    input  fault_count_t                  i_cnt_tp_lost,
    input  logic                          i_cnt_tp_missing,
    input  fault_count_t [FCNT_COUNT-1:0] i_cnt_fine,
    input  pulse_count_t                  i_cnt_gain_low,
    input  logic                          i_cnt_seu_reg,
    input  logic                          i_cnt_seu_shadow,
    input  logic                          i_cnt_shadow_err,
    input  logic                          i_cnt_reg_crc_err,
    input  logic                          i_cnt_tab_crc_err
);

  localparam int STEP_W = 16;
  localparam int COUNTERS = 26;

  // The first counters exist in the continuous build only
  localparam int CONT_ONLY = 6;
  localparam int FIRST_BUILT = (BUILD == BUILD_TRAIN) ? CONT_ONLY : 0;

  localparam logic [7:0] COUNTER_ADDR[COUNTERS] = '{
      GR_REG_CNT_TP_LOST,
      GR_REG_CNT_TP_MISSING,
      GR_REG_CNT_FINE_BAD_TAPS,
      GR_REG_CNT_FINE_NO_STAMP,
      GR_REG_CNT_FINE_NO_BUNCH,
      GR_REG_CNT_FINE_LOCK_LOSS,
      GR_REG_CNT_FCMD_SEC,
      GR_REG_CNT_FCMD_DED,
      GR_REG_CNT_BLIND,
      GR_REG_CNT_OVERFLOW,
      GR_REG_CNT_VETO,
      GR_REG_CNT_AUTOMASK,
      GR_REG_CNT_CONV_TIMEOUT,
      GR_REG_CNT_CONV_STUCK,
      GR_REG_CNT_TRUNCATED,
      GR_REG_CNT_WRONG_PHASE,
      GR_REG_CNT_SRESET_LOST,
      GR_REG_CNT_FRAMES,
      GR_REG_CNT_PED_STALE,
      GR_REG_CNT_GAIN_LOW,
      GR_REG_CNT_DROPPED_HITS,
      GR_REG_CNT_SEU_REG,
      GR_REG_CNT_SEU_SHADOW,
      GR_REG_CNT_SHADOW_ERR,
      GR_REG_CNT_REG_CRC_ERR,
      GR_REG_CNT_TAB_CRC_ERR
  };

  localparam int COUNTER_WIDTH[COUNTERS] = '{
      16,
      16,
      16,
      16,
      16,
      16,
      16,
      16,
      16,
      16,
      16,
      16,
      16,
      16,
      16,
      16,
      16,
      32,
      16,
      16,
      16,
      SEU_COUNT_W,
      SEU_COUNT_W,
      SEU_COUNT_W,
      SEU_COUNT_W,
      SEU_COUNT_W
  };

  typedef logic [STEP_W-1:0] step_t;
  typedef logic [COUNT_W-1:0] count_t;

  step_t step[COUNTERS];
  logic [COUNTERS-1:0][COUNT_W-1:0] count;
  logic [COUNTERS-1:0] clear;

  // Amount added this cycle
  assign step = '{
          step_t'(i_cnt_tp_lost),
          step_t'(i_cnt_tp_missing),
          step_t'(i_cnt_fine[FCNT_BAD_TAPS]),
          step_t'(i_cnt_fine[FCNT_NO_STAMP]),
          step_t'(i_cnt_fine[FCNT_NO_BUNCH]),
          step_t'(i_cnt_fine[FCNT_LOCK_LOSS]),
          step_t'(i_cnt_sec),
          step_t'(i_cnt_ded),
          step_t'(i_cnt_blind),
          step_t'(i_cnt_overflow),
          step_t'(i_cnt_veto),
          step_t'(i_cnt_automask_n),
          step_t'(i_cnt_timeout),
          step_t'(i_cnt_stuck),
          step_t'(i_cnt_truncated),
          step_t'(i_cnt_wrong_phase),
          i_cnt_lost_valid ? i_cnt_lost_count : '0,
          step_t'(i_cnt_frame),
          step_t'(i_cnt_ped_stale),
          step_t'(i_cnt_gain_low),
          step_t'(i_cnt_dropped_hits),
          step_t'(i_cnt_seu_reg),
          step_t'(i_cnt_seu_shadow),
          step_t'(i_cnt_shadow_err),
          step_t'(i_cnt_reg_crc_err),
          step_t'(i_cnt_tab_crc_err)
      };

  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_counter
    localparam int WIDTH = COUNTER_WIDTH[counter];
    localparam int BYTES = WIDTH / 8;

    logic [WIDTH-1:0] value_r;
    logic [  WIDTH:0] sum;

    // Clear on a write to any byte of the counter
    assign clear[counter] = i_wr_valid && (i_wr_addr >= COUNTER_ADDR[counter])
        && (i_wr_addr < 8'(COUNTER_ADDR[counter] + BYTES));

    // Add and saturate; a clear wins over an increment
    assign sum = {1'b0, value_r} + (WIDTH + 1)'(step[counter]);

    if (BUILD == BUILD_TRAIN && counter < CONT_ONLY) begin : g_absent
      logic unused_sum;

      assign value_r = '0;
      assign unused_sum = ^sum;
    end else begin : g_kept
      always_ff @(posedge i_clk) begin
        if (!i_rst_n || clear[counter]) begin
          value_r <= '0;
        end else if (sum[WIDTH]) begin
          value_r <= '1;
        end else begin
          value_r <= sum[WIDTH-1:0];
        end
      end
    end

    assign count[counter] = count_t'(value_r);
  end

  // Find the counter holding the read address
  always_comb begin
    o_rd_hit    = 1'b0;
    o_rd_offset = '0;
    o_rd_value  = '0;
    for (int counter = FIRST_BUILT; counter < COUNTERS; counter++) begin
      if (i_rd_addr >= COUNTER_ADDR[counter]
          && i_rd_addr < 8'(COUNTER_ADDR[counter] + COUNTER_WIDTH[counter] / 8)) begin
        o_rd_hit    = 1'b1;
        o_rd_offset = 2'(i_rd_addr - COUNTER_ADDR[counter]);
        o_rd_value  = count[counter];
      end
    end
  end

`ifndef SYNTHESIS

  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_check
    a_monotonic :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) && !$past(
        clear[counter]
    ) |-> count[counter] >= $past(
        count[counter]
    ));

    a_cleared :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) clear[counter] |=> count[counter] == '0);
  end

`endif

endmodule
