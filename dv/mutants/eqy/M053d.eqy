# M053d bunch step shift in gr_fine_hist

[gold]
read_slang -D SYNTHESIS --top gr_fine_hist gold/rtl/pkg/gr_pkg.sv gold/rtl/core/gr_fine_hist.sv
prep -top gr_fine_hist

# Read the part select past the vector as slang's warning, not its default error
[gate]
read_slang -D SYNTHESIS -Wno-error=range-oob --top gr_fine_hist gate/rtl/pkg/gr_pkg.sv gate/rtl/core/gr_fine_hist.sv
prep -top gr_fine_hist

[strategy sat]
use sat
depth 1
