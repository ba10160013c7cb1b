+incdir+build/gen/regs
rtl/pkg/gr_pkg.sv
dv/units/regs/tb_regs.sv
dv/units/regs/regs_dpi.c
