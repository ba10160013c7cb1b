--timescale 1ps/1ps
rtl/cells/gr_cell_sync.sv
rtl/cells/gr_cell_rst_sync.sv
rtl/xdom/gr_sync_bit.sv
rtl/xdom/gr_afifo.sv
rtl/xdom/gr_mailbox.sv
rtl/xdom/gr_sreset_hs.sv
rtl/xdom/gr_tp_array.sv
rtl/xdom/gr_xdom.sv
dv/units/xdom/tb_xdom.sv
