// Usage checks for bll_ram_1r1w
module bll_ram_1r1w_sva #(
    parameter DEPTH  = 64,
    parameter ADDR_W = 6
) (
    input clk,
    input we,
    input [ADDR_W-1:0] waddr,
    input re,
    input [ADDR_W-1:0] raddr
);

  a_write_addr_in_range :
  assert property (@(posedge clk) we |-> (32'(waddr) < DEPTH));

  a_read_addr_in_range :
  assert property (@(posedge clk) re |-> (32'(raddr) < DEPTH));

endmodule

bind bll_ram_1r1w bll_ram_1r1w_sva #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_bll_ram_1r1w_sva (
    .clk  (clk),
    .we   (we),
    .waddr(waddr),
    .re   (re),
    .raddr(raddr)
);
