[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS gr_pkg.sv gr_ram_sp.sv gr_fine_place.sv gr_fine_store.sv gr_fine_done.sv formal_fine.sv --top formal_fine -G COLUMNS=2 -G CHANNELS=2 -G STREAM_DEPTH=1 -G WQ_DEPTH=4 -G INDUCTION=1
prep -top formal_fine

[files]
rtl/pkg/gr_pkg.sv
rtl/cells/gr_ram_sp.sv
rtl/core/gr_fine_place.sv
rtl/core/gr_fine_store.sv
rtl/core/gr_fine_done.sv
dv/formal/formal_fine.sv
