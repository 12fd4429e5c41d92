+incdir+rtl/include
rtl/lib/bll_ram_sp.v
rtl/lib/bll_ram_sp_sva.sv
rtl/lib/bll_skid.v
rtl/lib/bll_skid_sva.sv
rtl/lib/bll_secded_enc.v
rtl/lib/bll_secded_enc_sva.sv
rtl/lib/bll_secded_dec.v
rtl/lib/bll_secded_dec_sva.sv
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
rtl/core/bll_tagpipe_sva.sv
rtl/core/bll_tagpipe_decide_sva.sv
rtl/core/bll_tagpipe_order_sva.sv
