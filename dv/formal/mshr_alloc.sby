[tasks]
prove_four
prove_two
cover

[options]
prove_four: mode prove
prove_two: mode prove
cover: mode cover
cover: depth 16

[engines]
prove_four: abc pdr
prove_two: abc pdr
cover: smtbmc boolector

[script]
prove_four: read_slang -I . -G NUM_MSHR=4 -G LIFETIME=2 -G CHECK_FLAGS=0 --top bll_mshr_alloc_formal bll_mshr_alloc.v bll_mshr_alloc_formal.sv
prove_two: read_slang -I . -G NUM_MSHR=2 -G LIFETIME=3 --top bll_mshr_alloc_formal bll_mshr_alloc.v bll_mshr_alloc_formal.sv
cover: read_slang -I . -G NUM_MSHR=2 -G LIFETIME=3 --top bll_mshr_alloc_formal bll_mshr_alloc.v bll_mshr_alloc_formal.sv
prep -top bll_mshr_alloc_formal

[files]
../../rtl/include/bll_defs.vh
../../rtl/core/bll_mshr_alloc.v
bll_mshr_alloc_formal.sv
