// Round-robin arbiter with a one-hot priority pointer.
// Beside the pointer we keep a mask of the positions above the last winner.
// The grant is the lowest request under the mask, or the lowest request when
// none is under it, and both lowest-bit searches are log-depth prefix ORs.
// The pointer moves past the winner only in a cycle where advance is asserted.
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
  localparam LEVELS = (N > 1) ? $clog2(N) : 1;

  reg [N-1:0] priority_reg;
  reg [N-1:0] upper_reg;
  reg [INDEX_W-1:0] winner_index;
  integer bit_index;

  // Requests below each position, as prefix ORs over LEVELS steps
  function automatic [N-1:0] below;
    input [N-1:0] vector;
    reg [N-1:0] span;
    integer level;
    integer position;
    begin
      span = vector << 1;
      for (level = 0; level < LEVELS; level = level + 1) begin
        for (position = N - 1; position >= 0; position = position - 1) begin
          if (position >= (1 << level)) begin
            span[position] = span[position] | span[position-(1<<level)];
          end
        end
      end
      below = span;
    end
  endfunction

  wire [N-1:0] upper_request = request & upper_reg;
  wire upper_any = (upper_request != {N{1'b0}});
  wire [N-1:0] upper_grant = upper_request & ~below(upper_request);
  wire [N-1:0] lower_grant = request & ~below(request);

  wire [N-1:0] rotated_grant;

  assign grant = upper_any ? upper_grant : lower_grant;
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

  // Priority pointer. After the top position wins the mask is empty, which
  // searches from position 0 exactly as a full mask would.
  always @(posedge clk) begin
    if (!rst_n) begin
      priority_reg <= {{(N - 1) {1'b0}}, 1'b1};
      upper_reg <= {N{1'b1}};
    end else if (advance && (request != {N{1'b0}})) begin
      priority_reg <= rotated_grant;
      upper_reg <= below(grant);
    end
  end

endmodule
