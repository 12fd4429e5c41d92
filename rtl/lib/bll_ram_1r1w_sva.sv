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

  // The RAM has no reset, so its callers' enables are only meaningful from
  // the second clock edge on, once their reset has been seen.
  // verilator lint_off PROCASSINIT
  logic [1:0] edges = 2'd0;
  // verilator lint_on PROCASSINIT
  always @(posedge clk) begin
    if (edges != 2'd2) begin
      edges <= edges + 2'd1;
    end
  end

  a_write_addr_in_range :
  assert property (@(posedge clk) disable iff (edges == 2'd0) we |-> (32'(waddr) < DEPTH));

  a_read_addr_in_range :
  assert property (@(posedge clk) disable iff (edges == 2'd0) re |-> (32'(raddr) < DEPTH));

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
