[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_verilog -formal formal_past.v
read_slang -D FORMAL -D SYNTHESIS gr_cell_sync.sv gr_sync_bit.sv gr_sreset_hs.sv formal_sreset_hs.sv --top formal_sreset_hs
prep -top formal_sreset_hs

[files]
dv/formal/formal_past.v
rtl/cells/gr_cell_sync.sv
rtl/xdom/gr_sync_bit.sv
rtl/xdom/gr_sreset_hs.sv
dv/formal/formal_sreset_hs.sv
