`include "bll_defs.vh"

// Sets locked by partial writes to clean lines until the data unit has checked
// the old words. A checked entry becomes the tagpipe's highest-priority source,
// which sets the dirty bit or invalidates the way, and leaves the table when
// that pass is granted at T0.
module bll_tagpipe_locks #(
    parameter integer SET_W    = 11,
    parameter integer PARTID_W = 5,
    parameter integer LOCKS    = 8
) (
    input wire clk,
    input wire rst_n,

    // new lock from T4
    input wire                     alloc_valid,
    input wire [   `BLL_WAY_W-1:0] alloc_way,
    input wire [  `BLL_LINE_W-1:0] alloc_line,
    input wire [     PARTID_W-1:0] alloc_partid,
    input wire [`BLL_HANDLE_W-1:0] alloc_handle,
    input wire [`BLL_IDSLOT_W-1:0] alloc_slot,
    input wire [   `BLL_SEQ_W-1:0] alloc_seq,

    // check result from the data unit
    input wire             rmw_valid,
    input wire [SET_W-1:0] rmw_set,
    input wire             rmw_bad,

    // checked entry offered to T0
    output wire                     ready_valid,
    output wire [  `BLL_LINE_W-1:0] ready_line,
    output wire [   `BLL_WAY_W-1:0] ready_way,
    output wire [     PARTID_W-1:0] ready_partid,
    output wire [`BLL_HANDLE_W-1:0] ready_handle,
    output wire [`BLL_IDSLOT_W-1:0] ready_slot,
    output wire [   `BLL_SEQ_W-1:0] ready_seq,
    output wire                     ready_bad,
    input  wire                     take,

    // every held lock, for the interlock
    output wire [      LOCKS-1:0] lock_valid,
    output wire [LOCKS*SET_W-1:0] lock_set,
    output wire [            3:0] count
);

  localparam integer INDEX_W = $clog2(LOCKS);

  reg [LOCKS-1:0] valid_reg;
  reg [LOCKS-1:0] done_reg;
  reg [LOCKS-1:0] bad_reg;
  reg [`BLL_LINE_W-1:0] line_reg[0:LOCKS-1];
  reg [`BLL_WAY_W-1:0] way_reg[0:LOCKS-1];
  reg [PARTID_W-1:0] partid_reg[0:LOCKS-1];
  reg [`BLL_HANDLE_W-1:0] handle_reg[0:LOCKS-1];
  reg [`BLL_IDSLOT_W-1:0] slot_reg[0:LOCKS-1];
  reg [`BLL_SEQ_W-1:0] seq_reg[0:LOCKS-1];

  reg [INDEX_W-1:0] ready_index;
  reg [INDEX_W-1:0] free_index;
  reg [LOCKS-1:0] result_match;
  reg [3:0] count_value;
  integer entry;

  // Entry choice
  always @(*) begin
    ready_index = {INDEX_W{1'b0}};
    free_index  = {INDEX_W{1'b0}};
    count_value = 4'd0;
    for (entry = LOCKS - 1; entry >= 0; entry = entry - 1) begin
      if (valid_reg[entry] && done_reg[entry]) begin
        ready_index = entry[INDEX_W-1:0];
      end
      if (!valid_reg[entry]) begin
        free_index = entry[INDEX_W-1:0];
      end
    end
    for (entry = 0; entry < LOCKS; entry = entry + 1) begin
      count_value = count_value + {3'd0, valid_reg[entry]};
      result_match[entry] = valid_reg[entry] && !done_reg[entry] &&
          (line_reg[entry][SET_W-1:0] == rmw_set);
    end
  end

  assign ready_valid = |(valid_reg & done_reg);
  assign ready_line = line_reg[ready_index];
  assign ready_way = way_reg[ready_index];
  assign ready_partid = partid_reg[ready_index];
  assign ready_handle = handle_reg[ready_index];
  assign ready_slot = slot_reg[ready_index];
  assign ready_seq = seq_reg[ready_index];
  assign ready_bad = bad_reg[ready_index];
  assign lock_valid = valid_reg;
  assign count = count_value;

  genvar index;
  generate
    for (index = 0; index < LOCKS; index = index + 1) begin : g_lock_set
      assign lock_set[index*SET_W+:SET_W] = line_reg[index][SET_W-1:0];
    end
  endgenerate

  // Entry state
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {LOCKS{1'b0}};
      done_reg  <= {LOCKS{1'b0}};
      bad_reg   <= {LOCKS{1'b0}};
    end else begin
      if (rmw_valid) begin
        done_reg <= done_reg | result_match;
        bad_reg  <= (bad_reg & ~result_match) | (result_match & {LOCKS{rmw_bad}});
      end
      if (take) begin
        valid_reg[ready_index] <= 1'b0;
      end
      if (alloc_valid) begin
        valid_reg[free_index] <= 1'b1;
        done_reg[free_index]  <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (alloc_valid) begin
      line_reg[free_index] <= alloc_line;
      way_reg[free_index] <= alloc_way;
      partid_reg[free_index] <= alloc_partid;
      handle_reg[free_index] <= alloc_handle;
      slot_reg[free_index] <= alloc_slot;
      seq_reg[free_index] <= alloc_seq;
    end
  end

endmodule
