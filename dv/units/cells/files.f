--timescale 1ps/1ps
rtl/cells/gr_cell_sync.sv
rtl/cells/gr_cell_catch.sv
rtl/cells/gr_cell_tmr.sv
rtl/cells/gr_ram_sp.sv
rtl/xdom/gr_sync_bit.sv
rtl/xdom/gr_sync_rf.sv
dv/units/cells/fakeram7_256x34.sv
dv/units/cells/fakeram7_128x64.sv
dv/units/cells/fakeram7_2048x39.sv
dv/units/cells/tb_ram_check.sv
dv/units/cells/tb_cells.sv
