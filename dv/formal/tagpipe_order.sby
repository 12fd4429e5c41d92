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
prove: read_slang -I . -G LOCKS=2 -G SEQ_W=3 --top bll_tagpipe_order_formal bll_tagpipe_order.v bll_tagpipe_order_formal.sv
cover: read_slang -I . -G LOCKS=2 -G SEQ_W=3 --top bll_tagpipe_order_formal bll_tagpipe_order.v bll_tagpipe_order_formal.sv
prep -top bll_tagpipe_order_formal

[files]
../../rtl/include/bll_defs.vh
../../rtl/core/bll_tagpipe_order.v
bll_tagpipe_order_formal.sv
