--timescale 1ns/1ps
rtl/pkg/gr_pkg.sv
rtl/cells/gr_cell_sync.sv
rtl/bx/gr_colmgr.sv
dv/units/colmgr/colmgr_model.sv
dv/units/colmgr/tb_colmgr_env.sv
dv/units/colmgr/tb_colmgr.sv
dv/units/colmgr/tb_colmgr_train.sv
