[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS formal_cfg_cell.sv gr_cfg_tmr.sv formal_cfg_tmr.sv --top formal_cfg_tmr
prep -top formal_cfg_tmr

[files]
dv/formal/formal_cfg_cell.sv
rtl/bx/gr_cfg_tmr.sv
dv/formal/formal_cfg_tmr.sv
