--timescale 1ns/1ps
+define+GR_GATES
+define+GR_FINE
rtl/pkg/gr_pkg.sv
dv/units/cells/fakeram7_256x34.sv
dv/units/cells/fakeram7_128x64.sv
dv/units/cells/fakeram7_2048x39.sv
dv/tb/tb_cont_pkg.sv
dv/tb/tb_fcmd.sv
dv/tb/tb_disc.sv
dv/tb/tb_amem.sv
dv/tb/tb_cmp.sv
dv/tb/tb_i2c_master.sv
dv/tb/tb_uplink_rx.sv
dv/tb/tb_tp_rx.sv
dv/tb/tb_fine.sv
dv/tb/tb_gate_check.sv
dv/units/cont_top/gates_bind.sv
dv/tb/tb_cont_top.sv
