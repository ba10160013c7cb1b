[options]
mode bmc
depth 10

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D SYNTHESIS gr_pkg.sv gr_l1m_pending.sv gr_l1m_queue.sv gr_l1m_stream.sv gr_l1m.sv formal_l1m_order.sv --top formal_l1m_order
prep -top formal_l1m_order

[files]
rtl/pkg/gr_pkg.sv
rtl/bx/gr_l1m_pending.sv
rtl/bx/gr_l1m_queue.sv
rtl/bx/gr_l1m_stream.sv
rtl/bx/gr_l1m.sv
dv/formal/formal_l1m_order.sv
