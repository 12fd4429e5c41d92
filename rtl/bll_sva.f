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
