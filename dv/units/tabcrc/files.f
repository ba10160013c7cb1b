--timescale 1ps/1ps
rtl/pkg/gr_pkg.sv
rtl/cells/gr_ram_sp.sv
rtl/core/gr_ped_isqrt.sv
rtl/core/gr_ped_stats.sv
rtl/core/gr_ped.sv
rtl/core/gr_tabcrc.sv
dv/units/tabcrc/tb_tabcrc.sv
dv/units/tabcrc/tb_tabcrc_tops.sv
