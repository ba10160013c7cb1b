rtl/pkg/gr_pkg.sv
rtl/cells/gr_cell_sync.sv
rtl/core/gr_wilk_stamps.sv
rtl/core/gr_wilk_run.sv
rtl/core/gr_wilk_bank.sv
rtl/core/gr_wilk_drain.sv
rtl/core/gr_wilk.sv
dv/units/wilk/tb_wilk.sv
dv/units/wilk/tb_wilk_tops.sv
