+incdir+rtl/include
rtl/core/bll_occring_pick.v
rtl/core/bll_occring.v
rtl/core/bll_occring_sva.sv
dv/unit/occring/bll_occring_harness.v
