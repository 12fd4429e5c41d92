[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc boolector

[script]
read_slang -I . --top bll_mshr_table_formal bll_rr_arb.v bll_mshr_fq.v bll_mshr_table.v bll_mshr_wait.v bll_mshr_table_formal.sv
prep -top bll_mshr_table_formal

[files]
../../rtl/include/bll_defs.vh
../../rtl/lib/bll_rr_arb.v
../../rtl/core/bll_mshr_fq.v
../../rtl/core/bll_mshr_table.v
../../rtl/core/bll_mshr_wait.v
bll_mshr_table_formal.sv
