--timescale 1ns/1ps
rtl/pkg/gr_pkg.sv
rtl/cells/gr_cell_sync.sv
rtl/core/gr_tp_chan.sv
rtl/core/gr_tp_cell.sv
rtl/core/gr_tp_final.sv
rtl/core/gr_tp_cfg.sv
rtl/core/gr_tp.sv
dv/units/tp/tp_model.sv
dv/units/tp/tb_tp.sv
