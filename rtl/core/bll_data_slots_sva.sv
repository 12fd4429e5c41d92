// Slot state checks for bll_data_slots
module bll_data_slots_sva (
    input wire clk,
    input wire rst_n,
    input wire alloc,
    input wire alloc_free,
    input wire fill_valid,
    input wire fill_slot,
    input wire decide,
    input wire ret_valid,
    input wire ret_done,
    input wire head_reg,
    input wire alloc_reg,
    input wire [1:0] state_head,
    input wire [1:0] state_fill,
    input wire [1:0] state_other
);

  localparam [1:0] SLOT_FREE = 2'd0;
  localparam [1:0] SLOT_FILL = 2'd1;

  // Checks start after time zero. The simulator's random start state can
  // show a clock edge there with rst_n high, before any reset was applied.
  wire checking = rst_n && ($time != 0);

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!checking) alloc |-> alloc_free);

  a_fill_open_slot :
  assert property (@(posedge clk) disable iff (!checking)
      fill_valid || decide |-> state_fill == SLOT_FILL);

  a_done_ready :
  assert property (@(posedge clk) disable iff (!checking) ret_done |-> ret_valid);

  a_decide_oldest :
  assert property (@(posedge clk) disable iff (!checking)
      decide && state_head == SLOT_FILL |-> fill_slot == head_reg);

  // Slots are used in order, so a free head means both are free
  a_in_order :
  assert property (@(posedge clk) disable iff (!checking)
      state_head == SLOT_FREE |-> state_other == SLOT_FREE && alloc_reg == head_reg);

endmodule

bind bll_data_slots bll_data_slots_sva u_bll_data_slots_sva (
    .clk(clk),
    .rst_n(rst_n),
    .alloc(alloc),
    .alloc_free(alloc_free),
    .fill_valid(fill_valid),
    .fill_slot(fill_slot),
    .decide(decide),
    .ret_valid(ret_valid),
    .ret_done(ret_done),
    .head_reg(head_reg),
    .alloc_reg(alloc_reg),
    .state_head(state_reg[head_reg]),
    .state_fill(state_reg[fill_slot]),
    .state_other(state_reg[!head_reg])
);
