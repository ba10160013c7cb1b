--timescale 1ns/1ps
rtl/pkg/gr_pkg.sv
rtl/bx/gr_dchain.sv
dv/units/dchain/tb_dchain.sv
