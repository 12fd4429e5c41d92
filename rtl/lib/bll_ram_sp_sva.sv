// Usage checks for bll_ram_sp
module bll_ram_sp_sva #(
    parameter DEPTH  = 256,
    parameter ADDR_W = 8
) (
    input clk,
    input en,
    input we,
    input [ADDR_W-1:0] addr
);

  a_addr_in_range :
  assert property (@(posedge clk) en |-> (32'(addr) < DEPTH));

  // A write without enable is dropped by the RAM, so it is always a caller bug
  a_write_needs_enable :
  assert property (@(posedge clk) we |-> en);

endmodule

bind bll_ram_sp bll_ram_sp_sva #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_bll_ram_sp_sva (
    .clk (clk),
    .en  (en),
    .we  (we),
    .addr(addr)
);
