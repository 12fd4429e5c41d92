// Round-robin arbiter with a one-hot priority pointer.
// The request vector is doubled and the pointer subtracted from it, which
// finds the first request at or above the pointer in one carry chain. The
// pointer moves past the winner only in a cycle where advance is asserted.
module bll_rr_arb #(
    parameter N = 4
) (
    input clk,
    input rst_n,
    input [N-1:0] request,
    input advance,
    output [N-1:0] grant,
    output [((N > 1) ? $clog2(N) : 1)-1:0] grant_index
);

  localparam INDEX_W = (N > 1) ? $clog2(N) : 1;

  reg [N-1:0] priority_reg;
  reg [INDEX_W-1:0] winner_index;
  integer bit_index;

  wire [2*N-1:0] double_request = {request, request};
  wire [2*N-1:0] pointer_wide = {{N{1'b0}}, priority_reg};
  wire [2*N-1:0] double_grant = double_request & ~(double_request - pointer_wide);

  wire [N-1:0] rotated_grant;

  assign grant = double_grant[N-1:0] | double_grant[2*N-1:N];
  assign grant_index = winner_index;

  // Grant encoder
  always @(*) begin
    winner_index = {INDEX_W{1'b0}};
    for (bit_index = 0; bit_index < N; bit_index = bit_index + 1) begin
      if (grant[bit_index]) begin
        winner_index = winner_index | bit_index[INDEX_W-1:0];
      end
    end
  end

  generate
    if (N > 1) begin : g_rotate
      assign rotated_grant = {grant[N-2:0], grant[N-1]};
    end else begin : g_single
      assign rotated_grant = grant;
    end
  endgenerate

  // Priority pointer
  always @(posedge clk) begin
    if (!rst_n) begin
      priority_reg <= {{(N - 1) {1'b0}}, 1'b1};
    end else if (advance && (request != {N{1'b0}})) begin
      priority_reg <= rotated_grant;
    end
  end

endmodule
