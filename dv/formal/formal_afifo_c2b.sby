[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_verilog -formal formal_past.v
read_slang -D FORMAL -D SYNTHESIS gr_cell_sync.sv gr_sync_bit.sv gr_afifo.sv formal_afifo.sv --top formal_afifo -G BX_WRITES=0
prep -top formal_afifo

[files]
dv/formal/formal_past.v
rtl/cells/gr_cell_sync.sv
rtl/xdom/gr_sync_bit.sv
rtl/xdom/gr_afifo.sv
dv/formal/formal_afifo.sv
