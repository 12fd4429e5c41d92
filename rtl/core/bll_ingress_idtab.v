`include "bll_defs.vh"

// Active-ID table of one direction. An AXI ID holds a slot while it has
// requests in the unit, and the slot index then names the ID everywhere
// inside the slice. The lookup is a flop CAM over the 32 slots.
module bll_ingress_idtab #(
    parameter integer COUNT_W = 8
) (
    input wire clk,
    input wire rst_n,

    // lookup of the ID at the head of the address skid
    input  wire [`BLL_AXI_ID_W-1:0] lookup_id,
    output wire                     lookup_hit,
    output wire [`BLL_IDSLOT_W-1:0] lookup_slot,
    output wire                     free_any,
    output wire [`BLL_IDSLOT_W-1:0] free_slot,

    // one request enters and one leaves per cycle
    input wire                     alloc_valid,
    input wire [`BLL_IDSLOT_W-1:0] alloc_slot,
    input wire [`BLL_AXI_ID_W-1:0] alloc_id,
    input wire                     release_valid,
    input wire [`BLL_IDSLOT_W-1:0] release_slot,

    output wire [`BLL_NUM_IDSLOT*`BLL_AXI_ID_W-1:0] slot_id
);

  localparam integer NumSlots = `BLL_NUM_IDSLOT;
  localparam integer SlotW = `BLL_IDSLOT_W;
  localparam integer IdW = `BLL_AXI_ID_W;
  localparam [COUNT_W-1:0] CountOne = {{(COUNT_W - 1) {1'b0}}, 1'b1};

  reg     [NumSlots-1:0] valid_reg;
  reg     [NumSlots-1:0] valid_next;
  reg     [     IdW-1:0] id_reg      [0:NumSlots-1];
  reg     [ COUNT_W-1:0] count_reg   [0:NumSlots-1];
  reg     [ COUNT_W-1:0] count_next  [0:NumSlots-1];

  reg     [NumSlots-1:0] match;
  reg     [   SlotW-1:0] match_index;
  reg     [   SlotW-1:0] free_index;
  reg                    free_found;
  integer                slot;
  integer                next_slot;
  integer                flop_slot;

  // ID match and first free slot
  always @(*) begin
    match = {NumSlots{1'b0}};
    match_index = {SlotW{1'b0}};
    free_index = {SlotW{1'b0}};
    free_found = 1'b0;
    for (slot = 0; slot < NumSlots; slot = slot + 1) begin
      match[slot] = valid_reg[slot] && (id_reg[slot] == lookup_id);
      if (match[slot]) begin
        match_index = match_index | slot[SlotW-1:0];
      end
    end
    for (slot = NumSlots - 1; slot >= 0; slot = slot - 1) begin
      if (!valid_reg[slot]) begin
        free_index = slot[SlotW-1:0];
        free_found = 1'b1;
      end
    end
  end

  assign lookup_hit  = |match;
  assign lookup_slot = match_index;
  assign free_any    = free_found;
  assign free_slot   = free_index;

  genvar slot_index;
  generate
    for (slot_index = 0; slot_index < NumSlots; slot_index = slot_index + 1) begin : g_slot_id
      assign slot_id[slot_index*IdW+:IdW] = id_reg[slot_index];
    end
  endgenerate

  // Slot counts
  always @(*) begin
    valid_next = valid_reg;
    for (next_slot = 0; next_slot < NumSlots; next_slot = next_slot + 1) begin
      count_next[next_slot] = count_reg[next_slot];
      if (alloc_valid && (alloc_slot == next_slot[SlotW-1:0])) begin
        if (!valid_reg[next_slot]) begin
          count_next[next_slot] = CountOne;
        end else if (!(release_valid && (release_slot == next_slot[SlotW-1:0]))) begin
          count_next[next_slot] = count_reg[next_slot] + CountOne;
        end
        valid_next[next_slot] = 1'b1;
      end else if (release_valid && (release_slot == next_slot[SlotW-1:0])) begin
        count_next[next_slot] = count_reg[next_slot] - CountOne;
        if (count_reg[next_slot] == CountOne) begin
          valid_next[next_slot] = 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {NumSlots{1'b0}};
    end else begin
      valid_reg <= valid_next;
    end
  end

  always @(posedge clk) begin
    for (flop_slot = 0; flop_slot < NumSlots; flop_slot = flop_slot + 1) begin
      if (!rst_n) begin
        count_reg[flop_slot] <= {COUNT_W{1'b0}};
      end else begin
        count_reg[flop_slot] <= count_next[flop_slot];
      end
      if (alloc_valid && !valid_reg[flop_slot] && (alloc_slot == flop_slot[SlotW-1:0])) begin
        id_reg[flop_slot] <= alloc_id;
      end
    end
  end

endmodule
