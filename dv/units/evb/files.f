rtl/pkg/gr_pkg.sv
rtl/cells/gr_ram_sp.sv
rtl/core/gr_evb_inq.sv
rtl/core/gr_evb_writer.sv
rtl/core/gr_evb_obuf.sv
rtl/core/gr_evb_reader.sv
rtl/core/gr_evb_map_writer.sv
rtl/core/gr_evb_map_reader.sv
rtl/core/gr_evb.sv
dv/units/evb/tb_evb.sv
dv/units/evb/tb_evb_map.sv
dv/units/evb/tb_evb_tops.sv
