--timescale 1ps/1ps
rtl/pkg/gr_pkg.sv
rtl/cells/gr_cell_sync.sv
rtl/cells/gr_cell_tmr.sv
rtl/xdom/gr_sync_bit.sv
rtl/xdom/gr_afifo.sv
rtl/xdom/gr_sreset_hs.sv
rtl/bx/gr_colmgr.sv
rtl/bx/gr_l1m_pending.sv
rtl/bx/gr_l1m_queue.sv
rtl/bx/gr_l1m_stream.sv
rtl/bx/gr_l1m.sv
rtl/bx/gr_dchain.sv
rtl/bx/gr_tplink.sv
rtl/cells/gr_ram_sp.sv
rtl/core/gr_fine_place.sv
rtl/core/gr_fine_store.sv
rtl/core/gr_fine_done.sv
rtl/core/gr_wilk_drain.sv
rtl/core/gr_evb_obuf.sv
rtl/core/gr_evb_map_reader.sv
rtl/bx/gr_cfg_tmr.sv
rtl/bx/gr_cfg_sig_compare.sv
dv/formal/formal_afifo.sv
dv/formal/formal_colmgr.sv
dv/formal/formal_sreset_hs.sv
dv/formal/formal_l1m_order.sv
dv/formal/formal_l1m_colmgr.sv
dv/formal/formal_dchain.sv
dv/formal/formal_tplink.sv
dv/formal/formal_fine.sv
dv/formal/formal_wilk_drain.sv
dv/formal/formal_cfg_tmr.sv
dv/formal/formal_cfg_sig.sv
dv/formal/formal_map_reader.sv
dv/units/formal_harness/tb_formal_harness.sv
dv/units/formal_harness/tb_formal_chain.sv
dv/units/formal_harness/tb_formal_tplink.sv
dv/units/formal_harness/tb_formal_fine.sv
dv/units/formal_harness/tb_formal_fine_wide.sv
dv/units/formal_harness/tb_formal_wilk_drain.sv
dv/units/formal_harness/tb_formal_cfg_tmr.sv
dv/units/formal_harness/tb_formal_cfg_sig.sv
dv/units/formal_harness/tb_formal_map_reader.sv
