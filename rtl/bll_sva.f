// Bound checkers, read after bll_rtl.f by simulation and lint only

// Library
rtl/lib/bll_ram_sp_sva.sv
rtl/lib/bll_ram_1r1w_sva.sv
rtl/lib/bll_fifo_sva.sv
rtl/lib/bll_skid_sva.sv
rtl/lib/bll_rr_arb_sva.sv
rtl/lib/bll_secded_enc_sva.sv
rtl/lib/bll_secded_dec_sva.sv

// Units, one line per rtl/core checker
rtl/core/bll_ingress_sva.sv
rtl/core/bll_ingress_issue_sva.sv
rtl/core/bll_tagpipe_sva.sv
rtl/core/bll_tagpipe_decide_sva.sv
rtl/core/bll_tagpipe_order_sva.sv
rtl/core/bll_tagpipe_probe_sva.sv
rtl/core/bll_mshr_sva.sv
rtl/core/bll_mshr_wbb_sva.sv
rtl/core/bll_data_merge_sva.sv
rtl/core/bll_data_slots_sva.sv
rtl/core/bll_data_bank_sva.sv
rtl/core/bll_data_sva.sv
rtl/core/bll_egress_bucket_sva.sv
rtl/core/bll_egress_sva.sv
rtl/core/bll_occring_sva.sv
rtl/core/bll_umon_sva.sv
rtl/core/bll_stash_sva.sv
rtl/core/bll_maint_sva.sv
rtl/core/bll_cfgstop_sva.sv
rtl/core/bll_regs_errlog_sva.sv
rtl/core/bll_regs_sva.sv
rtl/core/bll_pctl_sva.sv
