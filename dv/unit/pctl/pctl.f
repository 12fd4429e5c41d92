+incdir+rtl/include
rtl/lib/bll_ram_1r1w_tile.v
rtl/lib/bll_ram_1r1w.v
rtl/lib/bll_ram_1r1w_sva.sv
rtl/core/bll_pctl_div.v
rtl/core/bll_pctl_mul.v
rtl/core/bll_pctl_curve.v
rtl/core/bll_pctl_round.v
rtl/core/bll_pctl_plan.v
rtl/core/bll_pctl_score.v
rtl/core/bll_pctl_update.v
rtl/core/bll_pctl_regs.v
rtl/core/bll_pctl.v
rtl/core/bll_pctl_sva.sv
dv/unit/pctl/bll_pctl_harness.v
