[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS gr_pkg.sv gr_wilk_drain.sv formal_wilk_drain.sv --top formal_wilk_drain -G CHANNELS=2
prep -top formal_wilk_drain

[files]
rtl/pkg/gr_pkg.sv
rtl/core/gr_wilk_drain.sv
dv/formal/formal_wilk_drain.sv
