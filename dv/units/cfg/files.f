--timescale 1ns/1ps
rtl/pkg/gr_pkg.sv
rtl/cells/gr_cell_sync.sv
rtl/cells/gr_cell_tmr.sv
rtl/bx/gr_cfg_tmr.sv
rtl/bx/gr_cfg_tp_ctrl.sv
rtl/bx/gr_cfg_regs.sv
rtl/bx/gr_cfg_counters.sv
rtl/bx/gr_cfg_i2c.sv
rtl/bx/gr_cfg_shadow_check.sv
rtl/bx/gr_cfg_sig_compare.sv
rtl/bx/gr_cfg_sig.sv
rtl/bx/gr_cfg.sv
dv/units/cfg/tb_cfg_i2c_master.sv
dv/units/cfg/tb_cfg_env.sv
dv/units/cfg/tb_cfg_cont.sv
dv/units/cfg/tb_cfg_train.sv
