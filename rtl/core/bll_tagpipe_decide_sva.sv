`include "bll_defs.vh"

// Checks for the maintenance answers, stash counts and victims of the T4 decision
module bll_tagpipe_decide_sva #(
    parameter integer PARTID_W = 5
) (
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
    input wire                  mt_rsp_retry,
    input wire [  PARTID_W-1:0] t4_partid,
    input wire                  mop_installed,
    input wire [`BLL_WAY_W-1:0] chosen_way,
    input wire                  victim_valid,
    input wire [  PARTID_W-1:0] victim_owner,
    input wire [ `BLL_WAYS-1:0] t4_over_guarantee_mask,
    input wire [`BLL_RSP_W-1:0] rsp_code,
    input wire                  rsp_write,
    input wire                  mshr_refuse_valid,
    input wire                  mshr_refuse_record,
    input wire                  alloc_ok_now,
    input wire                  wait_ok_now,
    input wire                  t4_cam_wrec_hit
);

  localparam [2:0] SrcFill = 3'd1;
  localparam [2:0] SrcMt = 3'd3;
  localparam [2:0] SrcIg = 3'd4;

  // A read queues only when it may not allocate, may wait and has no write
  // record of its line, and every refusal for want of an MSHR is reported
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      mop_valid && mop_op == `BLL_MOP_ALLOC_WAIT |-> !alloc_ok_now && wait_ok_now && !t4_cam_wrec_hit &&
      rsp_valid && rsp_code == `BLL_RSP_ACCEPT);
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      mshr_refuse_valid == (rsp_valid && !rsp_write && t4_src == SrcIg && rsp_code == `BLL_RSP_NACK_MSHR));
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      mshr_refuse_record |-> mshr_refuse_valid && t4_cam_wrec_hit);

  // A fill never takes another PARTID's line unless that PARTID was over its
  // guarantee in the quota flags T4 used, whatever ceilings are in force
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      t4_valid && t4_src == SrcFill && mop_installed && victim_valid && victim_owner != t4_partid
      |-> t4_over_guarantee_mask[chosen_way]);

  // one answer per maintenance operation, and nothing else answers on it
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      mt_rsp_valid == (t4_valid && t4_src == SrcMt));
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      mt_rsp_valid |-> !(mt_rsp_acted && mt_rsp_retry) && (!mt_rsp_more || mt_rsp_acted));
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) mt_rsp_valid |-> !rsp_valid);

  // a retried operation changes nothing
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      mt_rsp_valid && mt_rsp_retry |-> !mop_valid && !dop_valid);

  // a maintenance writeback is one MSHR and one data eviction together
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      mop_valid && mop_op == `BLL_MOP_EVICT |-> dop_valid && dop_op == `BLL_DOP_EVICT);
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      dop_valid && dop_op == `BLL_DOP_EVICT |-> mop_valid && mop_op == `BLL_MOP_EVICT);

  // a stash count is taken only with a stash allocation
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      stash_inc_valid == (mop_valid && mop_op == `BLL_MOP_ALLOC_LINE && mop_stash));

endmodule

bind bll_tagpipe_decide bll_tagpipe_decide_sva #(
    .PARTID_W(PARTID_W)
) u_decide_sva (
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
    .mt_rsp_retry(mt_rsp_retry),
    .t4_partid(t4_partid),
    .mop_installed(mop_installed),
    .chosen_way(chosen_way),
    .victim_valid(victim_valid),
    .victim_owner(victim_owner),
    .t4_over_guarantee_mask(t4_over_guarantee_mask),
    .rsp_code(rsp_code),
    .rsp_write(rsp_write),
    .mshr_refuse_valid(mshr_refuse_valid),
    .mshr_refuse_record(mshr_refuse_record),
    .alloc_ok_now(mshr_alloc_ok[t4_partid]),
    .wait_ok_now(mshr_wait_ok[t4_partid]),
    .t4_cam_wrec_hit(t4_cam_wrec_hit)
);
