`include "bll_defs.vh"

// Maintenance masks at T3. For the set in T3 it marks the valid ways in the
// command scope and the ways that an internal maintenance operation would act
// on, and it says whether a fill of the request's line falls in the scope. The
// range compares are 34 bits per way, so they are done here and registered.
module bll_tagpipe_scope #(
    parameter integer SET_W    = 11,
    parameter integer PARTID_W = 5
) (
    // set and request in T3
    input wire [`BLL_WAYS*`BLL_TAG_ENTRY_W-1:0] entries,
    input wire [               `BLL_LINE_W-1:0] line,
    input wire [                  PARTID_W-1:0] partid,
    input wire                                  maint,
    input wire [                `BLL_IOP_W-1:0] op,
    input wire [                `BLL_WAY_W-1:0] first_way,

    // command scope, static while busy
    input wire                          cmd_busy,
    input wire [                   1:0] cmd_scope,
    input wire [`BLL_USER_PARTID_W-1:0] cmd_partid,
    input wire [        `BLL_WAY_W-1:0] cmd_way,
    input wire [       `BLL_LINE_W-1:0] cmd_lo_line,
    input wire [       `BLL_LINE_W-1:0] cmd_hi_line,

    output reg  [`BLL_WAYS-1:0] way_in_scope,
    output reg  [`BLL_WAYS-1:0] action_mask,
    output wire                 fill_in_scope,
    output wire                 fill_way_scope
);

  localparam integer ENTRY_W = `BLL_TAG_ENTRY_W;
  localparam integer TAG_W = `BLL_LINE_W - SET_W;
  localparam integer WAYS = `BLL_WAYS;
  localparam integer VALID_BIT = 30;
  localparam integer DIRTY_BIT = 29;
  localparam [1:0] SCOPE_ALL = 2'd0;
  localparam [1:0] SCOPE_RANGE = 2'd1;
  localparam [1:0] SCOPE_PARTID = 2'd2;
  localparam [1:0] SCOPE_WAY = 2'd3;

  wire [SET_W-1:0] set = line[SET_W-1:0];

  function in_range;
    input [`BLL_LINE_W-1:0] value;
    input [`BLL_LINE_W-1:0] low;
    input [`BLL_LINE_W-1:0] high;
    begin
      in_range = (value >= low) && (value <= high);
    end
  endfunction

  function owner_match;
    input [PARTID_W-1:0] owner;
    input [`BLL_USER_PARTID_W-1:0] wanted;
    begin
      owner_match = ({{(`BLL_USER_PARTID_W - PARTID_W) {1'b0}}, owner} == wanted);
    end
  endfunction

  // Ways in scope and ways to act on
  reg [ENTRY_W-1:0] entry;
  reg [`BLL_LINE_W-1:0] way_line;
  reg scoped;
  reg needs;
  integer way;

  always @(*) begin
    for (way = 0; way < WAYS; way = way + 1) begin
      entry = entries[way*ENTRY_W+:ENTRY_W];
      way_line = {entry[TAG_W-1:0], set};
      case (cmd_scope)
        SCOPE_ALL: scoped = 1'b1;
        SCOPE_RANGE: scoped = in_range(way_line, cmd_lo_line, cmd_hi_line);
        SCOPE_PARTID: scoped = owner_match(entry[TAG_W+:PARTID_W], cmd_partid);
        default: scoped = (cmd_way == way[`BLL_WAY_W-1:0]);
      endcase
      way_in_scope[way] = entry[VALID_BIT] && cmd_busy && scoped;

      case (op)
        `BLL_IOP_CLEAN: needs = way_in_scope[way] && entry[DIRTY_BIT];
        `BLL_IOP_INVAL, `BLL_IOP_CLEAN_INVAL: needs = way_in_scope[way];
        `BLL_IOP_RECLAIM: needs = entry[VALID_BIT] && (entry[TAG_W+:PARTID_W] == partid);
        `BLL_IOP_SCRUB: needs = entry[VALID_BIT];
        default: needs = 1'b0;
      endcase
      if (op != `BLL_IOP_RECLAIM && way[`BLL_WAY_W-1:0] < first_way) begin
        needs = 1'b0;
      end
      action_mask[way] = maint && needs;
    end
  end

  // A fill is in scope by its line or its owner, or for a way scope by the
  // victim way, which only T4 knows
  reg line_scoped;

  always @(*) begin
    case (cmd_scope)
      SCOPE_ALL: line_scoped = 1'b1;
      SCOPE_RANGE: line_scoped = in_range(line, cmd_lo_line, cmd_hi_line);
      SCOPE_PARTID: line_scoped = owner_match(partid, cmd_partid);
      default: line_scoped = 1'b0;
    endcase
  end

  assign fill_in_scope  = cmd_busy && line_scoped;
  assign fill_way_scope = cmd_busy && (cmd_scope == SCOPE_WAY);

endmodule
