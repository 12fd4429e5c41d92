`include "bll_defs.vh"

// Checkers for the utility monitors
module bll_umon_sva (
    input wire clk,
    input wire rst_n,
    input wire init_done,
    input wire [`BLL_NUM_CNT-1:0] ev_valid,
    input wire [2:0] queue_count,
    input wire push,
    input wire queue_full,
    input wire u1_valid,
    input wire [15:0] u1_hits,
    input wire [15:0] u1_valids,
    input wire u2_valid,
    input wire walking
);

  wire [3:0] demand_events = {
    ev_valid[`BLL_CNT_READ_HIT],
    ev_valid[`BLL_CNT_READ_MISS],
    ev_valid[`BLL_CNT_WRITE_HIT],
    ev_valid[`BLL_CNT_WRITE_MISS]
  };
  wire unused_events = &{1'b0, ev_valid};

  // one demand access is decided a cycle
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) $onehot0(demand_events));

  // queue bounds
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) queue_count <= 3'd4);
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) queue_full |-> !push);

  // a row holds each partial tag once, and its valid entries start at position 0
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      u1_valid |-> $onehot0(u1_hits));
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      u1_valid |-> ((u1_valids & (u1_valids + 16'd1)) == 16'd0));

  // no update meets the init walk, and the walk runs once
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) u2_valid |-> !walking);
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) init_done |=> init_done);

endmodule

bind bll_umon bll_umon_sva u_umon_sva (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .ev_valid(ev_valid),
    .queue_count(queue_count_reg),
    .push(push),
    .queue_full(queue_full),
    .u1_valid(u1_valid_reg),
    .u1_hits(u1_hits),
    .u1_valids(u1_valids),
    .u2_valid(u2_valid_reg),
    .walking(walking)
);
