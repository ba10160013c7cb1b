# M021c resolution clamp in gr_evb_writer

[gold]
read_slang -D SYNTHESIS --top gr_evb_writer gold/rtl/pkg/gr_pkg.sv gold/rtl/core/gr_evb_inq.sv gold/rtl/core/gr_evb_writer.sv
prep -top gr_evb_writer

[gate]
read_slang -D SYNTHESIS --top gr_evb_writer gate/rtl/pkg/gr_pkg.sv gate/rtl/core/gr_evb_inq.sv gate/rtl/core/gr_evb_writer.sv
prep -top gr_evb_writer

[strategy sat]
use sat
depth 1
