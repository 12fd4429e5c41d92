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

  a_addr_in_range :
  assert property (@(posedge clk) disable iff (edges == 2'd0) en |-> (32'(addr) < DEPTH));

  // A write without enable is dropped by the RAM, so it is always a caller bug
  a_write_needs_enable :
  assert property (@(posedge clk) disable iff (edges == 2'd0) we |-> en);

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
