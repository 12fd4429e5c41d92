// bll_ingress and what it uses, with its checkers
+incdir+rtl/include
rtl/lib/bll_ram_1r1w.v
rtl/lib/bll_fifo.v
rtl/lib/bll_skid.v
rtl/lib/bll_rr_arb.v
rtl/lib/bll_fifo_sva.sv
rtl/lib/bll_skid_sva.sv
rtl/lib/bll_rr_arb_sva.sv
rtl/lib/bll_ram_1r1w_sva.sv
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
rtl/core/bll_ingress_sva.sv
rtl/core/bll_ingress_issue_sva.sv
