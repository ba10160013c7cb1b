// Pedestal statistics

module gr_ped_stats
  import gr_pkg::*;
#(
    parameter int CHANNELS = 64,
    parameter int TABLE_ADDR_W = 7
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_hard_rst_n,

    // Control and status through the indirect window
    input  logic           i_control_write,
    input  logic    [63:0] i_control_data,
    input  logic           i_mask_write,
    input  chmask_t        i_mask_data,
    output logic    [63:0] o_status,
    output chmask_t        o_mask,
    output chmask_t        o_unfilled,
    output logic           o_running,

    // Resolution and gain mode of the stream
    input res_t i_res_code,
    input logic i_res_change,
    input logic i_mode_change,

    // Channel entry in the first stage of the stream pipeline
    input logic  i_sample_valid,
    input logic  i_sample_dual,
    input ch_t   i_sample_ch,
    input logic  i_sample_gain,
    input code_t i_sample_code,
    input code_t i_sample_other,

    // Table port, lent by the stream between columns
    output logic                    o_fin_request,
    input  logic                    i_fin_grant,
    output logic                    o_tab_en,
    output logic                    o_tab_we,
    output logic [TABLE_ADDR_W-1:0] o_tab_addr,
    output logic [            63:0] o_tab_wdata,
    input  logic [            63:0] i_tab_rdata
);

  localparam int K_MIN = 4;
  localparam int K_MAX = 10;
  localparam int COUNT_W = K_MAX + 1;
  localparam int SUM_W = CODE_W + K_MAX;
  localparam int SQUARE_W = 2 * CODE_W;
  localparam int SQSUM_W = SQUARE_W + K_MAX;
  localparam int PRODUCT_W = 2 * SUM_W;
  localparam int VAR_W = 32;
  localparam int ROOT_W = 16;
  localparam int ACC_ADDR_W = 7;
  localparam int ACC_DEPTH = 128;
  localparam int MUL_COUNT_W = $clog2(SUM_W + 1);
  localparam int THR_SUM_W = 24;

  // Status bits of index 0
  localparam int STAT_BIT_BUSY = 0;
  localparam int STAT_BIT_DONE = 1;
  localparam int STAT_BIT_ABORTED = 2;
  localparam int STAT_BIT_RES_ABORT = 3;
  localparam int STAT_BIT_K = 4;
  localparam int STAT_BIT_GAIN = 8;
  localparam int STAT_BIT_MODE_ABORT = 9;

  // Control bits of index 0
  localparam int CONTROL_GAIN = 4;
  localparam int CONTROL_START = 8;
  localparam int CONTROL_ABORT = 9;

  typedef enum logic [3:0] {
    FIN_IDLE   = 4'd0,
    FIN_WAIT   = 4'd1,
    FIN_NEXT   = 4'd2,
    FIN_READ   = 4'd3,
    FIN_LOAD   = 4'd4,
    FIN_SQUARE = 4'd5,
    FIN_DIFF   = 4'd6,
    FIN_BORROW = 4'd7,
    FIN_ROOT   = 4'd8,
    FIN_NSIG   = 4'd9,
    FIN_THR    = 4'd10,
    FIN_WRITE  = 4'd11
  } fin_state_e;

  typedef struct packed {
    logic [63-SUM_W-SQSUM_W:0] pad;
    logic [SUM_W-1:0] total;
    logic [SQSUM_W-1:0] squares;
  } acc_entry_t;

  // Run control, kept through a core soft reset
  logic running_r;
  logic done_r;
  logic aborted_r;
  logic res_abort_r;
  logic mode_abort_r;
  logic [3:0] k_r;
  logic gain_r;
  res_t run_res_r;
  chmask_t mask_r;
  chmask_t run_mask_r;
  chmask_t unfilled_r;
  logic [COUNT_W-1:0] count_r[CHANNELS];
  chmask_t full_r;
  logic all_full;
  logic start;
  logic stop;
  logic [3:0] k_clamped;
  res_t res_clamped;

  // Sample pipeline
  logic take;
  logic run_gain;
  code_t sample;
  logic first;
  logic a1_valid_r;
  ch_t a1_ch_r;
  code_t a1_code_r;
  logic a1_first_r;
  logic a2_valid_r;
  ch_t a2_ch_r;
  code_t a2_code_r;
  logic [SQUARE_W-1:0] a2_square_r;
  logic [SUM_W-1:0] a2_sum_r;
  logic [SQSUM_W-1:0] a2_sqsum_r;
  logic a3_valid_r;
  ch_t a3_ch_r;
  acc_entry_t a3_acc_r;
  logic [COUNT_W-1:0] target;

  // Accumulator port
  logic acc_en;
  logic acc_we;
  logic [ACC_ADDR_W-1:0] acc_addr;
  acc_entry_t acc_wdata;
  logic [63:0] acc_rdata;
  acc_entry_t acc_read;

  // Finalization
  fin_state_e fin_state_r;
  fin_state_e fin_state_nxt;
  ch_t fin_ch_r;
  logic fin_last;
  logic [PRODUCT_W-1:0] fin_scaled_r;
  ped_entry_t fin_entry_r;
  logic [PED_W-1:0] fin_ped_r;
  logic [PRODUCT_W-1:0] fin_diff_r;
  logic fin_borrow_r;
  logic [VAR_W-1:0] fin_variance;
  logic [ROOT_W-1:0] fin_rms_r;
  logic [THR_SUM_W-1:0] fin_thr_sum;
  logic [PRODUCT_W-1:0] product_r;
  logic [SUM_W-1:0] multiplicand_r;
  logic [MUL_COUNT_W-1:0] mul_count_r;
  logic [SUM_W:0] mul_sum;
  logic mul_start;
  logic mul_done;
  logic root_start;
  logic root_done;
  logic root_busy;
  logic [ROOT_W-1:0] root;
  logic [TABLE_ADDR_W-1:0] fin_tab_addr;

  // ---------------------------------------------------------------------------
  // Run control

  always_comb begin
    k_clamped = i_control_data[3:0];
    if (i_control_data[3:0] < 4'(K_MIN)) begin
      k_clamped = 4'(K_MIN);
    end else if (i_control_data[3:0] > 4'(K_MAX)) begin
      k_clamped = 4'(K_MAX);
    end
    res_clamped = i_res_code;
    if (i_res_code > res_t'(RES_MAX - RES_MIN)) begin
      res_clamped = res_t'(RES_MAX - RES_MIN);
    end
  end

  assign start = i_control_write && i_control_data[CONTROL_START] && !o_status[STAT_BIT_BUSY];
  assign all_full = &(full_r | ~run_mask_r);
  assign stop = running_r && (all_full || !i_rst_n || i_res_change || i_mode_change
                              || (i_control_write && i_control_data[CONTROL_ABORT]));

  always_ff @(posedge i_clk) begin
    if (!i_hard_rst_n) begin
      running_r <= 1'b0;
      done_r <= 1'b0;
      aborted_r <= 1'b0;
      res_abort_r <= 1'b0;
      mode_abort_r <= 1'b0;
      k_r <= 4'(K_MIN);
      gain_r <= 1'b0;
      run_res_r <= '0;
      mask_r <= '0;
      run_mask_r <= '0;
      unfilled_r <= '0;
    end else begin
      if (i_mask_write) begin
        mask_r <= i_mask_data & chmask_t'((65'd1 << CHANNELS) - 65'd1);
      end
      if (start) begin
        running_r <= 1'b1;
        done_r <= 1'b0;
        aborted_r <= 1'b0;
        res_abort_r <= 1'b0;
        mode_abort_r <= 1'b0;
        k_r <= k_clamped;
        gain_r <= i_control_data[CONTROL_GAIN];
        run_res_r <= res_clamped;
        run_mask_r <= mask_r;
        unfilled_r <= '0;
      end else if (i_control_write && !o_status[STAT_BIT_BUSY]) begin
        k_r <= k_clamped;
        gain_r <= i_control_data[CONTROL_GAIN];
      end
      if (stop) begin
        running_r <= 1'b0;
        aborted_r <= !all_full;
        res_abort_r <= !all_full && i_res_change && i_rst_n;
        mode_abort_r <= !all_full && i_mode_change && i_rst_n;
        unfilled_r <= run_mask_r & ~full_r;
      end
      if (fin_state_r != FIN_IDLE && fin_state_nxt == FIN_IDLE) begin
        done_r <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sample counts

  // Take the run's gain from every channel in a dual mode, and in EXTERNAL only
  // the channels whose picked gain is the run's
  assign run_gain = (i_sample_gain == gain_r);
  assign sample = run_gain ? i_sample_code : i_sample_other;
  assign take = i_sample_valid && running_r && i_rst_n && (run_gain || i_sample_dual)
      && (int'(i_sample_ch) < CHANNELS) && run_mask_r[i_sample_ch] && !full_r[i_sample_ch];
  assign target = COUNT_W'(1) << k_r;

  for (genvar channel = CHANNELS; channel < CH_MAX; channel++) begin : g_no_count
    assign full_r[channel] = 1'b0;
  end

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_count
    always_ff @(posedge i_clk) begin
      if (!i_hard_rst_n || start) begin
        count_r[channel] <= '0;
        full_r[channel]  <= 1'b0;
      end else if (a3_valid_r && int'(a3_ch_r) == channel) begin
        count_r[channel] <= count_r[channel] + COUNT_W'(1);
        full_r[channel]  <= (count_r[channel] + COUNT_W'(1) == target);
      end
    end
  end

  // Select the count of the sampled channel with a mux bounded to the channels
  always_comb begin
    first = 1'b1;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (int'(i_sample_ch) == channel) begin
        first = (count_r[channel] == '0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sample pipeline: read, square, add, write back

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a1_valid_r <= 1'b0;
      a2_valid_r <= 1'b0;
      a3_valid_r <= 1'b0;
    end else begin
      a1_valid_r <= take;
      a2_valid_r <= a1_valid_r;
      a3_valid_r <= a2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    a1_ch_r <= i_sample_ch;
    a1_code_r <= sample;
    a1_first_r <= first;
    a2_ch_r <= a1_ch_r;
    a2_code_r <= a1_code_r;
    a2_square_r <= a1_code_r * a1_code_r;
    a2_sum_r <= a1_first_r ? '0 : acc_read.total;
    a2_sqsum_r <= a1_first_r ? '0 : acc_read.squares;
    a3_ch_r <= a2_ch_r;
    a3_acc_r.pad <= '0;
    a3_acc_r.total <= a2_sum_r + SUM_W'(a2_code_r);
    a3_acc_r.squares <= a2_sqsum_r + SQSUM_W'(a2_square_r);
  end

  // ---------------------------------------------------------------------------
  // Accumulator RAM

  always_comb begin
    acc_en = 1'b0;
    acc_we = 1'b0;
    acc_addr = ACC_ADDR_W'(i_sample_ch);
    acc_wdata = a3_acc_r;
    if (a3_valid_r) begin
      acc_en   = 1'b1;
      acc_we   = 1'b1;
      acc_addr = ACC_ADDR_W'(a3_ch_r);
    end else if (take) begin
      acc_en = 1'b1;
    end else if (fin_state_r == FIN_READ) begin
      acc_en   = 1'b1;
      acc_addr = ACC_ADDR_W'(fin_ch_r);
    end
  end

  assign acc_read = acc_entry_t'(acc_rdata);

  gr_ram_sp #(
      .WIDTH(64),
      .DEPTH(ACC_DEPTH)
  ) u_acc_ram (
      .i_clk  (i_clk),
      .i_en   (acc_en),
      .i_we   (acc_we),
      .i_addr (acc_addr),
      .i_wdata(acc_wdata),
      .o_rdata(acc_rdata)
  );

  // ---------------------------------------------------------------------------
  // Finalization sequencer

  assign fin_last = (int'(fin_ch_r) == CHANNELS - 1);
  assign fin_tab_addr = gain_r ? TABLE_ADDR_W'(CHANNELS) + TABLE_ADDR_W'(fin_ch_r)
                               : TABLE_ADDR_W'(fin_ch_r);

  always_comb begin
    fin_state_nxt = fin_state_r;
    mul_start = 1'b0;
    root_start = 1'b0;
    case (fin_state_r)
      FIN_IDLE: begin
        if (stop) begin
          fin_state_nxt = FIN_WAIT;
        end
      end
      FIN_WAIT: begin
        if (i_fin_grant && !a1_valid_r && !a2_valid_r && !a3_valid_r) begin
          fin_state_nxt = FIN_NEXT;
        end
      end
      FIN_NEXT: begin
        if (run_mask_r[fin_ch_r] && full_r[fin_ch_r]) begin
          fin_state_nxt = FIN_READ;
        end else if (fin_last) begin
          fin_state_nxt = FIN_IDLE;
        end
      end
      FIN_READ: fin_state_nxt = FIN_LOAD;
      FIN_LOAD: begin
        fin_state_nxt = FIN_SQUARE;
        mul_start = 1'b1;
      end
      FIN_SQUARE: begin
        if (mul_done) begin
          fin_state_nxt = FIN_DIFF;
        end
      end
      FIN_DIFF: fin_state_nxt = FIN_BORROW;
      FIN_BORROW: fin_state_nxt = FIN_ROOT;
      FIN_ROOT: begin
        if (!root_busy && !root_done) begin
          root_start = 1'b1;
        end
        if (root_done) begin
          fin_state_nxt = FIN_NSIG;
          mul_start = 1'b1;
        end
      end
      FIN_NSIG: begin
        if (mul_done) begin
          fin_state_nxt = FIN_THR;
        end
      end
      FIN_THR: fin_state_nxt = FIN_WRITE;
      FIN_WRITE: fin_state_nxt = fin_last ? FIN_IDLE : FIN_NEXT;
      default: fin_state_nxt = FIN_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_hard_rst_n) begin
      fin_state_r <= FIN_IDLE;
      fin_ch_r <= '0;
    end else begin
      fin_state_r <= fin_state_nxt;
      if (fin_state_r == FIN_WAIT) begin
        fin_ch_r <= '0;
      end else if ((fin_state_r == FIN_NEXT && fin_state_nxt == FIN_NEXT)
                   || fin_state_r == FIN_WRITE) begin
        fin_ch_r <= fin_ch_r + ch_t'(1);
      end
    end
  end

  // Form the mean with rounding and the scaled variance, subtracting in two halves to meet
  // the core clock
  always_ff @(posedge i_clk) begin
    case (fin_state_r)
      FIN_LOAD: begin
        fin_scaled_r <= PRODUCT_W'(acc_read.squares) << k_r;
        fin_entry_r <= ped_entry_t'(i_tab_rdata);
        fin_ped_r <= PED_W'(({acc_read.total, 4'b0} + (SUM_W + 4)'(1 << (k_r - 1))) >> k_r);
      end
      FIN_DIFF: begin
        {fin_borrow_r, fin_diff_r[SUM_W-1:0]} <= {1'b0, fin_scaled_r[SUM_W-1:0]}
            - {1'b0, product_r[SUM_W-1:0]};
      end
      FIN_BORROW: begin
        fin_diff_r[PRODUCT_W-1:SUM_W] <= fin_scaled_r[PRODUCT_W-1:SUM_W]
            - product_r[PRODUCT_W-1:SUM_W] - SUM_W'(fin_borrow_r);
      end
      FIN_ROOT: begin
        fin_rms_r <= root;
      end
      default: ;
    endcase
  end

  // Multiply one bit per cycle, for the squared sum and then for nsig times rms
  assign mul_sum = {1'b0, product_r[PRODUCT_W-1:SUM_W]} + (product_r[0] ? {1'b0, multiplicand_r} : '0);
  assign mul_done = (mul_count_r == '0) && (fin_state_r == FIN_SQUARE || fin_state_r == FIN_NSIG)
      && !mul_start;

  always_ff @(posedge i_clk) begin
    if (!i_hard_rst_n) begin
      mul_count_r <= '0;
    end else if (mul_start) begin
      mul_count_r <= MUL_COUNT_W'(SUM_W);
    end else if (mul_count_r != '0) begin
      mul_count_r <= mul_count_r - MUL_COUNT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (mul_start && fin_state_r == FIN_LOAD) begin
      multiplicand_r <= acc_read.total;
      product_r <= PRODUCT_W'(acc_read.total);
    end else if (mul_start) begin
      multiplicand_r <= SUM_W'(root);
      product_r <= PRODUCT_W'(fin_entry_r.nsig);
    end else if (mul_count_r != '0) begin
      product_r <= {mul_sum, product_r[SUM_W-1:1]};
    end
  end

  // Scale the variance to eight fractional bits
  assign fin_variance = VAR_W'(fin_diff_r >> ({k_r, 1'b0} - 5'd8));

  gr_ped_isqrt #(
      .ROOT_W(ROOT_W)
  ) u_isqrt (
      .i_clk  (i_clk),
      .i_rst_n(i_hard_rst_n),
      .i_start(root_start),
      .i_value(fin_variance),
      .o_busy (root_busy),
      .o_done (root_done),
      .o_root (root)
  );

  logic unused_bits;
  assign unused_bits = ^acc_read.pad;

  // Add the scaled spread to the pedestal and saturate
  assign fin_thr_sum = THR_SUM_W'(fin_ped_r) + THR_SUM_W'(product_r >> 2);

  always_comb begin
    ped_entry_t entry;
    entry = fin_entry_r;
    entry.res_tag = run_res_r;
    entry.ped = fin_ped_r;
    entry.rms = fin_rms_r;
    entry.thr = (fin_thr_sum[THR_SUM_W-1:PED_W] != '0) ? '1 : fin_thr_sum[PED_W-1:0];
    o_tab_wdata = 64'(entry);
  end

  assign o_tab_en = (fin_state_r == FIN_READ) || (fin_state_r == FIN_WRITE);
  assign o_tab_we = (fin_state_r == FIN_WRITE);
  assign o_tab_addr = fin_tab_addr;

  // Ask for the port as soon as the last bucket fills, one cycle before the stop takes effect.
  // The sample pipeline is one stage longer than the stream's, so a column's last sample can
  // fill the run just as the stream would take the next column.
  assign o_fin_request = (fin_state_r != FIN_IDLE) || (running_r && all_full);

  // ---------------------------------------------------------------------------
  // Status

  always_comb begin
    o_status = '0;
    o_status[STAT_BIT_BUSY] = running_r || (fin_state_r != FIN_IDLE);
    o_status[STAT_BIT_DONE] = done_r;
    o_status[STAT_BIT_ABORTED] = aborted_r;
    o_status[STAT_BIT_RES_ABORT] = res_abort_r;
    o_status[STAT_BIT_K+:4] = k_r;
    o_status[STAT_BIT_GAIN] = gain_r;
    o_status[STAT_BIT_MODE_ABORT] = mode_abort_r;
  end

  assign o_mask = mask_r;
  assign o_unfilled = unfilled_r;
  assign o_running = running_r;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions

  a_port_free_for_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(take && a3_valid_r))
  else $error("gr_ped_stats: sample read meets a write-back");

  a_no_hazard :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take |-> !((a1_valid_r && a1_ch_r == i_sample_ch) || (a2_valid_r && a2_ch_r == i_sample_ch)
                 || (a3_valid_r && a3_ch_r == i_sample_ch)))
  else $error("gr_ped_stats: channel sampled while its previous sample is in flight");

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_hard_rst_n)
      a3_valid_r |-> (count_r[a3_ch_r] < target))
  else $error("gr_ped_stats: bucket past 2^K samples");

  a_fin_with_grant :
  assert property (@(posedge i_clk) disable iff (!i_hard_rst_n) o_tab_en |-> i_fin_grant)
  else $error("gr_ped_stats: table port used without the grant");

  a_fin_quiet_pipe :
  assert property (@(posedge i_clk) disable iff (!i_hard_rst_n)
      (fin_state_r == FIN_READ) |-> !(a3_valid_r || take))
  else $error("gr_ped_stats: finalization read meets a sample");

  // Sample of the run's gain, by the rule of the mode
  a_external_gain_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (take && !i_sample_dual) |-> (i_sample_gain == gain_r))
  else $error("gr_ped_stats: EXTERNAL sample of the other gain");

  a_sample_of_run_gain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |=> (a1_code_r == $past(
      (i_sample_gain == gain_r) ? i_sample_code : i_sample_other
  )))
  else $error("gr_ped_stats: sample is not the code of the run's gain");

  a_dual_every_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_sample_valid && i_sample_dual && running_r && int'(i_sample_ch) < CHANNELS
       && run_mask_r[i_sample_ch] && !full_r[i_sample_ch]) |-> take)
  else $error("gr_ped_stats: enabled channel skipped in a dual mode");

  // A gain-mode change ends a busy run with its flags
  a_mode_change_aborts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (running_r && i_mode_change && !all_full) |=> (!running_r && aborted_r && mode_abort_r))
  else $error("gr_ped_stats: gain-mode change left the run or its flags");

  a_variance_fits :
  assert property (@(posedge i_clk) disable iff (!i_hard_rst_n)
      (fin_state_r == FIN_ROOT) |-> ((fin_diff_r >> ({k_r, 1'b0} - 5'd8)) >> VAR_W) == '0)
  else $error("gr_ped_stats: variance wider than %0d bits", VAR_W);
`endif

endmodule
