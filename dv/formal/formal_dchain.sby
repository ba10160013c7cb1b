[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS gr_pkg.sv gr_dchain.sv formal_dchain.sv --top formal_dchain
prep -top formal_dchain

[files]
rtl/pkg/gr_pkg.sv
rtl/bx/gr_dchain.sv
dv/formal/formal_dchain.sv
