[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS gr_pkg.sv formal_cell_sync.sv gr_colmgr.sv gr_l1m_pending.sv gr_l1m_queue.sv gr_l1m_stream.sv gr_l1m.sv formal_l1m_colmgr.sv --top formal_l1m_colmgr
prep -top formal_l1m_colmgr

[files]
rtl/pkg/gr_pkg.sv
dv/formal/formal_cell_sync.sv
rtl/bx/gr_colmgr.sv
rtl/bx/gr_l1m_pending.sv
rtl/bx/gr_l1m_queue.sv
rtl/bx/gr_l1m_stream.sv
rtl/bx/gr_l1m.sv
dv/formal/formal_l1m_colmgr.sv
