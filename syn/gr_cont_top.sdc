# Timing constraints of gr_cont_top
# Times are in picoseconds and loads in femtofarads, the units of the ASAP7 libraries.

# Clocks
set core_period 2604
set bx_period 25000
create_clock -name clk_core -period $core_period [get_ports i_clk_core]
create_clock -name clk_bx -period $bx_period [get_ports i_clk_bx]
set_clock_uncertainty 25 [get_clocks clk_core]
set_clock_uncertainty 100 [get_clocks clk_bx]

# Separate the domains
# Every transfer between the clocks goes through the crossing unit, whose
# synchronizers and Gray-coded pointers make the paths between them false.
set_clock_groups -asynchronous -group [get_clocks clk_core] -group [get_clocks clk_bx]

# Group the ports
set bx_inputs [get_ports {i_fcmd[*] i_up_throttle i_chip_id[*]}]
set bx_fall_inputs [get_ports i_noise_veto]
set bx_outputs [get_ports {o_sda_oe o_col_sel_en o_col_sel[*] o_col_erase[*] o_chip_sat o_cal_pulse
  o_pwr_analog o_pwr_adc o_pwr_link o_up_data[*] o_busy}]
set core_outputs [get_ports {o_rd_col_en o_rd_col[*] o_rd_time o_ramp_reset o_ramp_start}]

# Asynchronous inputs are timed against the clock of their synchronizer, which
# keeps the wire to its first flop short.
set bx_async_inputs [get_ports {i_rst_n i_scl i_sda i_disc[*] i_gain[*] i_ext_trig i_trig_valid}]
set core_async_inputs [get_ports {i_cmp[*]}]

# Bunch-domain delays
set_input_delay -clock clk_bx -max 10000 $bx_inputs
set_input_delay -clock clk_bx -min 2000 $bx_inputs
set_input_delay -clock clk_bx -clock_fall -max 10000 $bx_fall_inputs
set_input_delay -clock clk_bx -clock_fall -min 2000 $bx_fall_inputs
set_input_delay -clock clk_bx -max 10000 $bx_async_inputs
set_input_delay -clock clk_bx -min 0 $bx_async_inputs
set_output_delay -clock clk_bx -max 10000 $bx_outputs
set_output_delay -clock clk_bx -min -1000 $bx_outputs

# Core-domain delays
set_input_delay -clock clk_core -max 1000 $core_async_inputs
set_input_delay -clock clk_core -min 0 $core_async_inputs
set_output_delay -clock clk_core -max 1000 $core_outputs
set_output_delay -clock clk_core -min -100 $core_outputs

# Load every output
set_load 4 [all_outputs]
