[tasks]
prove_two
prove_three
cover

[options]
prove_two: mode prove
prove_three: mode prove
cover: mode cover
cover: depth 16

[engines]
prove_two: abc pdr
prove_three: abc pdr
cover: smtbmc boolector

[script]
prove_two: read_slang -I . -G LOCKS=2 -G SEQ_W=3 --top bll_tagpipe_order_formal bll_tagpipe_order.v bll_tagpipe_order_formal.sv
prove_three: read_slang -I . -G LOCKS=3 -G SEQ_W=3 --top bll_tagpipe_order_formal bll_tagpipe_order.v bll_tagpipe_order_formal.sv
cover: read_slang -I . -G LOCKS=2 -G SEQ_W=3 --top bll_tagpipe_order_formal bll_tagpipe_order.v bll_tagpipe_order_formal.sv
prep -top bll_tagpipe_order_formal

[files]
../../rtl/include/bll_defs.vh
../../rtl/core/bll_tagpipe_order.v
bll_tagpipe_order_formal.sv
