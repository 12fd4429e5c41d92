`include "bll_defs.vh"

// Checkers for the register block
module bll_regs_sva #(
    parameter integer NUM_SLICES  = 8,
    parameter integer NUM_PARTIDS = 32
) (
    input wire clk,
    input wire rst_n,
    input wire s_apb_psel,
    input wire s_apb_penable,
    input wire s_apb_pready,
    input wire s_apb_pslverr,
    input wire [NUM_PARTIDS*`BLL_ROW_W-1:0] cfg_shadow,
    input wire [8*6-1:0] cfg_shadow_bind,
    input wire commit_busy,
    input wire cfg_apply,
    input wire cfg_rd_valid,
    input wire [2:0] cfg_rd_slice,
    input wire [NUM_SLICES-1:0] slice_init_done
);

  // APB response only in an access phase
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) s_apb_pready |-> s_apb_psel && s_apb_penable);
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) s_apb_pslverr |-> s_apb_pready);

  // one apply pulse, and a shadow broadcast that holds still from the check to the apply
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) cfg_apply |=> !cfg_apply);
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) commit_busy && $past(
      rst_n && commit_busy
  ) |-> $stable(
      cfg_shadow
  ) && $stable(
      cfg_shadow_bind
  ));
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) cfg_apply |-> $past(
      rst_n
  ) && $stable(
      cfg_shadow
  ) && $stable(
      cfg_shadow_bind
  ));

  // slice reads only after that slice's init walk
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      cfg_rd_valid |-> |(slice_init_done & (NUM_SLICES'(1) << cfg_rd_slice)));

endmodule

bind bll_regs bll_regs_sva #(
    .NUM_SLICES (NUM_SLICES),
    .NUM_PARTIDS(NUM_PARTIDS)
) u_regs_sva (
    .clk(clk),
    .rst_n(rst_n),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pready(s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .cfg_shadow(cfg_shadow),
    .cfg_shadow_bind(cfg_shadow_bind),
    .commit_busy(commit_busy),
    .cfg_apply(cfg_apply),
    .cfg_rd_valid(cfg_rd_valid),
    .cfg_rd_slice(cfg_rd_slice),
    .slice_init_done(slice_init_done)
);
