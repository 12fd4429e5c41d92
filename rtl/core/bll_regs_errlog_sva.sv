// Checkers for the error log intake
module bll_regs_errlog_sva #(
    parameter integer NUM_SLICES = 8
) (
    input wire clk,
    input wire rst_n,
    input wire [NUM_SLICES-1:0] err_valid,
    input wire [NUM_SLICES-1:0] err_ready,
    input wire [NUM_SLICES-1:0] held_valid,
    input wire [NUM_SLICES-1:0] grant
);

  // one held entry granted, and a held entry blocks its slice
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

bind bll_regs_errlog bll_regs_errlog_sva #(
    .NUM_SLICES(NUM_SLICES)
) u_errlog_sva (
    .clk(clk),
    .rst_n(rst_n),
    .err_valid(err_valid),
    .err_ready(err_ready),
    .held_valid(held_valid_reg),
    .grant(grant)
);
