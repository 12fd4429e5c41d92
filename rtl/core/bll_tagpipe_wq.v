`include "bll_defs.vh"

// Tag and replacement write queue of one bank. Reads of one set may follow
// each other closely, and each row carries every older decision of its set,
// so a new row of a set replaces the queued one. The queue therefore holds at
// most one row per set and its slots drain in any order. The bank port
// registers its controls, so the row leaves the slot one cycle after write_go
// and the data is read from the slot that was picked.
module bll_tagpipe_wq #(
    parameter integer SET_W      = 11,
    parameter integer TAG_ROW_W  = `BLL_WAYS * `BLL_TAG_CODE_W,
    parameter integer RRPV_ROW_W = `BLL_WAYS * `BLL_RRPV_W
) (
    input wire clk,
    input wire rst_n,

    // new write from the wr stage
    input wire                  push_valid,
    input wire                  push_tag,
    input wire [     SET_W-1:0] push_set,
    input wire [ TAG_ROW_W-1:0] push_tag_row,
    input wire [RRPV_ROW_W-1:0] push_rrpv_row,

    // bank arbitration
    input  wire [`BLL_TAG_WQ_DEPTH-1:0] needed,
    input  wire                         lookup_busy,
    output wire                         force_write,
    output wire                         write_go,
    output wire [            SET_W-3:0] write_row,
    output wire [        TAG_ROW_W-1:0] write_tag_row,
    output wire [       RRPV_ROW_W-1:0] write_rrpv_row,

    // occupancy for the interlock and the credits
    output wire [           `BLL_TAG_WQ_DEPTH-1:0] slot_valid,
    output wire [           `BLL_TAG_WQ_DEPTH-1:0] slot_tag,
    output wire [     `BLL_TAG_WQ_DEPTH*SET_W-1:0] slot_set,
    output wire [`BLL_TAG_WQ_DEPTH*RRPV_ROW_W-1:0] slot_rrpv_row,
    output wire [                        2:0] count
);

  localparam integer DEPTH = `BLL_TAG_WQ_DEPTH;
  localparam integer INDEX_W = 2;
  localparam integer HALF_VALUE = DEPTH / 2;
  localparam [2:0] HALF_FULL = HALF_VALUE[2:0];

  reg [DEPTH-1:0] valid_reg;
  reg [DEPTH-1:0] tag_reg;
  reg [SET_W-1:0] set_reg[0:DEPTH-1];
  reg [TAG_ROW_W-1:0] tag_row_reg[0:DEPTH-1];
  reg [RRPV_ROW_W-1:0] rrpv_row_reg[0:DEPTH-1];

  reg [INDEX_W-1:0] pick;
  reg [INDEX_W-1:0] pick_reg;
  reg [INDEX_W-1:0] free_slot;
  reg [INDEX_W-1:0] push_slot;
  reg push_merge;
  reg [2:0] count_value;
  integer slot;
  integer match;

  // Slot choice
  always @(*) begin
    pick = {INDEX_W{1'b0}};
    free_slot = {INDEX_W{1'b0}};
    count_value = 3'd0;
    for (slot = DEPTH - 1; slot >= 0; slot = slot - 1) begin
      if (valid_reg[slot]) begin
        pick = slot[INDEX_W-1:0];
      end
      if (!valid_reg[slot]) begin
        free_slot = slot[INDEX_W-1:0];
      end
    end
    for (slot = DEPTH - 1; slot >= 0; slot = slot - 1) begin
      if (valid_reg[slot] && needed[slot]) begin
        pick = slot[INDEX_W-1:0];
      end
    end
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      count_value = count_value + {2'd0, valid_reg[slot]};
    end
  end

  // A row of a set already queued replaces it, unless that slot goes to the
  // bank this cycle and so still needs its old row
  always @(*) begin
    push_slot  = free_slot;
    push_merge = 1'b0;
    for (match = 0; match < DEPTH; match = match + 1) begin
      if (valid_reg[match] && (set_reg[match] == push_set) &&
          !(write_go && (pick == match[INDEX_W-1:0]))) begin
        push_slot  = match[INDEX_W-1:0];
        push_merge = 1'b1;
      end
    end
  end

  assign force_write = (count_value >= HALF_FULL) || |(valid_reg & needed);
  assign write_go = |valid_reg && (force_write || !lookup_busy);
  assign write_row = set_reg[pick][SET_W-1:2];
  assign write_tag_row = tag_row_reg[pick_reg];
  assign write_rrpv_row = rrpv_row_reg[pick_reg];
  assign slot_valid = valid_reg;
  assign slot_tag = tag_reg;
  assign count = count_value;

  genvar index;
  generate
    for (index = 0; index < DEPTH; index = index + 1) begin : g_slot_set
      assign slot_set[index*SET_W+:SET_W] = set_reg[index];
      assign slot_rrpv_row[index*RRPV_ROW_W+:RRPV_ROW_W] = rrpv_row_reg[index];
    end
  endgenerate

  // Slot state
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {DEPTH{1'b0}};
    end else begin
      if (write_go) begin
        valid_reg[pick] <= 1'b0;
      end
      if (push_valid) begin
        valid_reg[push_slot] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (push_valid) begin
      tag_reg[push_slot] <= push_tag || (push_merge && tag_reg[push_slot]);
    end
  end

  // A push may refill the picked slot a cycle after write_go, but the bank
  // takes its data at that same edge and so still sees the old row
  always @(posedge clk) begin
    pick_reg <= pick;
    if (push_valid) begin
      set_reg[push_slot] <= push_set;
      tag_row_reg[push_slot] <= push_tag_row;
      rrpv_row_reg[push_slot] <= push_rrpv_row;
    end
  end

endmodule
