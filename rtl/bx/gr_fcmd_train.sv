// Train run sequencer

module gr_fcmd_train
  import gr_pkg::*;
#(
    localparam int SETTLE_W = 16
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_start_acq,
    input  logic                        i_start_conv_n,
    input  logic         [SETTLE_W-1:0] i_fe_settle,
    input  logic         [SETTLE_W-1:0] i_adc_settle,
    input  logic                        i_pwr_force,
    input  logic                        i_ecr,
    input  logic                        i_hit_any,
    input  logic                        i_col_sat,
    input  logic                        i_event_end,
    input  logic                        i_dropping,
    input  logic                        i_sreset_done,
    input  logic                        i_token,
    input  logic                        i_end_readout,
    input  logic                        i_token_wrong,
    output logic                        o_running,
    output logic                        o_acq_start,
    output logic                        o_boundary,
    output logic                        o_conv_start,
    output logic                        o_train_sat,
    output logic                        o_map_valid,
    output logic                        o_map_lost,
    output logic                        o_chip_sat,
    output logic                        o_busy,
    output train_phase_e                o_phase,
    output logic                        o_cnt_wrong_phase,
    output logic                        o_pwr_analog,
    output logic                        o_pwr_adc,
    output logic                        o_pwr_link,
    output train_num_t                  o_train_num,
    output train_num_t                  o_train_count
);

  typedef logic [SETTLE_W-1:0] settle_t;

  localparam settle_t SETTLE_MAX = '1;

  // Handshake samples
  logic acq_r;
  logic acq_last_r;
  logic conv_n_r;
  logic conv_n_last_r;
  logic acq_rise;
  logic acq_fall;
  logic conv_fall;

  // Edges taken or refused
  logic rise_ok;
  logic fall_ok;
  logic conv_ok;
  logic wrong_phase;

  // Phase
  train_phase_e phase_r;
  train_phase_e phase_nxt;
  logic end_due;
  logic end_kept_r;
  logic end_kept_nxt;
  logic conv_end;
  logic map_lose;

  // Acquisition and settling
  logic acq_on_r;
  logic acq_on_nxt;
  logic running_r;
  logic running_nxt;
  logic running_last_r;
  logic capture_done;
  settle_t fe_count_r;
  settle_t fe_count;
  settle_t adc_count_r;
  settle_t adc_count;
  logic conv_start_r;
  logic conv_start_nxt;
  logic conv_started_r;
  logic conv_started_nxt;

  // Outputs held over the train
  logic boundary_r;
  logic sat_acq;
  logic chip_sat_r;
  logic chip_sat_nxt;
  logic train_sat_r;
  logic map_valid_r;
  logic map_lost_r;
  logic map_lost_nxt;
  logic busy_r;
  logic busy_nxt;
  logic link_r;
  logic link_nxt;
  logic wrong_phase_r;
  logic pwr_analog_r;
  logic pwr_adc_r;
  logic pwr_link_r;

  // Train number
  logic conv_ok_r;
  train_num_t count_r;
  train_num_t count_nxt;
  train_num_t train_num_r;

  // Sample the handshake with the fast command; the idle levels stand in after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acq_r         <= 1'b0;
      acq_last_r    <= 1'b0;
      conv_n_r      <= 1'b1;
      conv_n_last_r <= 1'b1;
    end else begin
      acq_r         <= i_start_acq;
      acq_last_r    <= acq_r;
      conv_n_r      <= i_start_conv_n;
      conv_n_last_r <= conv_n_r;
    end
  end

  assign acq_rise = acq_r && !acq_last_r;
  assign acq_fall = !acq_r && acq_last_r;
  assign conv_fall = !conv_n_r && conv_n_last_r;

  // Take each edge only in its phase
  assign rise_ok = acq_rise && (phase_r == PHASE_IDLE || phase_r == PHASE_DONE);
  assign fall_ok = acq_fall && phase_r == PHASE_ACQUISITION && acq_on_r;
  assign conv_ok = conv_fall && phase_r == PHASE_ACQUISITION && !acq_r;
  assign wrong_phase = (acq_rise && !rise_ok) || (acq_fall && !fall_ok) ||
      (conv_fall && !conv_ok) || i_token_wrong;

  // End conversion on the core's end of event, or lose the map to a soft reset.
  // A token in the bunch of the soft reset has already taken the map.
  // An end of event that comes while the chain unit still drops a cut map is
  // kept until the drop is over, so the new header is the next word it reads.
  assign end_due = i_event_end || end_kept_r;
  assign conv_end = phase_r == PHASE_CONVERSION && (i_sreset_done || (end_due && !i_dropping));
  assign end_kept_nxt = phase_r == PHASE_CONVERSION && end_due && !conv_end;
  assign map_lose = i_sreset_done && (phase_r == PHASE_CONVERSION ||
      (phase_r == PHASE_CONVERTED && !i_token));

  // Step the phase
  always_comb begin
    phase_nxt = phase_r;
    case (phase_r)
      PHASE_IDLE, PHASE_DONE: begin
        if (rise_ok) phase_nxt = PHASE_ACQUISITION;
      end
      PHASE_ACQUISITION: begin
        if (conv_ok) phase_nxt = PHASE_CONVERSION;
      end
      PHASE_CONVERSION: begin
        if (conv_end) phase_nxt = PHASE_CONVERTED;
      end
      PHASE_CONVERTED: begin
        if (i_token) phase_nxt = PHASE_READOUT;
      end
      PHASE_READOUT: begin
        if (i_end_readout) phase_nxt = PHASE_DONE;
      end
      default: phase_nxt = PHASE_IDLE;
    endcase
  end

  // Count the front-end settling from the rise, saturating
  assign fe_count = rise_ok ? '0 : fe_count_r;
  assign acq_on_nxt = rise_ok || (acq_on_r && !fall_ok);
  assign running_nxt = acq_on_nxt && (running_r || fe_count >= i_fe_settle);

  // Count the ADC settling from the fall of start-conversion, saturating.
  // The stream also waits until the last bunch acquired has been decided,
  // two bunches after running falls, so that no column commits after it.
  assign capture_done = !running_r && !running_last_r;
  assign adc_count = conv_ok ? '0 : adc_count_r;
  assign conv_start_nxt = adc_count >= i_adc_settle && capture_done && (conv_ok ||
      (phase_r == PHASE_CONVERSION && !conv_started_r && !i_sreset_done));
  assign conv_started_nxt = phase_nxt == PHASE_CONVERSION && (conv_start_nxt || (conv_started_r && !conv_ok));

  // Saturation: columns short during ACQUISITION, or the conversion started
  assign sat_acq = i_col_sat && phase_r == PHASE_ACQUISITION;
  assign chip_sat_nxt = !conv_end && (chip_sat_r || sat_acq || conv_start_nxt);

  // The map is lost until the next train
  assign map_lost_nxt = map_lose || (map_lost_r && !rise_ok);

  // Busy from the first valid hit acquired to the end of READOUT.
  // The hits seen in a cycle belong to the bunch that running_r shows.
  assign busy_nxt = (busy_r || (i_hit_any && running_r)) &&
      !(phase_r == PHASE_READOUT && i_end_readout);

  // The link is used from any token to its end of readout
  assign link_nxt = (link_r || i_token) && !i_end_readout;

  // Number the trains by their accepted fall of start-conversion
  assign count_nxt = i_ecr ? '0 : count_r + train_num_t'(conv_ok_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r        <= PHASE_IDLE;
      end_kept_r     <= 1'b0;
      acq_on_r       <= 1'b0;
      running_r      <= 1'b0;
      running_last_r <= 1'b0;
      fe_count_r     <= '0;
      adc_count_r    <= '0;
      conv_start_r   <= 1'b0;
      conv_started_r <= 1'b0;
      boundary_r     <= 1'b0;
      chip_sat_r     <= 1'b0;
      train_sat_r    <= 1'b0;
      map_valid_r    <= 1'b0;
      map_lost_r     <= 1'b0;
      busy_r         <= 1'b0;
      link_r         <= 1'b0;
      wrong_phase_r  <= 1'b0;
      pwr_analog_r   <= 1'b0;
      pwr_adc_r      <= 1'b0;
      pwr_link_r     <= 1'b0;
      conv_ok_r      <= 1'b0;
      count_r        <= '0;
      train_num_r    <= '0;
    end else begin
      phase_r        <= phase_nxt;
      end_kept_r     <= end_kept_nxt;
      acq_on_r       <= acq_on_nxt;
      running_r      <= running_nxt;
      running_last_r <= running_r;
      fe_count_r     <= (fe_count == SETTLE_MAX) ? fe_count : fe_count + 1'b1;
      adc_count_r    <= (adc_count == SETTLE_MAX) ? adc_count : adc_count + 1'b1;
      conv_start_r   <= conv_start_nxt;
      conv_started_r <= conv_started_nxt;
      boundary_r     <= rise_ok;
      chip_sat_r     <= chip_sat_nxt;
      train_sat_r    <= sat_acq || (train_sat_r && !rise_ok);
      map_valid_r    <= phase_nxt == PHASE_CONVERTED && !map_lost_nxt;
      map_lost_r     <= map_lost_nxt;
      busy_r         <= busy_nxt;
      link_r         <= link_nxt;
      wrong_phase_r  <= wrong_phase;
      pwr_analog_r   <= acq_on_nxt || i_pwr_force;
      pwr_adc_r      <= phase_nxt == PHASE_CONVERSION || i_pwr_force;
      pwr_link_r     <= link_nxt || i_pwr_force;
      conv_ok_r      <= conv_ok;
      count_r        <= count_nxt;
      train_num_r    <= conv_ok ? count_nxt : train_num_r;
    end
  end

  assign o_running         = running_r;
  assign o_acq_start       = running_nxt && !running_r;
  assign o_boundary        = boundary_r;
  assign o_conv_start      = conv_start_r;
  assign o_train_sat       = train_sat_r;
  assign o_map_valid       = map_valid_r;
  assign o_map_lost        = map_lost_r;
  assign o_chip_sat        = chip_sat_r;
  assign o_busy            = busy_r;
  assign o_phase           = phase_r;
  assign o_cnt_wrong_phase = wrong_phase_r;
  assign o_pwr_analog      = pwr_analog_r;
  assign o_pwr_adc         = pwr_adc_r;
  assign o_pwr_link        = pwr_link_r;
  assign o_train_num       = train_num_r;
  assign o_train_count     = count_r;

`ifndef SYNTHESIS

  logic checked_r;

  always_ff @(posedge i_clk) begin
    checked_r <= i_rst_n;
  end

  // Phases move only along the table
  a_phase_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) checked_r && o_phase != $past(
      o_phase
  ) |-> ($past(
      o_phase
  ) inside {PHASE_IDLE, PHASE_DONE} && o_phase == PHASE_ACQUISITION) || ($past(
      o_phase
  ) == PHASE_ACQUISITION && o_phase == PHASE_CONVERSION) || ($past(
      o_phase
  ) == PHASE_CONVERSION && o_phase == PHASE_CONVERTED) || ($past(
      o_phase
  ) == PHASE_CONVERTED && o_phase == PHASE_READOUT) || ($past(
      o_phase
  ) == PHASE_READOUT && o_phase == PHASE_DONE));

  a_phase_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_phase inside {PHASE_IDLE,
      PHASE_ACQUISITION, PHASE_CONVERSION, PHASE_CONVERTED, PHASE_READOUT, PHASE_DONE});

  a_boundary_starts_train :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_boundary |-> o_phase == PHASE_ACQUISITION && checked_r && $past(
      o_phase
  ) != PHASE_ACQUISITION);

  a_running_in_acquisition :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_running |-> o_phase == PHASE_ACQUISITION && o_pwr_analog && acq_on_r);

  a_conv_start_in_conversion :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_conv_start |-> o_phase == PHASE_CONVERSION && o_chip_sat && o_pwr_adc && conv_started_r);

  a_conv_start_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_conv_start |=> !o_conv_start);

  a_conversion_powered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_phase == PHASE_CONVERSION |-> o_pwr_adc);

  a_chip_sat_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_chip_sat |-> o_phase inside {PHASE_ACQUISITION, PHASE_CONVERSION});

  a_map_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_map_valid |-> o_phase == PHASE_CONVERTED && !o_map_lost);

  a_map_lost_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_map_lost |-> o_phase inside {PHASE_CONVERTED, PHASE_READOUT, PHASE_DONE});

  // A map is converted only once the chain unit has dropped the rest of a cut map
  a_converted_after_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      phase_r == PHASE_CONVERSION && phase_nxt == PHASE_CONVERTED && !map_lost_nxt |-> !i_dropping);

  a_end_kept_in_conversion :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) end_kept_r |-> o_phase == PHASE_CONVERSION);

  a_converted_has_map_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_phase == PHASE_CONVERTED |-> o_map_valid != o_map_lost);

  a_link_in_readout :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_phase == PHASE_READOUT |-> link_r);

  // The chain unit passes each token it takes once, and never takes a second
  a_token_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_token |-> !link_r && !i_token_wrong);

  a_end_after_token :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_end_readout |-> link_r);

`endif

endmodule
