// Entry round-robin against an outside pointer mask, as prefix-OR scans
module bll_ingress_pick #(
    parameter integer N = 128
) (
    input  wire [N-1:0] request,
    input  wire [N-1:0] mask,
    output wire         any,
    output wire [N-1:0] grant,
    output wire [N-1:0] mask_next
);

  localparam integer Levels = (N > 1) ? $clog2(N) : 1;

  // Requests at or above the pointer first, then from position 0
  wire [N-1:0] upper_request = request & mask;
  wire [N-1:0] upper_scan[0:Levels];
  wire [N-1:0] all_scan[0:Levels];
  assign upper_scan[0] = upper_request;
  assign all_scan[0]   = request;

  genvar level;
  generate
    for (level = 0; level < Levels; level = level + 1) begin : g_scan
      assign upper_scan[level+1] = upper_scan[level] | (upper_scan[level] << (1 << level));
      assign all_scan[level+1]   = all_scan[level] | (all_scan[level] << (1 << level));
    end
  endgenerate

  wire upper_any = upper_scan[Levels][N-1];
  assign any = all_scan[Levels][N-1];
  assign grant = upper_any ? (upper_request & ~(upper_scan[Levels] << 1)) :
      (request & ~(all_scan[Levels] << 1));
  assign mask_next = upper_any ? (upper_scan[Levels] << 1) : (all_scan[Levels] << 1);

endmodule
