// Shipped RTL in dependency order, paths from the repository root
+incdir+rtl/include

// Library
rtl/lib/bll_ram_sp_tile.v
rtl/lib/bll_ram_sp.v
rtl/lib/bll_ram_1r1w_tile.v
rtl/lib/bll_ram_1r1w.v
rtl/lib/bll_fifo.v
rtl/lib/bll_skid.v
rtl/lib/bll_rr_arb.v
rtl/lib/bll_secded_enc.v
rtl/lib/bll_secded_dec.v

// Units, one line per rtl/core file, bll_top last
