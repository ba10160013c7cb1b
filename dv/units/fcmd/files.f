--timescale 1ns/1ps
rtl/pkg/gr_pkg.sv
rtl/cells/gr_cell_catch.sv
rtl/cells/gr_cell_sync.sv
rtl/xdom/gr_sync_rf.sv
rtl/bx/gr_fcmd_train.sv
rtl/bx/gr_fcmd.sv
rtl/bx/gr_trig.sv
dv/units/fcmd/tb_fcmd.sv
dv/units/fcmd/tb_fcmd_train.sv
