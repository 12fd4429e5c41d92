+incdir+rtl/include
rtl/core/bll_stash.v
rtl/core/bll_stash_sva.sv
