# M081d stored TP_CTRL width cast in gr_cfg_tp_ctrl

# Compare both voted registers at their pins
[gold]
read_slang -D SYNTHESIS --keep-hierarchy --top gr_cfg_tp_ctrl gold/rtl/pkg/gr_pkg.sv gold/rtl/cells/gr_cell_tmr.sv gold/rtl/bx/gr_cfg_tmr.sv gold/rtl/bx/gr_cfg_tp_ctrl.sv
blackbox gr_cfg_tmr*
prep -top gr_cfg_tp_ctrl

[gate]
read_slang -D SYNTHESIS --keep-hierarchy --top gr_cfg_tp_ctrl gate/rtl/pkg/gr_pkg.sv gate/rtl/cells/gr_cell_tmr.sv gate/rtl/bx/gr_cfg_tmr.sv gate/rtl/bx/gr_cfg_tp_ctrl.sv
blackbox gr_cfg_tmr*
prep -top gr_cfg_tp_ctrl

[strategy sat]
use sat
depth 1
