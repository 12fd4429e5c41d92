// Shipped RTL in dependency order, paths from the repository root
+incdir+rtl/include

// Library
rtl/lib/bll_ram_sp_tile.v
rtl/lib/bll_ram_1r1w_tile.v
rtl/lib/bll_ram_tiles.v
rtl/lib/bll_ram_sp.v
rtl/lib/bll_ram_1r1w.v
rtl/lib/bll_fifo.v
rtl/lib/bll_skid.v
rtl/lib/bll_rr_arb.v
rtl/lib/bll_secded_enc.v
rtl/lib/bll_secded_dec.v

// Units, one line per rtl/core file, bll_top last
rtl/core/bll_ingress_idtab.v
rtl/core/bll_ingress_decode.v
rtl/core/bll_ingress_step.v
rtl/core/bll_ingress_cap.v
rtl/core/bll_ingress_pick.v
rtl/core/bll_ingress_rchan.v
rtl/core/bll_ingress_read.v
rtl/core/bll_ingress_write.v
rtl/core/bll_ingress_partids.v
rtl/core/bll_ingress_issue.v
rtl/core/bll_ingress.v
rtl/core/bll_tagpipe_wq.v
rtl/core/bll_tagpipe_locks.v
rtl/core/bll_tagpipe_victim.v
rtl/core/bll_tagpipe_scope.v
rtl/core/bll_tagpipe_mtpick.v
rtl/core/bll_tagpipe_order.v
rtl/core/bll_tagpipe_decide.v
rtl/core/bll_tagpipe_hold.v
rtl/core/bll_tagpipe_admit.v
rtl/core/bll_tagpipe_rows.v
rtl/core/bll_tagpipe_compare.v
rtl/core/bll_tagpipe.v
rtl/core/bll_mshr_alloc.v
rtl/core/bll_mshr_wait.v
rtl/core/bll_mshr_fq.v
rtl/core/bll_mshr_table.v
rtl/core/bll_mshr_lb.v
rtl/core/bll_mshr_wbb_data.v
rtl/core/bll_mshr_wbb.v
rtl/core/bll_mshr.v
rtl/core/bll_data_merge.v
rtl/core/bll_data_slots.v
rtl/core/bll_data_codec.v
rtl/core/bll_data_fifo.v
rtl/core/bll_data_keys.v
rtl/core/bll_data_queues.v
rtl/core/bll_data_seq.v
rtl/core/bll_data_results.v
rtl/core/bll_data_bank.v
rtl/core/bll_data.v
rtl/core/bll_egress_bucket.v
rtl/core/bll_egress.v
rtl/core/bll_occring_pick.v
rtl/core/bll_occring.v
rtl/core/bll_umon.v
rtl/core/bll_stash.v
rtl/core/bll_maint.v
rtl/core/bll_cfgstop.v
rtl/core/bll_slice.v
rtl/core/bll_maint_cmd.v
rtl/core/bll_regs_part.v
rtl/core/bll_regs_errlog.v
rtl/core/bll_regs.v
rtl/core/bll_pctl_div.v
rtl/core/bll_pctl_mul.v
rtl/core/bll_pctl_curve.v
rtl/core/bll_pctl_round.v
rtl/core/bll_pctl_plan.v
rtl/core/bll_pctl_score.v
rtl/core/bll_pctl_update.v
rtl/core/bll_pctl_regs.v
rtl/core/bll_pctl.v
rtl/core/bll_top.v
