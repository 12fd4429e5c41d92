// bll_data unit build, paths from the repository root
+incdir+rtl/include
rtl/lib/bll_ram_sp_tile.v
rtl/lib/bll_ram_1r1w_tile.v
rtl/lib/bll_ram_tiles.v
rtl/lib/bll_ram_sp.v
rtl/lib/bll_fifo.v
rtl/lib/bll_rr_arb.v
rtl/lib/bll_secded_enc.v
rtl/lib/bll_secded_dec.v
rtl/core/bll_data_merge.v
rtl/core/bll_data_slots.v
rtl/core/bll_data_codec.v
rtl/core/bll_data_fifo.v
rtl/core/bll_data_keys.v
rtl/core/bll_data_queues.v
rtl/core/bll_data_seq.v
rtl/core/bll_data_results.v
rtl/core/bll_data_bank.v
rtl/core/bll_data.v
rtl/lib/bll_ram_sp_sva.sv
rtl/lib/bll_fifo_sva.sv
rtl/lib/bll_rr_arb_sva.sv
rtl/lib/bll_secded_enc_sva.sv
rtl/lib/bll_secded_dec_sva.sv
rtl/core/bll_data_merge_sva.sv
rtl/core/bll_data_slots_sva.sv
rtl/core/bll_data_bank_sva.sv
rtl/core/bll_data_sva.sv
