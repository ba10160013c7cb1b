# M009c depth clamp in gr_colmgr

[gold]
read_slang -D SYNTHESIS --top gr_colmgr gold/rtl/pkg/gr_pkg.sv gold/rtl/cells/gr_cell_sync.sv gold/rtl/bx/gr_colmgr.sv
prep -top gr_colmgr

[gate]
read_slang -D SYNTHESIS --top gr_colmgr gate/rtl/pkg/gr_pkg.sv gate/rtl/cells/gr_cell_sync.sv gate/rtl/bx/gr_colmgr.sv
prep -top gr_colmgr

[strategy sat]
use sat
depth 1
