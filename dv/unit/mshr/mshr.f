+incdir+rtl/include
rtl/lib/bll_ram_1r1w.v
rtl/lib/bll_rr_arb.v
rtl/lib/bll_fifo.v
rtl/lib/bll_fifo_sva.sv
rtl/lib/bll_ram_1r1w_sva.sv
rtl/lib/bll_rr_arb_sva.sv
rtl/core/bll_mshr_alloc.v
rtl/core/bll_mshr_wait.v
rtl/core/bll_mshr_lb.v
rtl/core/bll_mshr_wbb_data.v
rtl/core/bll_mshr_wbb.v
rtl/core/bll_mshr_fq.v
rtl/core/bll_mshr_table.v
rtl/core/bll_mshr.v
rtl/core/bll_mshr_sva.sv
rtl/core/bll_mshr_wbb_sva.sv
