// Grant checks for bll_rr_arb
module bll_rr_arb_sva #(
    parameter N = 4,
    parameter INDEX_W = 2
) (
    input clk,
    input rst_n,
    input [N-1:0] request,
    input advance,
    input [N-1:0] grant,
    input [INDEX_W-1:0] grant_index,
    input [N-1:0] priority_reg
);

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) $onehot0(grant));

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) (grant & ~request) == '0);

  a_grant_when_requested :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) (request != '0) |-> (grant != '0));

  a_index_matches :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) (grant != '0) |-> grant[grant_index]);

  // The first request at or above the pointer, found by subtraction
  wire [2*N-1:0] double_request = {request, request};
  wire [2*N-1:0] double_grant = double_request & ~(double_request - {{N{1'b0}}, priority_reg});

  a_grant_from_pointer :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      grant == (double_grant[N-1:0] | double_grant[2*N-1:N]));

  a_priority_onehot :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) $onehot(priority_reg));

  a_priority_holds :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) !advance |=> $stable(priority_reg));

endmodule

bind bll_rr_arb bll_rr_arb_sva #(
    .N      (N),
    .INDEX_W(INDEX_W)
) u_bll_rr_arb_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .request     (request),
    .advance     (advance),
    .grant       (grant),
    .grant_index (grant_index),
    .priority_reg(priority_reg)
);
