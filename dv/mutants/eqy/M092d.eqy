# M092d settings word default in gr_tp_cfg

[gold]
read_slang -D SYNTHESIS --top gr_tp_cfg gold/rtl/pkg/gr_pkg.sv gold/rtl/core/gr_tp_cfg.sv
prep -top gr_tp_cfg

[gate]
read_slang -D SYNTHESIS --top gr_tp_cfg gate/rtl/pkg/gr_pkg.sv gate/rtl/core/gr_tp_cfg.sv
prep -top gr_tp_cfg

# Collect the partitions into groups. The 68 settings words otherwise give
# about 1,400 partitions of a few gates each, and the proof takes minutes.
[collect *]
group *

[strategy sat]
use sat
depth 1
