[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 16

[engines]
bmc: smtbmc boolector
cover: smtbmc boolector

[script]
bmc: read_slang -I . --top bll_mshr_table_formal -G NUM_FQ=2 -G FQ_IDX_W=1 bll_rr_arb.v bll_mshr_fq.v bll_mshr_table.v bll_mshr_wait.v bll_mshr_table_formal.sv
cover: read_slang -I . --top bll_mshr_table_formal -G NUM_FQ=2 -G FQ_IDX_W=1 bll_rr_arb.v bll_mshr_fq.v bll_mshr_table.v bll_mshr_wait.v bll_mshr_table_formal.sv
prep -top bll_mshr_table_formal

[files]
../../rtl/include/bll_defs.vh
../../rtl/lib/bll_rr_arb.v
../../rtl/core/bll_mshr_fq.v
../../rtl/core/bll_mshr_table.v
../../rtl/core/bll_mshr_wait.v
bll_mshr_table_formal.sv
