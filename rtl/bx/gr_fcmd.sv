// Fast command decoder and bunch counters

module gr_fcmd
  import gr_pkg::*;
#(
    parameter build_e BUILD = BUILD_CONT
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic         [        7:0] i_fcmd,
    input  logic                       i_run,
    input  logic                       i_cal_en,
    input  logic                       i_pwr_force,
    input  bcid_t                      i_bc0_offset,
    input  logic                       i_start_acq,
    input  logic                       i_start_conv_n,
    input  logic         [       15:0] i_fe_settle,
    input  logic         [       15:0] i_adc_settle,
    input  logic                       i_hit_any,
    input  logic                       i_col_sat,
    input  logic                       i_event_end,
    input  logic                       i_chain_dropping,
    input  logic                       i_sreset_done,
    input  logic                       i_token,
    input  logic                       i_end_readout,
    input  logic                       i_token_wrong,
    output ts_t                        o_ts,
    output bcid_t                      o_bcid,
    output fcmd_dec_t                  o_dec,
    output evnum_t                     o_evnum,
    output logic                       o_running,
    output logic                       o_boundary,
    output logic                       o_jump_valid,
    output ts_t                        o_jump_ts,
    output bcid_t                      o_jump_prev_bcid,
    output logic                       o_cmd_error,
    output logic                       o_cnt_sec,
    output logic                       o_cnt_ded,
    output logic                       o_cal_pulse,
    output logic                       o_pwr_analog,
    output logic                       o_pwr_adc,
    output logic                       o_pwr_link,
    output bcid_t                      o_status_bcid,
    output evnum_t                     o_status_evcount,
    output logic         [ORBIT_W-1:0] o_status_orbit,
    output logic                       o_status_running,
    output wrap_t                      o_wrap,
    output logic                       o_conv_start,
    output logic                       o_train_sat,
    output logic                       o_map_valid,
    output logic                       o_map_lost,
    output logic                       o_chip_sat,
    output logic                       o_busy,
    output train_phase_e               o_phase,
    output logic                       o_cnt_wrong_phase,
    output logic                       o_status_train
);

  localparam int CODE_BITS = 8;
  localparam int DATA_BITS = 4;
  localparam int SYNDROME_BITS = 3;

  // A jump record older than the longest latency can only alias through the
  // 9-bit TS, so it is dropped after this many bunches.
  localparam int JUMP_SPAN = 256;

  typedef logic [CODE_BITS-1:0] code_word_t;
  typedef logic [ORBIT_W-1:0] orbit_t;

  // Input stage
  code_word_t code_r;

  // Decoder
  logic [SYNDROME_BITS-1:0] syndrome;
  logic parity_odd;
  logic single_error;
  logic double_error;
  logic [DATA_BITS-1:0] flip;
  logic [DATA_BITS-1:0] data;
  fcmd_dec_t dec;
  logic jump;

  // Decision stage
  ts_t ts_r;
  ts_t ts_nxt;
  bcid_t bcid_r;
  bcid_t bcid_step;
  bcid_t bcid_nxt;
  orbit_t orbit_r;
  orbit_t orbit_nxt;
  fcmd_dec_t dec_r;
  logic jump_valid_r;
  logic jump_valid_nxt;
  ts_t jump_ts_r;
  ts_t jump_ts_nxt;
  bcid_t jump_prev_bcid_r;
  bcid_t jump_prev_bcid_nxt;
  logic cmd_error_r;
  logic cnt_sec_r;
  logic cal_pulse_r;

  // Run control, from CTRL.RUN or the train sequencer
  logic running;
  logic acq_start;
  logic boundary;
  evnum_t evnum;
  evnum_t status_evcount;
  logic pwr_analog;
  logic pwr_adc;
  logic pwr_link;

  // Sample the command of this bunch
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_r <= '0;
    end else begin
      code_r <= i_fcmd;
    end
  end

  // Check the code word
  assign syndrome = {
    code_r[3] ^ code_r[4] ^ code_r[5] ^ code_r[6],
    code_r[1] ^ code_r[2] ^ code_r[5] ^ code_r[6],
    code_r[0] ^ code_r[2] ^ code_r[4] ^ code_r[6]
  };
  assign parity_odd = ^code_r;
  assign single_error = parity_odd;
  assign double_error = !parity_odd && (syndrome != '0);

  // Correct a single error at bit syndrome - 1, of which only the data bits matter
  assign flip = {
    single_error && syndrome == 3'd7,
    single_error && syndrome == 3'd6,
    single_error && syndrome == 3'd5,
    single_error && syndrome == 3'd3
  };
  assign data = {code_r[6], code_r[5], code_r[4], code_r[2]} ^ flip;

  // Expand the command, dropping double errors and reserved codes.
  // The train build ignores BC0, RESYNC and ACCEPT.
  always_comb begin
    dec = '0;
    if (!double_error) begin
      case (data)
        CMD_BC0: dec.bc0 = 1'b1;
        CMD_ACCEPT: dec.accept = 1'b1;
        CMD_ACCEPT_BC0: begin
          dec.accept = 1'b1;
          dec.bc0    = 1'b1;
        end
        CMD_CAL_PULSE: dec.cal_pulse = 1'b1;
        CMD_RESYNC: dec.resync = 1'b1;
        CMD_ECR: dec.ecr = 1'b1;
        default: ;
      endcase
    end
    if (BUILD == BUILD_TRAIN) begin
      dec.accept = 1'b0;
      dec.bc0    = 1'b0;
      dec.resync = 1'b0;
    end
  end

  assign jump = dec.bc0 || dec.resync;

  // Count bunches and orbits; the train build restarts the BCID with acquisition
  assign ts_nxt = ts_r + 1'b1;
  assign bcid_step = bcid_r + 1'b1;
  always_comb begin
    bcid_nxt = bcid_step;
    if (jump) begin
      bcid_nxt = i_bc0_offset;
    end else if (acq_start) begin
      bcid_nxt = '0;
    end
  end
  assign orbit_nxt = orbit_r + orbit_t'(dec.bc0);

  // Record the last BC0 or RESYNC
  always_comb begin
    jump_valid_nxt     = jump_valid_r;
    jump_ts_nxt        = jump_ts_r;
    jump_prev_bcid_nxt = jump_prev_bcid_r;
    if (jump) begin
      jump_valid_nxt     = 1'b1;
      jump_ts_nxt        = ts_nxt;
      jump_prev_bcid_nxt = bcid_step;
    end else if (ts_t'(ts_nxt - jump_ts_r) == ts_t'(JUMP_SPAN)) begin
      jump_valid_nxt = 1'b0;
    end
  end

  // Register the decision-cycle outputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ts_r             <= '0;
      bcid_r           <= '0;
      orbit_r          <= '0;
      dec_r            <= '0;
      jump_valid_r     <= 1'b0;
      jump_ts_r        <= '0;
      jump_prev_bcid_r <= '0;
      cmd_error_r      <= 1'b0;
      cnt_sec_r        <= 1'b0;
      cal_pulse_r      <= 1'b0;
    end else begin
      ts_r             <= ts_nxt;
      bcid_r           <= bcid_nxt;
      orbit_r          <= orbit_nxt;
      dec_r            <= dec;
      jump_valid_r     <= jump_valid_nxt;
      jump_ts_r        <= jump_ts_nxt;
      jump_prev_bcid_r <= jump_prev_bcid_nxt;
      cmd_error_r      <= double_error;
      cnt_sec_r        <= single_error;
      cal_pulse_r      <= dec.cal_pulse && i_cal_en;
    end
  end

  if (BUILD == BUILD_TRAIN) begin : g_train
    wrap_t wrap_r;
    wrap_t wrap_nxt;
    train_num_t train_num;
    train_num_t train_count;
    logic unused_cont;

    gr_fcmd_train u_train (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_start_acq      (i_start_acq),
        .i_start_conv_n   (i_start_conv_n),
        .i_fe_settle      (i_fe_settle),
        .i_adc_settle     (i_adc_settle),
        .i_pwr_force      (i_pwr_force),
        .i_ecr            (dec_r.ecr),
        .i_hit_any        (i_hit_any),
        .i_col_sat        (i_col_sat),
        .i_event_end      (i_event_end),
        .i_dropping       (i_chain_dropping),
        .i_sreset_done    (i_sreset_done),
        .i_token          (i_token),
        .i_end_readout    (i_end_readout),
        .i_token_wrong    (i_token_wrong),
        .o_running        (running),
        .o_acq_start      (acq_start),
        .o_boundary       (boundary),
        .o_conv_start     (o_conv_start),
        .o_train_sat      (o_train_sat),
        .o_map_valid      (o_map_valid),
        .o_map_lost       (o_map_lost),
        .o_chip_sat       (o_chip_sat),
        .o_busy           (o_busy),
        .o_phase          (o_phase),
        .o_cnt_wrong_phase(o_cnt_wrong_phase),
        .o_pwr_analog     (pwr_analog),
        .o_pwr_adc        (pwr_adc),
        .o_pwr_link       (pwr_link),
        .o_train_num      (train_num),
        .o_train_count    (train_count)
    );

    // Count BCID wraps from the start of acquisition
    always_comb begin
      wrap_nxt = wrap_r;
      if (acq_start) begin
        wrap_nxt = '0;
      end else if (bcid_step == '0) begin
        wrap_nxt = wrap_r + 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wrap_r <= '0;
      end else begin
        wrap_r <= wrap_nxt;
      end
    end

    assign evnum = evnum_t'(train_num);
    assign status_evcount = evnum_t'(train_count);
    assign o_wrap = wrap_r;
    assign o_status_train = !(o_phase inside {PHASE_IDLE, PHASE_DONE});

    // CTRL.RUN and the BC0 offset act in the continuous build only
    assign unused_cont = ^{i_run, i_bc0_offset};
  end else begin : g_cont
    logic   run_sample_r;
    logic   running_r;
    logic   boundary_r;
    logic   power_r;
    evnum_t evnum_r;
    evnum_t evnum_nxt;
    logic   unused_train;

    // Number the next accept from the previous bunch's command
    always_comb begin
      evnum_nxt = evnum_r;
      if (dec_r.ecr) begin
        evnum_nxt = '0;
      end else if (dec_r.accept && running_r) begin
        evnum_nxt = evnum_r + 1'b1;
      end
    end

    // Run from CTRL.RUN, sampled with the command
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        run_sample_r <= 1'b0;
        running_r    <= 1'b0;
        boundary_r   <= 1'b0;
        power_r      <= 1'b0;
        evnum_r      <= '0;
      end else begin
        run_sample_r <= i_run;
        running_r    <= run_sample_r;
        boundary_r   <= dec.resync || (run_sample_r && !running_r);
        power_r      <= run_sample_r || i_pwr_force;
        evnum_r      <= evnum_nxt;
      end
    end

    assign running = running_r;
    assign acq_start = 1'b0;
    assign boundary = boundary_r;
    assign evnum = evnum_r;
    assign status_evcount = evnum_r;
    assign pwr_analog = power_r;
    assign pwr_adc = power_r;
    assign pwr_link = power_r;

    // The top drives o_busy itself, and gr_colmgr registers the saturation
    assign o_wrap = '0;
    assign o_conv_start = 1'b0;
    assign o_train_sat = 1'b0;
    assign o_map_valid = 1'b0;
    assign o_map_lost = 1'b0;
    assign o_chip_sat = i_col_sat;
    assign o_busy = 1'b0;
    assign o_phase = PHASE_IDLE;
    assign o_cnt_wrong_phase = 1'b0;
    assign o_status_train = 1'b0;

    assign unused_train = ^{
      i_start_acq,
      i_start_conv_n,
      i_fe_settle,
      i_adc_settle,
      i_hit_any,
      i_event_end,
      i_chain_dropping,
      i_sreset_done,
      i_token,
      i_end_readout,
      i_token_wrong
    };
  end

  assign o_ts             = ts_r;
  assign o_bcid           = bcid_r;
  assign o_dec            = dec_r;
  assign o_evnum          = evnum;
  assign o_running        = running;
  assign o_boundary       = boundary;
  assign o_jump_valid     = jump_valid_r;
  assign o_jump_ts        = jump_ts_r;
  assign o_jump_prev_bcid = jump_prev_bcid_r;
  assign o_cmd_error      = cmd_error_r;
  assign o_cnt_sec        = cnt_sec_r;
  assign o_cnt_ded        = cmd_error_r;
  assign o_cal_pulse      = cal_pulse_r;
  assign o_pwr_analog     = pwr_analog;
  assign o_pwr_adc        = pwr_adc;
  assign o_pwr_link       = pwr_link;
  assign o_status_bcid    = bcid_r;
  assign o_status_evcount = status_evcount;
  assign o_status_orbit   = orbit_r;
  assign o_status_running = running;

`ifndef SYNTHESIS

  // Previous decision cycle, for the checks below
  logic checked_r;
  ts_t ts_last_r;
  bcid_t bcid_last_r;
  logic running_last_r;
  logic [3:0] command_kinds;

  always_ff @(posedge i_clk) begin
    checked_r      <= i_rst_n;
    ts_last_r      <= o_ts;
    bcid_last_r    <= o_bcid;
    running_last_r <= o_running;
  end

  assign command_kinds = {o_dec.accept || o_dec.bc0, o_dec.cal_pulse, o_dec.resync, o_dec.ecr};

  // One command per bunch, ACCEPT_BC0 being the only pair
  a_one_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(command_kinds));

  a_error_is_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmd_error |-> o_dec == '0);

  a_sec_or_ded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_cnt_sec && o_cnt_ded));

  a_ts_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checked_r |-> o_ts == ts_t'(ts_last_r + 1'b1));

  a_bcid_jump :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dec.bc0 || o_dec.resync |-> o_jump_valid && o_jump_ts == o_ts);

  a_jump_prev :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checked_r && (o_dec.bc0 || o_dec.resync) |-> o_jump_prev_bcid == bcid_t'(bcid_last_r + 1'b1));

  a_jump_age :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_jump_valid |-> ts_t'(o_ts - o_jump_ts) < ts_t'(JUMP_SPAN));

  if (BUILD == BUILD_TRAIN) begin : g_train_checks

    a_train_commands :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !o_dec.accept && !o_dec.bc0 && !o_dec.resync && !o_jump_valid);

    a_bcid_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        checked_r && !(o_running && !running_last_r) |-> o_bcid == bcid_t'(bcid_last_r + 1'b1));

    a_acquisition_starts_at_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        checked_r && o_running && !running_last_r |-> o_bcid == '0 && o_wrap == '0);

    a_busy_outside_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_busy |-> o_phase != PHASE_IDLE);

  end else begin : g_cont_checks
    evnum_t evnum_last_r;
    logic   counted_last_r;
    logic   ecr_last_r;

    always_ff @(posedge i_clk) begin
      evnum_last_r   <= o_evnum;
      counted_last_r <= o_dec.accept && o_running;
      ecr_last_r     <= o_dec.ecr;
    end

    a_bcid_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        checked_r && !o_dec.bc0 && !o_dec.resync |-> o_bcid == bcid_t'(bcid_last_r + 1'b1));

    a_boundary :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        checked_r |-> o_boundary == (o_dec.resync || (o_running && !running_last_r)));

    a_evnum_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        checked_r && !ecr_last_r && !counted_last_r |-> o_evnum == evnum_last_r);

    a_evnum_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        checked_r && !ecr_last_r && counted_last_r |-> o_evnum == evnum_t'(evnum_last_r + 1'b1));

    a_evnum_clear :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) checked_r && ecr_last_r |-> o_evnum == '0);

    a_power_while_running :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_running |-> o_pwr_analog && o_pwr_adc && o_pwr_link);

  end

`endif

endmodule
