`include "bll_defs.vh"

// Write take, blocked-vector and free-pick checks for bll_mshr_wbb
module bll_mshr_wbb_sva #(
    parameter integer NUM_WREC = `BLL_SRV_NUM_WREC,
    parameter integer WREC_W   = $clog2(NUM_WREC)
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       evict_valid,
    input wire                       conv_valid,
    input wire                       link_read,
    input wire [ `BLL_WBB_IDX_W-1:0] mop_wbb,
    input wire                       credit_return,
    input wire [ `BLL_WBB_IDX_W-1:0] conv_wbb,
    input wire [`BLL_WREC_IDX_W-1:0] conv_wrec,
    input wire [   `BLL_NUM_WBB-1:0] wbb_busy,
    input wire [   `BLL_NUM_WBB-1:0] wbb_free_now,
    input wire [  NUM_WREC-1:0] rec_free,
    input wire [   `BLL_WBB_IDX_W:0] wbb_first,
    input wire [   `BLL_WBB_IDX_W:0] wbb_second,
    input wire [          WREC_W:0] rec_first,
    input wire [          WREC_W:0] rec_second,
    input wire [  NUM_WREC-1:0] op_young,
    input wire                       mw_take,
    input wire                       take_any_valid,
    input wire [  NUM_WREC-1:0] send_now,
    input wire [        WREC_W-1:0] take_index,
    input wire [  `BLL_NUM_MSHR-1:0] mshr_blocked,
    input wire [                1:0] rec_state     [0:NUM_WREC-1],
    input wire [  NUM_WREC-1:0] rec_link,
    input wire [`BLL_MSHR_IDX_W-1:0] rec_link_mshr [0:NUM_WREC-1],
    input wire                       mem_b_valid,
    input wire [`BLL_WREC_IDX_W-1:0] mem_b_wrec,
    input wire                       credit_grant,
    input wire [`BLL_WREC_IDX_W-1:0] credit_wrec,
    input wire                       new_record,
    input wire [        WREC_W-1:0] new_rec
);

  wire checking = rst_n && ($time != 0);

  // The registered vector equals the one the records give now
  logic [`BLL_NUM_MSHR-1:0] blocked_now;

  always_comb begin
    blocked_now = '0;
    for (int index = 0; index < NUM_WREC; index++) begin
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

  // The free picks assume that EVICT takes the first free entry and that a
  // returned credit is neither free nor about to be freed.
  a_evict_takes_first :
  assert property (@(posedge clk) disable iff (!checking)
      evict_valid |-> (wbb_first[`BLL_WBB_IDX_W] && (mop_wbb == wbb_first[`BLL_WBB_IDX_W-1:0])));

  a_return_held :
  assert property (@(posedge clk) disable iff (!checking)
      credit_return |-> (32'(conv_wrec) < NUM_WREC) && (rec_state[conv_wrec[WREC_W-1:0]] == 2'd1) && wbb_busy[conv_wbb] && !wbb_free_now[conv_wbb]);

  // Registered picks are the two lowest free entries and records
  logic [ `BLL_WBB_IDX_W:0] wbb_low[0:1];
  logic [WREC_W:0] rec_low[0:1];

  always_comb begin
    wbb_low[0] = '0;
    wbb_low[1] = '0;
    for (int index = `BLL_NUM_WBB - 1; index >= 0; index--) begin
      if (!wbb_busy[index]) begin
        wbb_low[1] = wbb_low[0];
        wbb_low[0] = {1'b1, index[`BLL_WBB_IDX_W-1:0]};
      end
    end
    rec_low[0] = '0;
    rec_low[1] = '0;
    for (int index = NUM_WREC - 1; index >= 0; index--) begin
      if (rec_free[index]) begin
        rec_low[1] = rec_low[0];
        rec_low[0] = {1'b1, index[WREC_W-1:0]};
      end
    end
  end

  // The valid bits come up a cycle after reset
  logic reset_past;

  always_ff @(posedge clk) reset_past <= !rst_n;

  a_picks_current :
  assert property (@(posedge clk) disable iff (!checking || reset_past)
      (wbb_first == wbb_low[0]) && (wbb_second == wbb_low[1])
      && (rec_first == rec_low[0]) && (rec_second == rec_low[1]));

  // The youngest record of the operation's line is found without priority
  a_one_young :
  assert property (@(posedge clk) disable iff (!checking) $onehot0(op_young));

  // Record indices stay below the record count, which need not be a power
  // of two
  a_b_record_exists :
  assert property (@(posedge clk) disable iff (!checking) mem_b_valid |-> 32'(mem_b_wrec) < NUM_WREC);

  a_credit_record_exists :
  assert property (@(posedge clk) disable iff (!checking) credit_grant |-> 32'(credit_wrec) < NUM_WREC);

  a_new_record_exists :
  assert property (@(posedge clk) disable iff (!checking) new_record |-> 32'(new_rec) < NUM_WREC);

  // A read link matches on the operation line alone
  a_link_mop_key :
  assert property (@(posedge clk) disable iff (!checking)
      link_read |-> !evict_valid && !conv_valid);

endmodule

bind bll_mshr_wbb bll_mshr_wbb_sva #(
    .NUM_WREC(NUM_WREC)
) u_bll_mshr_wbb_sva (
    .clk(clk),
    .rst_n(rst_n),
    .evict_valid(evict_valid),
    .conv_valid(conv_valid),
    .link_read(link_read),
    .mop_wbb(mop_wbb),
    .credit_return(credit_return),
    .conv_wbb(conv_wbb),
    .conv_wrec(conv_wrec),
    .wbb_busy(wbb_busy_reg),
    .wbb_free_now(wbb_free_now_vec),
    .rec_free(rec_free_vec),
    .wbb_first({wbb_first_valid_reg, wbb_first_reg}),
    .wbb_second({wbb_second_valid_reg, wbb_second_reg}),
    .rec_first({rec_first_valid_reg, rec_first_reg}),
    .rec_second({rec_second_valid_reg, rec_second_reg}),
    .op_young(op_young_vec),
    .mw_take(mw_take),
    .take_any_valid(take_any[WrecW]),
    .send_now(send_vec),
    .take_index(take_index),
    .mshr_blocked(mshr_blocked),
    .rec_state(rec_state_reg),
    .rec_link(rec_link_reg),
    .rec_link_mshr(rec_link_mshr_reg),
    .mem_b_valid(mem_b_valid),
    .mem_b_wrec(mem_b_wrec),
    .credit_grant(credit_grant),
    .credit_wrec(credit_wrec),
    .new_record(new_record),
    .new_rec(new_rec)
);
