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
    input wire [NUM_SLICES-1:0] slice_init_done,
    input wire [NUM_SLICES-1:0] err_valid,
    input wire [NUM_SLICES-1:0] err_ready,
    input wire [NUM_SLICES-1:0] held_valid,
    input wire [NUM_SLICES-1:0] grant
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

  // error intake grants one held entry, and a held entry blocks its slice
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) $onehot0(grant));
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) (grant & ~held_valid) == '0);
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (err_ready & held_valid & ~grant) == '0);

  // a refused slice finds its earlier entry still held
  genvar slice;
  generate
    for (slice = 0; slice < NUM_SLICES; slice = slice + 1) begin : g_err_held
      assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
          err_valid[slice] && !err_ready[slice] |=> held_valid[slice]);
    end
  endgenerate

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
    .slice_init_done(slice_init_done),
    .err_valid(err_valid),
    .err_ready(err_ready),
    .held_valid(held_valid_reg),
    .grant(grant)
);
