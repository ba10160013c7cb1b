[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS gr_pkg.sv gr_cell_sync.sv gr_colmgr.sv formal_colmgr.sv --top formal_colmgr
prep -top formal_colmgr

[files]
rtl/pkg/gr_pkg.sv
rtl/cells/gr_cell_sync.sv
rtl/bx/gr_colmgr.sv
dv/formal/formal_colmgr.sv
