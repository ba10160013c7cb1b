--timescale 1ns/1ps
-f rtl/gr_train_top.f
dv/tb/tb_cont_pkg.sv
dv/tb/tb_train_pkg.sv
dv/tb/tb_disc.sv
dv/tb/tb_amem.sv
dv/tb/tb_cmp.sv
dv/tb/tb_i2c_master.sv
dv/tb/tb_daq.sv
dv/tb/tb_train_top.sv
dv/tb/tb_sig_figures.sv
dv/units/train_top/tb_train_sig_figures.sv
dv/tb/tb_cover_train.sv
