rtl/pkg/gr_pkg.sv
rtl/cells/gr_cell_sync.sv
rtl/cells/gr_cell_catch.sv
rtl/cells/gr_cell_rst_sync.sv
rtl/cells/gr_cell_tmr.sv
rtl/cells/gr_ram_sp.sv
rtl/xdom/gr_sync_bit.sv
rtl/xdom/gr_sync_rf.sv
rtl/xdom/gr_afifo.sv
rtl/xdom/gr_mailbox.sv
rtl/xdom/gr_sreset_hs.sv
rtl/xdom/gr_xdom.sv
rtl/bx/gr_fcmd_train.sv
rtl/bx/gr_fcmd.sv
rtl/bx/gr_trig.sv
rtl/bx/gr_colmgr.sv
rtl/bx/gr_l1m_pending.sv
rtl/bx/gr_l1m_queue.sv
rtl/bx/gr_l1m_stream.sv
rtl/bx/gr_l1m.sv
rtl/bx/gr_dchain.sv
rtl/bx/gr_cfg_tmr.sv
rtl/bx/gr_cfg_i2c.sv
rtl/bx/gr_cfg_shadow_check.sv
rtl/bx/gr_cfg_sig_compare.sv
rtl/bx/gr_cfg_sig.sv
rtl/bx/gr_cfg_tp_ctrl.sv
rtl/bx/gr_cfg_regs.sv
rtl/bx/gr_cfg_counters.sv
rtl/bx/gr_cfg.sv
rtl/core/gr_wilk_run.sv
rtl/core/gr_wilk_bank.sv
rtl/core/gr_wilk_drain.sv
rtl/core/gr_wilk.sv
rtl/core/gr_ped_isqrt.sv
rtl/core/gr_ped_stats.sv
rtl/core/gr_ped.sv
rtl/core/gr_tabcrc.sv
rtl/core/gr_evb_inq.sv
rtl/core/gr_evb_writer.sv
rtl/core/gr_evb_obuf.sv
rtl/core/gr_evb_reader.sv
rtl/core/gr_evb_map_writer.sv
rtl/core/gr_evb_map_reader.sv
rtl/core/gr_evb.sv
rtl/top/gr_core.sv
rtl/top/gr_train_top.sv
