--timescale 1ns/1ps
rtl/pkg/gr_pkg.sv
rtl/cells/gr_cell_sync.sv
rtl/cells/gr_ram_sp.sv
rtl/core/gr_fine_read.sv
rtl/core/gr_fine_hist.sv
rtl/core/gr_fine_place.sv
rtl/core/gr_fine_store.sv
rtl/core/gr_fine_done.sv
rtl/core/gr_fine.sv
dv/units/fine/fine_model.sv
dv/units/fine/fine_write_probe.sv
dv/units/fine/tb_fine_unit.sv
dv/units/fine/tb_fine_place.sv
