rtl/kd_ram_sp.v
rtl/kd_ram_1r1w.v
rtl/kd_fifo.v
rtl/kd_reg_evt.v
rtl/kd_reg_tbl.v
rtl/kd_reg_stat.v
rtl/kd_reg.v
rtl/kd_ctx.v
rtl/kd_rr_pick.v
rtl/kd_rpt_pend.v
rtl/kd_rpt_table.v
rtl/kd_rpt_out.v
rtl/kd_rpt_dec.v
rtl/kd_rpt.v
rtl/kd_fair_recip.v
rtl/kd_fair_table.v
rtl/kd_fair_search.v
rtl/kd_fair_div.v
rtl/kd_fair.v
rtl/kd_alloc_share.v
rtl/kd_alloc.v
rtl/kd_tl_part.v
rtl/kd_tl.v
rtl/kd_frame.v
rtl/kd_map.v
rtl/kd_cfg_check.v
rtl/kd_cfg.v
rtl/kd_disc_rec.v
rtl/kd_disc_win.v
rtl/kd_disc_range.v
rtl/kd_disc.v
rtl/kd_bmon_list.v
rtl/kd_bmon.v
rtl/kd_stat_bank.v
rtl/kd_stat.v
rtl/kd_core.v
rtl/kd_top_frame.v
