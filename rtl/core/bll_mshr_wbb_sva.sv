`include "bll_defs.vh"

// Write take and blocked-vector checks for bll_mshr_wbb
module bll_mshr_wbb_sva (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       mw_take,
    input wire                       take_any_valid,
    input wire [  `BLL_NUM_WREC-1:0] send_now,
    input wire [`BLL_WREC_IDX_W-1:0] take_index,
    input wire [  `BLL_NUM_MSHR-1:0] mshr_blocked,
    input wire [                1:0] rec_state     [0:`BLL_NUM_WREC-1],
    input wire [  `BLL_NUM_WREC-1:0] rec_link,
    input wire [`BLL_MSHR_IDX_W-1:0] rec_link_mshr [0:`BLL_NUM_WREC-1]
);

  wire checking = rst_n && ($time != 0);

  // The registered vector equals the one the records give now
  logic [`BLL_NUM_MSHR-1:0] blocked_now;

  always_comb begin
    blocked_now = '0;
    for (int index = 0; index < `BLL_NUM_WREC; index++) begin
      if (rec_state[index][1] && rec_link[index]) begin
        blocked_now[rec_link_mshr[index]] = 1'b1;
      end
    end
  end

  a_blocked_current :
  assert property (@(posedge clk) disable iff (!checking) mshr_blocked == blocked_now);

  // A take a cycle after the grant always finds a record of its PARTID
  a_take_finds_record :
  assert property (@(posedge clk) disable iff (!checking) mw_take |-> take_any_valid);

  // The record chosen in the grant cycle can still be sent
  a_take_still_sendable :
  assert property (@(posedge clk) disable iff (!checking) mw_take |-> send_now[take_index]);

endmodule

bind bll_mshr_wbb bll_mshr_wbb_sva u_bll_mshr_wbb_sva (
    .clk(clk),
    .rst_n(rst_n),
    .mw_take(mw_take),
    .take_any_valid(take_any[`BLL_WREC_IDX_W]),
    .send_now(send_vec),
    .take_index(take_index),
    .mshr_blocked(mshr_blocked),
    .rec_state(rec_state_reg),
    .rec_link(rec_link_reg),
    .rec_link_mshr(rec_link_mshr_reg)
);
