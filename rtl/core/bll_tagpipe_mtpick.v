`include "bll_defs.vh"

// Way pick of a maintenance operation at T4. Among the ways T3 marked for
// action it takes the lowest one, or for a reclaim the one with the highest
// RRPV, and tells whether the operation can act on it now or must be sent
// again.
module bll_tagpipe_mtpick (
    input wire [`BLL_IOP_W-1:0] op,
    input wire [`BLL_WAY_W-1:0] first_way,
    input wire [ `BLL_WAYS-1:0] action_mask,
    input wire [ `BLL_WAYS-1:0] dirty_mask,
    input wire [ `BLL_WAYS-1:0] evict_blocked_mask,
    input wire [          31:0] rrpv_row,
    input wire                  wbb_ok,

    output wire                  found,
    output reg  [`BLL_WAY_W-1:0] way,
    output wire                  write_back,
    output wire                  invalidate,
    output wire                  retry,
    output wire                  more,
    output wire [`BLL_WAY_W-1:0] next_way
);

  localparam integer WAYS = `BLL_WAYS;

  wire reclaim = (op == `BLL_IOP_RECLAIM);

  // Reclaim candidates at the highest RRPV present
  reg [WAYS-1:0] at_level[0:3];
  reg [WAYS-1:0] pick_mask;
  integer index;
  integer level;

  always @(*) begin
    for (level = 0; level < 4; level = level + 1) begin
      for (index = 0; index < WAYS; index = index + 1) begin
        at_level[level][index] = action_mask[index] && (rrpv_row[2*index+:2] == level[1:0]);
      end
    end
    if (!reclaim) begin
      pick_mask = action_mask;
    end else if (|at_level[3]) begin
      pick_mask = at_level[3];
    end else if (|at_level[2]) begin
      pick_mask = at_level[2];
    end else if (|at_level[1]) begin
      pick_mask = at_level[1];
    end else begin
      pick_mask = at_level[0];
    end

    way = {`BLL_WAY_W{1'b0}};
    for (index = WAYS - 1; index >= 0; index = index - 1) begin
      if (pick_mask[index]) begin
        way = index[`BLL_WAY_W-1:0];
      end
    end
  end

  // What the picked line needs
  assign found = |action_mask;
  assign invalidate = (op == `BLL_IOP_INVAL) || (op == `BLL_IOP_CLEAN_INVAL) || reclaim;
  assign write_back = dirty_mask[way] && ((op == `BLL_IOP_CLEAN) ||
      (op == `BLL_IOP_CLEAN_INVAL) || reclaim);
  assign retry = found && ((write_back && !wbb_ok) || (invalidate && evict_blocked_mask[way]));

  // Later ways lie above the picked one, because it is the lowest marked
  wire several = (action_mask & (action_mask - 1'b1)) != {WAYS{1'b0}};
  assign more = found && !retry && !reclaim && several;
  assign next_way = retry ? first_way : way + 1'b1;

endmodule
