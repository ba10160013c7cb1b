rtl/pkg/gr_pkg.sv
rtl/bx/gr_uplink_crc.sv
rtl/bx/gr_uplink.sv
dv/units/uplink/tb_uplink.sv
