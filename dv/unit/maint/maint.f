+incdir+rtl/include
rtl/core/bll_maint.v
rtl/core/bll_maint_sva.sv
