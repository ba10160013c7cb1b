[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS gr_pkg.sv gr_cfg_sig_compare.sv formal_cfg_sig.sv --top formal_cfg_sig
prep -top formal_cfg_sig

[files]
rtl/pkg/gr_pkg.sv
rtl/bx/gr_cfg_sig_compare.sv
dv/formal/formal_cfg_sig.sv
