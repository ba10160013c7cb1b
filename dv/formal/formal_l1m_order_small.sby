[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS gr_pkg.sv gr_l1m_pending.sv gr_l1m_queue.sv gr_l1m_stream.sv gr_l1m.sv formal_l1m_order.sv --top formal_l1m_order -G AQ_SLOTS=4 -G OVF_SLOTS=2 -G LATENCY_MAX=3 -G WINDOW_MAX=1 -G INDUCTION=1
prep -top formal_l1m_order
memory_map
opt_clean

[files]
rtl/pkg/gr_pkg.sv
rtl/bx/gr_l1m_pending.sv
rtl/bx/gr_l1m_queue.sv
rtl/bx/gr_l1m_stream.sv
rtl/bx/gr_l1m.sv
dv/formal/formal_l1m_order.sv
