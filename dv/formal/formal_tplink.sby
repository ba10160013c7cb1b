[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS gr_pkg.sv gr_tplink.sv formal_tplink.sv --top formal_tplink
prep -top formal_tplink

[files]
rtl/pkg/gr_pkg.sv
rtl/bx/gr_tplink.sv
dv/formal/formal_tplink.sv
