# Timing constraints of gr_train_top
# Times are in picoseconds and loads in femtofarads, the units of the ASAP7 libraries.

# Clocks
set core_period 2604
set bx_period 200000
create_clock -name clk_core -period $core_period [get_ports i_clk_core]
create_clock -name clk_bx -period $bx_period [get_ports i_clk_bx]
set_clock_uncertainty -setup 25 [get_clocks clk_core]
set_clock_uncertainty -setup 100 [get_clocks clk_bx]

# A hold check launches and captures on the same edge, so the jitter in the
# setup figures cancels there. Hold keeps 10 ps for skew and on-chip variation
# that the propagated clock trees do not show.
set_clock_uncertainty -hold 10 [get_clocks clk_core]
set_clock_uncertainty -hold 10 [get_clocks clk_bx]

# Declare the domains asynchronous
# The groups keep -allow_paths because plain asynchronous groups override
# every maximum delay between the clocks, and the crossings below must stay
# bounded. A path between the clocks that no exception names is then timed
# as a synchronous one and fails, which shows a crossing outside gr_xdom.
set_clock_groups -name domains -asynchronous -allow_paths \
  -group [get_clocks clk_core] -group [get_clocks clk_bx]

# Bound a crossing path to one core period and drop its hold check.
# Clock latency is left out because the two clock trees are unrelated.
proc bound_crossing {from to} {
  set_max_delay -ignore_clock_latency -from $from -to $to $::core_period
  set_false_path -hold -from $from -to $to
}

# Gray pointers into the first synchronizer flop of the other side. Each
# pointer changes one bit at a time, so a late bit only delays the count.
bound_crossing [get_cells u_core.u_xdom.u_*_fifo.write_gray_r*] \
  [get_cells u_core.u_xdom.u_*_fifo.u_write_ptr_sync.*]
bound_crossing [get_cells u_core.u_xdom.u_*_fifo.read_gray_r*] \
  [get_cells u_core.u_xdom.u_*_fifo.u_read_ptr_sync.*]

# FIFO storage through the read multiplexer into the head register. An entry
# is written at least one synchronizer delay before it is fetched. Every other
# path out of the storage into the reading clock stays timed as a synchronous
# one and fails, so logic behind the multiplexer shows up at once.
foreach fifo {b2c ret upf} {
  bound_crossing [get_cells u_core.u_xdom.u_${fifo}_fifo.mem*] [get_cells u_core.u_xdom.u_${fifo}_fifo.head_data_r*]
}

# Mailbox data into the copy of the other side. The data is held while
# the request or acknowledge level crosses.
bound_crossing [get_cells u_core.u_xdom.u_mailbox.req_data_r*] [get_cells u_core.u_xdom.u_mailbox.creq_data_r*]
bound_crossing [get_cells u_core.u_xdom.u_mailbox.crsp_data_r*] [get_cells u_core.u_xdom.u_mailbox.rsp_data_r*]

# Table-signature message into the bunch copy. The data is held until the
# acknowledge toggle returns.
bound_crossing [get_cells u_core.u_xdom.tab_data_r*] [get_cells u_core.u_xdom.tab_msg_r*]

# Soft-reset target into the core side. It is set with the request level and
# held until the acknowledge returns.
bound_crossing [get_cells u_core.u_xdom.u_sreset_hs.target_core_r*] [get_clocks clk_core]

# Handshake and level bits into their synchronizers
bound_crossing [get_clocks clk_bx] \
  [get_cells {u_core.u_xdom.u_mailbox.u_req_sync.* u_core.u_xdom.u_sreset_hs.u_req_sync.*}]
bound_crossing [get_clocks clk_core] \
  [get_cells {u_core.u_xdom.u_mailbox.u_ack_sync.* u_core.u_xdom.u_sreset_hs.u_core_to_bx.* u_core.u_xdom.u_levels_to_bx.*
    u_core.u_xdom.u_tab_req_sync.*}]
bound_crossing [get_clocks clk_bx] \
  [get_cells {u_core.u_xdom.u_tab_ack_sync.* u_core.u_xdom.u_tab_epoch_sync.*}]

# Drop level of the chain readout into its core synchronizer. It leaves a
# flop of gr_dchain and acts alone.
bound_crossing [get_clocks clk_bx] [get_cells u_core.u_xdom.u_levels_to_core.*]

# Reset release from the bunch flops into the core flops of the reset synchronizer
bound_crossing [get_cells u_core.u_xdom.u_rst_sync.bx_r*] [get_cells u_core.u_xdom.u_rst_sync.core_r*]

# The core flops of the reset synchronizer release while their data input is
# still low, so the external reset has no recovery check against the core clock.
set_false_path -from [get_ports i_rst_n] -to [get_clocks clk_core]

# Group the ports
set bx_inputs [get_ports {i_fcmd[*] i_chip_id[*] i_start_acq i_start_conv_n i_start_readout}]
set bx_fall_inputs [get_ports i_noise_veto]
set bx_outputs [get_ports {o_sda_oe o_col_sel_en o_col_sel[*] o_col_erase[*] o_chip_sat o_cal_pulse
  o_pwr_analog o_pwr_adc o_pwr_link o_end_readout o_dout o_dout_oe o_busy}]
set core_outputs [get_ports {o_rd_col_en o_rd_col[*] o_rd_time o_ramp_reset o_ramp_start o_ramp_range[*]
  o_rd_dual}]

# Asynchronous inputs are timed against the clock of their synchronizer, which
# keeps the wire to its first flop short.
set bx_async_inputs [get_ports {i_rst_n i_scl i_sda i_disc[*] i_gain[*] i_ext_trig i_trig_valid}]
set core_async_inputs [get_ports {i_cmp[*] i_cmp_low[*]}]

# Bunch-domain delays, two fifths of the 200 ns period
set_input_delay -clock clk_bx -max 80000 $bx_inputs
set_input_delay -clock clk_bx -min 2000 $bx_inputs
set_input_delay -clock clk_bx -clock_fall -max 10000 $bx_fall_inputs
set_input_delay -clock clk_bx -clock_fall -min 2000 $bx_fall_inputs
set_input_delay -clock clk_bx -max 80000 $bx_async_inputs
set_input_delay -clock clk_bx -min 0 $bx_async_inputs
set_output_delay -clock clk_bx -max 80000 $bx_outputs
set_output_delay -clock clk_bx -min -1000 $bx_outputs

# Core-domain delays
set_input_delay -clock clk_core -max 1000 $core_async_inputs
set_input_delay -clock clk_core -min 0 $core_async_inputs
set_output_delay -clock clk_core -max 1000 $core_outputs
set_output_delay -clock clk_core -min -100 $core_outputs

# Asynchronous inputs have no hold or removal check, because their
# synchronizers and catch cells take an edge at any time.
set_false_path -hold -from $bx_async_inputs
set_false_path -hold -from $core_async_inputs

# Load every output
set_load 4 [all_outputs]
