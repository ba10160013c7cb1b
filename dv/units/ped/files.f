rtl/pkg/gr_pkg.sv
rtl/cells/gr_ram_sp.sv
rtl/core/gr_ped_isqrt.sv
rtl/core/gr_ped_stats.sv
rtl/core/gr_ped.sv
dv/units/ped/tb_ped.sv
dv/units/ped/tb_ped_tops.sv
