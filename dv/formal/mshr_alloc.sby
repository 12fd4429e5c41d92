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
read_slang -I . --top bll_mshr_alloc_formal bll_mshr_alloc.v bll_mshr_alloc_formal.sv
prep -top bll_mshr_alloc_formal

[files]
../../rtl/include/bll_defs.vh
../../rtl/core/bll_mshr_alloc.v
bll_mshr_alloc_formal.sv
