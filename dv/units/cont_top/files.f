--timescale 1ns/1ps
+define+GR_FINE
-f rtl/gr_cont_top.f
dv/tb/tb_cont_pkg.sv
dv/tb/tb_fcmd.sv
dv/tb/tb_disc.sv
dv/tb/tb_amem.sv
dv/tb/tb_cmp.sv
dv/tb/tb_i2c_master.sv
dv/tb/tb_uplink_rx.sv
dv/tb/tb_tp_rx.sv
dv/units/fine/fine_write_probe.sv
dv/tb/tb_fine.sv
dv/tb/tb_sig_figures.sv
dv/tb/tb_cont_top.sv
dv/tb/tb_cover_cont.sv
