// Lowest request of a vector, one-hot and as an index, from a log-depth
// prefix OR. above marks the positions past the lowest request, which is the
// mask a round-robin keeps after granting it.
module bll_ingress_first #(
    parameter integer N = 8
) (
    input  wire [                        N-1:0] request,
    output wire [                        N-1:0] first,
    output wire [                        N-1:0] above,
    output wire [((N > 1) ? $clog2(N) : 1)-1:0] index,
    output wire                                 any
);

  localparam integer Levels = (N > 1) ? $clog2(N) : 1;

  // Prefix OR of the requests below every position. Level 0 holds the
  // request one place down and every level doubles the reach.
  wire [N*(Levels+1)-1:0] below;

  genvar level;
  genvar position;
  genvar bit_index;
  generate
    assign below[0] = 1'b0;
    if (N > 1) begin : g_shift
      assign below[N-1:1] = request[N-2:0];
    end

    for (level = 0; level < Levels; level = level + 1) begin : g_level
      for (position = 0; position < N; position = position + 1) begin : g_position
        if (position >= (1 << level)) begin : g_join
          assign below[(level+1)*N+position] = below[level*N+position] |
              below[level*N+position-(1<<level)];
        end else begin : g_pass
          assign below[(level+1)*N+position] = below[level*N+position];
        end
      end
    end

    // Index bits as OR trees over the positions that have the bit set
    for (bit_index = 0; bit_index < Levels; bit_index = bit_index + 1) begin : g_index
      wire [N-1:0] taps;
      for (position = 0; position < N; position = position + 1) begin : g_tap
        if (((position >> bit_index) % 2) == 1) begin : g_on
          assign taps[position] = first[position];
        end else begin : g_off
          assign taps[position] = 1'b0;
        end
      end
      assign index[bit_index] = |taps;
    end
  endgenerate

  assign above = below[Levels*N+:N];
  assign first = request & ~above;
  assign any   = above[N-1] | request[N-1];

endmodule
