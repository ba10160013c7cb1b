[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS gr_pkg.sv gr_evb_obuf.sv gr_evb_map_reader.sv formal_map_reader.sv --top formal_map_reader
prep -top formal_map_reader

[files]
rtl/pkg/gr_pkg.sv
rtl/core/gr_evb_obuf.sv
rtl/core/gr_evb_map_reader.sv
dv/formal/formal_map_reader.sv
