--timescale 1ns/1ps
rtl/pkg/gr_pkg.sv
rtl/cells/gr_cell_sync.sv
rtl/bx/gr_colmgr.sv
rtl/bx/gr_l1m_pending.sv
rtl/bx/gr_l1m_queue.sv
rtl/bx/gr_l1m_stream.sv
rtl/bx/gr_l1m.sv
dv/units/colmgr/colmgr_model.sv
dv/units/l1m/l1m_model.sv
dv/units/l1m/tb_l1m_env.sv
dv/units/l1m/tb_l1m.sv
dv/units/l1m/tb_l1m_train.sv
