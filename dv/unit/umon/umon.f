// bll_umon unit build, paths from the repository root
+incdir+rtl/include
rtl/lib/bll_ram_1r1w_tile.v
rtl/lib/bll_ram_1r1w.v
rtl/core/bll_umon.v
rtl/lib/bll_ram_1r1w_sva.sv
rtl/core/bll_umon_sva.sv
