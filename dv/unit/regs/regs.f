+incdir+rtl/include
rtl/lib/bll_ram_sp_tile.v
rtl/lib/bll_ram_sp.v
rtl/lib/bll_ram_1r1w_tile.v
rtl/lib/bll_ram_tiles.v
rtl/lib/bll_ram_1r1w.v
rtl/lib/bll_fifo.v
rtl/lib/bll_skid.v
rtl/lib/bll_rr_arb.v
rtl/lib/bll_ram_sp_sva.sv
rtl/lib/bll_ram_1r1w_sva.sv
rtl/lib/bll_fifo_sva.sv
rtl/lib/bll_skid_sva.sv
rtl/lib/bll_rr_arb_sva.sv
rtl/core/bll_occring_pick.v
rtl/core/bll_occring.v
rtl/core/bll_cfgstop.v
rtl/core/bll_maint_cmd.v
rtl/core/bll_regs_part.v
rtl/core/bll_regs_errlog.v
rtl/core/bll_regs.v
rtl/core/bll_occring_sva.sv
rtl/core/bll_cfgstop_sva.sv
rtl/core/bll_regs_errlog_sva.sv
rtl/core/bll_regs_sva.sv
dv/unit/regs/bll_regs_harness.v
