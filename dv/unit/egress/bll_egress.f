// bll_egress unit build, paths from the repository root
+incdir+rtl/include
rtl/lib/bll_fifo.v
rtl/lib/bll_rr_arb.v
rtl/core/bll_egress_bucket.v
rtl/core/bll_egress.v
rtl/lib/bll_fifo_sva.sv
rtl/lib/bll_rr_arb_sva.sv
rtl/core/bll_egress_bucket_sva.sv
rtl/core/bll_egress_sva.sv
