# M019d table RAM enable default in gr_ped

# Compare the table RAM and the statistics block at their pins
[gold]
read_slang -D SYNTHESIS --keep-hierarchy --top gr_ped gold/rtl/pkg/gr_pkg.sv gold/rtl/cells/gr_ram_sp.sv gold/rtl/core/gr_ped_isqrt.sv gold/rtl/core/gr_ped_stats.sv gold/rtl/core/gr_ped.sv
blackbox gr_ram_sp* gr_ped_stats*
prep -top gr_ped

[gate]
read_slang -D SYNTHESIS --keep-hierarchy --top gr_ped gate/rtl/pkg/gr_pkg.sv gate/rtl/cells/gr_ram_sp.sv gate/rtl/core/gr_ped_isqrt.sv gate/rtl/core/gr_ped_stats.sv gate/rtl/core/gr_ped.sv
blackbox gr_ram_sp* gr_ped_stats*
prep -top gr_ped

[strategy sat]
use sat
depth 1
