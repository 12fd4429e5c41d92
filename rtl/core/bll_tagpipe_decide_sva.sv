`include "bll_defs.vh"

// Checks for the maintenance answers and stash counts of the T4 decision
module bll_tagpipe_decide_sva (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  t4_valid,
    input wire [           2:0] t4_src,
    input wire                  rsp_valid,
    input wire                  mop_valid,
    input wire [`BLL_MOP_W-1:0] mop_op,
    input wire                  mop_stash,
    input wire                  dop_valid,
    input wire [`BLL_DOP_W-1:0] dop_op,
    input wire                  stash_inc_valid,
    input wire                  mt_rsp_valid,
    input wire                  mt_rsp_acted,
    input wire                  mt_rsp_more,
    input wire                  mt_rsp_retry
);

  localparam [2:0] SrcMt = 3'd3;

  // one answer per maintenance operation, and nothing else answers on it
  assert property (@(posedge clk) disable iff (!rst_n)
      mt_rsp_valid == (t4_valid && t4_src == SrcMt));
  assert property (@(posedge clk) disable iff (!rst_n)
      mt_rsp_valid |-> !(mt_rsp_acted && mt_rsp_retry) && (!mt_rsp_more || mt_rsp_acted));
  assert property (@(posedge clk) disable iff (!rst_n) mt_rsp_valid |-> !rsp_valid);

  // a retried operation changes nothing
  assert property (@(posedge clk) disable iff (!rst_n)
      mt_rsp_valid && mt_rsp_retry |-> !mop_valid && !dop_valid);

  // a maintenance writeback is one MSHR and one data eviction together
  assert property (@(posedge clk) disable iff (!rst_n)
      mop_valid && mop_op == `BLL_MOP_EVICT |-> dop_valid && dop_op == `BLL_DOP_EVICT);
  assert property (@(posedge clk) disable iff (!rst_n)
      dop_valid && dop_op == `BLL_DOP_EVICT |-> mop_valid && mop_op == `BLL_MOP_EVICT);

  // a stash count is taken only with a stash allocation
  assert property (@(posedge clk) disable iff (!rst_n)
      stash_inc_valid == (mop_valid && mop_op == `BLL_MOP_ALLOC_LINE && mop_stash));

endmodule

bind bll_tagpipe_decide bll_tagpipe_decide_sva u_decide_sva (
    .clk(clk),
    .rst_n(rst_n),
    .t4_valid(t4_valid),
    .t4_src(t4_src),
    .rsp_valid(rsp_valid),
    .mop_valid(mop_valid),
    .mop_op(mop_op),
    .mop_stash(mop_stash),
    .dop_valid(dop_valid),
    .dop_op(dop_op),
    .stash_inc_valid(stash_inc_valid),
    .mt_rsp_valid(mt_rsp_valid),
    .mt_rsp_acted(mt_rsp_acted),
    .mt_rsp_more(mt_rsp_more),
    .mt_rsp_retry(mt_rsp_retry)
);
