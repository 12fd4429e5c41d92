`include "bll_defs.vh"

// Return slots of one bank. A hit read takes a slot when its first row is
// read, fills it row by row from the check stage and is marked ready or
// dropped when its last row has been checked. Slots are taken and released in
// order, so the oldest one is the only one the unit can stream.
module bll_data_slots #(
    parameter integer DATA_W = 256,
    parameter integer BEATS  = `BLL_LINE_BITS / DATA_W,
    parameter integer BEAT_W = (BEATS > 2) ? 2 : 1
) (
    input wire clk,
    input wire rst_n,

    // slot taken by a starting read
    output wire                     alloc_free,
    output wire                     alloc_slot,
    input  wire                     alloc,
    input  wire [`BLL_HANDLE_W-1:0] alloc_handle,

    // checked rows and the verdict of the last one
    input wire              fill_valid,
    input wire              fill_slot,
    input wire [BEAT_W-1:0] fill_row,
    input wire [DATA_W-1:0] fill_data,
    input wire              decide,
    input wire              decide_drop,
    input wire              decide_err,

    // oldest slot to the unit
    output wire                      ret_valid,
    output wire [ `BLL_HANDLE_W-1:0] ret_handle,
    output wire                      ret_err,
    output wire [`BLL_LINE_BITS-1:0] ret_line,
    input  wire                      ret_done
);

  localparam integer SLOTS = 2;
  localparam [1:0] SLOT_FREE = 2'd0;
  localparam [1:0] SLOT_FILL = 2'd1;
  localparam [1:0] SLOT_READY = 2'd2;
  localparam [1:0] SLOT_DROP = 2'd3;

  reg [1:0] state_reg[0:SLOTS-1];
  reg [`BLL_LINE_BITS-1:0] data_reg[0:SLOTS-1];
  reg [`BLL_HANDLE_W-1:0] handle_reg[0:SLOTS-1];
  reg err_reg[0:SLOTS-1];
  reg alloc_reg;
  reg head_reg;

  // A dropped slot is released without a beat
  wire head_drop = (state_reg[head_reg] == SLOT_DROP);
  wire release_head = ret_done || head_drop;

  assign alloc_free = (state_reg[alloc_reg] == SLOT_FREE);
  assign alloc_slot = alloc_reg;
  assign ret_valid = (state_reg[head_reg] == SLOT_READY);
  assign ret_handle = handle_reg[head_reg];
  assign ret_err = err_reg[head_reg];
  assign ret_line = data_reg[head_reg];

  integer slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_reg <= 1'b0;
      head_reg  <= 1'b0;
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        state_reg[slot] <= SLOT_FREE;
      end
    end else begin
      if (alloc) begin
        alloc_reg <= !alloc_reg;
      end
      if (release_head) begin
        head_reg <= !head_reg;
      end
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (alloc && alloc_reg == slot[0]) begin
          state_reg[slot] <= SLOT_FILL;
        end else if (decide && fill_slot == slot[0]) begin
          state_reg[slot] <= decide_drop ? SLOT_DROP : SLOT_READY;
        end else if (release_head && head_reg == slot[0]) begin
          state_reg[slot] <= SLOT_FREE;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (fill_valid) begin
      data_reg[fill_slot][fill_row*DATA_W+:DATA_W] <= fill_data;
    end
    if (alloc) begin
      handle_reg[alloc_reg] <= alloc_handle;
    end
    if (decide) begin
      err_reg[fill_slot] <= decide_err;
    end
  end

endmodule
