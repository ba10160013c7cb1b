# M018c resolution clamp in gr_ped_stats

# Compare the RAM and the square root at their pins
[gold]
read_slang -D SYNTHESIS --keep-hierarchy --top gr_ped_stats gold/rtl/pkg/gr_pkg.sv gold/rtl/cells/gr_ram_sp.sv gold/rtl/core/gr_ped_isqrt.sv gold/rtl/core/gr_ped_stats.sv
blackbox gr_ram_sp* gr_ped_isqrt*
prep -top gr_ped_stats

[gate]
read_slang -D SYNTHESIS --keep-hierarchy --top gr_ped_stats gate/rtl/pkg/gr_pkg.sv gate/rtl/cells/gr_ram_sp.sv gate/rtl/core/gr_ped_isqrt.sv gate/rtl/core/gr_ped_stats.sv
blackbox gr_ram_sp* gr_ped_isqrt*
prep -top gr_ped_stats

[strategy sat]
use sat
depth 1
