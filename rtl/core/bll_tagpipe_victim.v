`include "bll_defs.vh"

// Victim choice for a fill pass from four way masks, with the SRRIP pick and
// the aged replacement row written back by the same fill.
module bll_tagpipe_victim (
    input wire [`BLL_WAYS-1:0] valid_mask,
    input wire [`BLL_WAYS-1:0] own_mask,
    input wire [`BLL_WAYS-1:0] over_ceiling_mask,
    input wire [`BLL_WAYS-1:0] over_guarantee_mask,
    input wire                 own_only,
    input wire [         31:0] rrpv_row,

    output reg                  found,
    output reg [`BLL_WAY_W-1:0] way,
    output reg [          31:0] rrpv_next
);

  localparam integer WAYS = `BLL_WAYS;
  localparam [1:0] INSERT_RRPV = 2'd2;

  reg [WAYS-1:0] invalid_mask;
  reg [WAYS-1:0] candidates;
  reg [WAYS-1:0] at_level[0:3];
  reg [WAYS-1:0] chosen_mask;
  reg [1:0] highest;
  reg [1:0] age;
  reg [2:0] aged;
  reg use_invalid;
  integer w;
  integer level;

  always @(*) begin
    invalid_mask = ~valid_mask;
    use_invalid  = 1'b0;
    candidates   = {WAYS{1'b0}};

    // Candidate class
    if (own_only) begin
      candidates = own_mask & valid_mask;
    end else if (|invalid_mask) begin
      use_invalid = 1'b1;
    end else if (|over_ceiling_mask) begin
      candidates = over_ceiling_mask;
    end else if (|over_guarantee_mask) begin
      candidates = over_guarantee_mask;
    end else begin
      candidates = own_mask & valid_mask;
    end

    // Highest RRPV among the candidates
    for (level = 0; level < 4; level = level + 1) begin
      for (w = 0; w < WAYS; w = w + 1) begin
        at_level[level][w] = candidates[w] && (rrpv_row[2*w+:2] == level[1:0]);
      end
    end
    if (|at_level[3]) begin
      highest = 2'd3;
    end else if (|at_level[2]) begin
      highest = 2'd2;
    end else if (|at_level[1]) begin
      highest = 2'd1;
    end else begin
      highest = 2'd0;
    end
    chosen_mask = use_invalid ? invalid_mask : at_level[highest];
    age = use_invalid ? 2'd0 : 2'd3 - highest;

    // Lowest way of the chosen mask
    found = use_invalid || |candidates;
    way = {`BLL_WAY_W{1'b0}};
    for (w = WAYS - 1; w >= 0; w = w - 1) begin
      if (chosen_mask[w]) begin
        way = w[`BLL_WAY_W-1:0];
      end
    end

    // Aging saturates at 3, the new line goes in at 2
    for (w = 0; w < WAYS; w = w + 1) begin
      aged = {1'b0, rrpv_row[2*w+:2]} + {1'b0, age};
      rrpv_next[2*w+:2] = aged[2] ? 2'd3 : aged[1:0];
    end
    if (found) begin
      rrpv_next[2*way+:2] = INSERT_RRPV;
    end else begin
      rrpv_next = rrpv_row;
    end
  end

endmodule
