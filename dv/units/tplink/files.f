--timescale 1ps/1ps
rtl/pkg/gr_pkg.sv
rtl/xdom/gr_tp_array.sv
rtl/bx/gr_tplink.sv
dv/units/tplink/tb_tplink.sv
