`include "bll_defs.vh"

// Checks for bll_ingress_issue: answers, at-pointer flags, PARTID counts and
// picks
module bll_ingress_issue_sva #(
    parameter integer PARTID_W    = 5,
    parameter integer NUM_PARTIDS = 1 << PARTID_W
) (
    input wire                                             clk,
    input wire                                             rst_n,
    input wire                                             rsp_valid,
    input wire [                           `BLL_RSP_W-1:0] rsp_code,
    input wire [                                      2:0] rsp_state,
    input wire [           `BLL_NUM_ROB+`BLL_NUM_WBUF-1:0] at_ptr,
    input wire [                    2*`BLL_NUM_IDSLOT-1:0] ptr_valid,
    input wire [                                      7:0] ptr_entry    [0:2*`BLL_NUM_IDSLOT-1],
    input wire [       (`BLL_NUM_ROB+`BLL_NUM_WBUF)*6-1:0] entry_class,
    input wire [(`BLL_NUM_ROB+`BLL_NUM_WBUF)*PARTID_W-1:0] partid_flat,
    input wire [                                      7:0] count        [    0:6*NUM_PARTIDS-1],
    input wire                                             picked_valid,
    input wire [                             PARTID_W-1:0] picked_partid,
    input wire [                                      5:0] picked_class,
    input wire                                             pick_fire,
    input wire [           `BLL_NUM_ROB+`BLL_NUM_WBUF-1:0] pick_grant,
    input wire [           `BLL_NUM_ROB+`BLL_NUM_WBUF-1:0] candidates,
    input wire                                             fast_fire,
    input wire                                             pick_valid,
    input wire [                          `BLL_IDSLOT_W:0] pick_key,
    input wire [                          `BLL_IDSLOT_W:0] fast_key
);

  localparam integer NumEntries = `BLL_NUM_ROB + `BLL_NUM_WBUF;
  localparam integer NumKeys = 2 * `BLL_NUM_IDSLOT;
  localparam [2:0] StateFlight = 3'd3;
  localparam [2:0] StateDone = 3'd5;

  wire armed = rst_n && ($time != 0);

  // Every valid pointer has its entry flagged, and no other entry is
  reg pointers_ok;
  integer key;
  always @(*) begin
    pointers_ok = ($countones(at_ptr) == $countones(ptr_valid));
    for (key = 0; key < NumKeys; key = key + 1) begin
      if (ptr_valid[key] && !at_ptr[ptr_entry[key]]) begin
        pointers_ok = 1'b0;
      end
    end
  end

  // The counts equal the entries that wait in each class, with last cycle's
  // pick still in its count
  integer recount[0:6*NUM_PARTIDS-1];
  reg counts_ok;
  integer entry;
  integer class_index;
  integer slot;
  always @(*) begin
    for (slot = 0; slot < 6 * NUM_PARTIDS; slot = slot + 1) begin
      recount[slot] = 0;
    end
    for (entry = 0; entry < NumEntries; entry = entry + 1) begin
      for (class_index = 0; class_index < 6; class_index = class_index + 1) begin
        if (entry_class[entry*6+class_index]) begin
          recount[class_index*NUM_PARTIDS+32'(partid_flat[entry*PARTID_W+:PARTID_W])] =
              recount[class_index*NUM_PARTIDS+32'(partid_flat[entry*PARTID_W+:PARTID_W])] + 1;
        end
      end
    end
    for (class_index = 0; class_index < 6; class_index = class_index + 1) begin
      if (picked_valid && picked_class[class_index]) begin
        recount[class_index*NUM_PARTIDS+32'(picked_partid)] =
            recount[class_index*NUM_PARTIDS+32'(picked_partid)] + 1;
      end
    end
    counts_ok = 1'b1;
    for (slot = 0; slot < 6 * NUM_PARTIDS; slot = slot + 1) begin
      if (32'(count[slot]) != recount[slot]) begin
        counts_ok = 1'b0;
      end
    end
  end

  a_rsp_in_flight :
  assert property (@(posedge clk) disable iff (!armed) rsp_valid |->
      rsp_state == StateFlight || (rsp_code == `BLL_RSP_RETRY && rsp_state == StateDone));

  a_at_ptr_matches_pointers :
  assert property (@(posedge clk) disable iff (!armed) pointers_ok);

  a_counts_match_entries :
  assert property (@(posedge clk) disable iff (!armed) counts_ok);

  a_pick_candidate :
  assert property (@(posedge clk) disable iff (!armed) pick_fire |-> (pick_grant & candidates) != '0);

  // A fresh read never passes an older request of its own slot
  a_fast_not_behind_pick :
  assert property (@(posedge clk) disable iff (!armed) fast_fire && pick_valid |->
      pick_key != fast_key);

endmodule

bind bll_ingress_issue bll_ingress_issue_sva #(
    .PARTID_W   (PARTID_W),
    .NUM_PARTIDS(NUM_PARTIDS)
) u_bll_ingress_issue_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .rsp_valid    (rsp_valid_reg),
    .rsp_code     (rsp_code_reg),
    .rsp_state    (rsp_state),
    .at_ptr       (at_ptr),
    .ptr_valid    (ptr_valid_reg),
    .ptr_entry    (ptr_entry_reg),
    .entry_class  (entry_class),
    .partid_flat  (partid_flat),
    .count        (u_partids.count_reg),
    .picked_valid (pick_first_reg),
    .picked_partid(pick_partid_reg),
    .picked_class (pick_class_reg),
    .pick_fire    (pick_fire),
    .pick_grant   (pick_grant),
    .candidates   (retry_candidate | new_candidate),
    .fast_fire    (fast_fire),
    .pick_valid   (pick_valid_reg),
    .pick_key     (pick_key),
    .fast_key     (rd_alloc_key)
);
