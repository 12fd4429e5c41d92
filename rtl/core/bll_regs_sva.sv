// Checkers for the register block
module bll_regs_sva #(
    parameter integer NUM_SLICES = 8
) (
    input wire clk,
    input wire rst_n,
    input wire s_apb_psel,
    input wire s_apb_penable,
    input wire s_apb_pready,
    input wire s_apb_pslverr,
    input wire cfg_wr_valid,
    input wire cfg_apply,
    input wire cfg_rd_valid,
    input wire [2:0] cfg_rd_slice,
    input wire [NUM_SLICES-1:0] slice_init_done
);

  // APB response only in an access phase
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) s_apb_pready |-> s_apb_psel && s_apb_penable);
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) s_apb_pslverr |-> s_apb_pready);

  // one apply pulse, never together with a shadow write
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) cfg_apply |=> !cfg_apply);
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) !(cfg_wr_valid && cfg_apply));

  // slice reads only after that slice's init walk
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      cfg_rd_valid |-> |(slice_init_done & (NUM_SLICES'(1) << cfg_rd_slice)));

endmodule

bind bll_regs bll_regs_sva #(
    .NUM_SLICES(NUM_SLICES)
) u_regs_sva (
    .clk(clk),
    .rst_n(rst_n),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pready(s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .cfg_wr_valid(cfg_wr_valid),
    .cfg_apply(cfg_apply),
    .cfg_rd_valid(cfg_rd_valid),
    .cfg_rd_slice(cfg_rd_slice),
    .slice_init_done(slice_init_done)
);
