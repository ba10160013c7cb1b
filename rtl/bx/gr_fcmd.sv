// Fast command decoder and bunch counters

module gr_fcmd
  import gr_pkg::*;
#(
    parameter build_e BUILD = BUILD_CONT
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic      [        7:0] i_fcmd,
    input  logic                    i_run,
    input  logic                    i_cal_en,
    input  logic                    i_pwr_force,
    input  bcid_t                   i_bc0_offset,
    output ts_t                     o_ts,
    output bcid_t                   o_bcid,
    output fcmd_dec_t               o_dec,
    output evnum_t                  o_evnum,
    output logic                    o_running,
    output logic                    o_boundary,
    output logic                    o_jump_valid,
    output ts_t                     o_jump_ts,
    output bcid_t                   o_jump_prev_bcid,
    output logic                    o_cmd_error,
    output logic                    o_cnt_sec,
    output logic                    o_cnt_ded,
    output logic                    o_cal_pulse,
    output logic                    o_pwr_analog,
    output logic                    o_pwr_adc,
    output logic                    o_pwr_link,
    output bcid_t                   o_status_bcid,
    output evnum_t                  o_status_evcount,
    output logic      [ORBIT_W-1:0] o_status_orbit,
    output logic                    o_status_running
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
  logic run_sample_r;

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
  evnum_t evnum_r;
  evnum_t evnum_nxt;
  fcmd_dec_t dec_r;
  logic running_r;
  logic running_nxt;
  logic boundary_r;
  logic boundary_nxt;
  logic jump_valid_r;
  logic jump_valid_nxt;
  ts_t jump_ts_r;
  ts_t jump_ts_nxt;
  bcid_t jump_prev_bcid_r;
  bcid_t jump_prev_bcid_nxt;
  logic cmd_error_r;
  logic cnt_sec_r;
  logic cal_pulse_r;
  logic power_r;
  logic power_nxt;

  // Sample the command and the run level of this bunch
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_r       <= '0;
      run_sample_r <= 1'b0;
    end else begin
      code_r       <= i_fcmd;
      run_sample_r <= i_run;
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

  // Expand the command, dropping double errors and reserved codes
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
  end

  assign jump = dec.bc0 || dec.resync;

  // Count bunches and orbits
  assign ts_nxt = ts_r + 1'b1;
  assign bcid_step = bcid_r + 1'b1;
  assign bcid_nxt = jump ? i_bc0_offset : bcid_step;
  assign orbit_nxt = orbit_r + orbit_t'(dec.bc0);

  // Number the next accept from the previous bunch's command
  always_comb begin
    evnum_nxt = evnum_r;
    if (dec_r.ecr) begin
      evnum_nxt = '0;
    end else if (dec_r.accept && running_r) begin
      evnum_nxt = evnum_r + 1'b1;
    end
  end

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

  // Run control and power enables
  if (BUILD == BUILD_TRAIN) begin : g_train
    $fatal(1, "gr_fcmd: BUILD_TRAIN needs the train sequencer, which is not built");
  end else begin : g_cont
    assign running_nxt = run_sample_r;
    assign power_nxt   = run_sample_r || i_pwr_force;
  end

  assign boundary_nxt = dec.resync || (running_nxt && !running_r);

  // Register the decision-cycle outputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ts_r             <= '0;
      bcid_r           <= '0;
      orbit_r          <= '0;
      evnum_r          <= '0;
      dec_r            <= '0;
      running_r        <= 1'b0;
      boundary_r       <= 1'b0;
      jump_valid_r     <= 1'b0;
      jump_ts_r        <= '0;
      jump_prev_bcid_r <= '0;
      cmd_error_r      <= 1'b0;
      cnt_sec_r        <= 1'b0;
      cal_pulse_r      <= 1'b0;
      power_r          <= 1'b0;
    end else begin
      ts_r             <= ts_nxt;
      bcid_r           <= bcid_nxt;
      orbit_r          <= orbit_nxt;
      evnum_r          <= evnum_nxt;
      dec_r            <= dec;
      running_r        <= running_nxt;
      boundary_r       <= boundary_nxt;
      jump_valid_r     <= jump_valid_nxt;
      jump_ts_r        <= jump_ts_nxt;
      jump_prev_bcid_r <= jump_prev_bcid_nxt;
      cmd_error_r      <= double_error;
      cnt_sec_r        <= single_error;
      cal_pulse_r      <= dec.cal_pulse && i_cal_en;
      power_r          <= power_nxt;
    end
  end

  assign o_ts             = ts_r;
  assign o_bcid           = bcid_r;
  assign o_dec            = dec_r;
  assign o_evnum          = evnum_r;
  assign o_running        = running_r;
  assign o_boundary       = boundary_r;
  assign o_jump_valid     = jump_valid_r;
  assign o_jump_ts        = jump_ts_r;
  assign o_jump_prev_bcid = jump_prev_bcid_r;
  assign o_cmd_error      = cmd_error_r;
  assign o_cnt_sec        = cnt_sec_r;
  assign o_cnt_ded        = cmd_error_r;
  assign o_cal_pulse      = cal_pulse_r;
  assign o_pwr_analog     = power_r;
  assign o_pwr_adc        = power_r;
  assign o_pwr_link       = power_r;
  assign o_status_bcid    = bcid_r;
  assign o_status_evcount = evnum_r;
  assign o_status_orbit   = orbit_r;
  assign o_status_running = running_r;

`ifndef SYNTHESIS

  // Previous decision cycle, for the checks below
  logic checked_r;
  ts_t ts_last_r;
  bcid_t bcid_last_r;
  evnum_t evnum_last_r;
  logic running_last_r;
  logic counted_last_r;
  logic ecr_last_r;
  logic [3:0] command_kinds;

  always_ff @(posedge i_clk) begin
    checked_r      <= i_rst_n;
    ts_last_r      <= o_ts;
    bcid_last_r    <= o_bcid;
    evnum_last_r   <= o_evnum;
    running_last_r <= o_running;
    counted_last_r <= o_dec.accept && o_running;
    ecr_last_r     <= o_dec.ecr;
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

  a_bcid_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checked_r && !o_dec.bc0 && !o_dec.resync |-> o_bcid == bcid_t'(bcid_last_r + 1'b1));

  a_bcid_jump :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dec.bc0 || o_dec.resync |-> o_jump_valid && o_jump_ts == o_ts);

  a_jump_prev :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checked_r && (o_dec.bc0 || o_dec.resync) |-> o_jump_prev_bcid == bcid_t'(bcid_last_r + 1'b1));

  a_jump_age :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_jump_valid |-> ts_t'(o_ts - o_jump_ts) < ts_t'(JUMP_SPAN));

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

`endif

endmodule
