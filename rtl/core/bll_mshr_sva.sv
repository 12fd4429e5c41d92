`include "bll_defs.vh"

// Checker for bll_mshr, bound with the internal state it needs
module bll_mshr_sva #(
    parameter integer DATA_W      = 256,
    parameter integer PARTID_W    = 5,
    parameter integer NUM_WREC    = `BLL_SRV_NUM_WREC,
    parameter integer NUM_PARTIDS = 1 << PARTID_W,
    parameter integer BEATS       = `BLL_LINE_BITS / DATA_W,
    parameter integer BEAT_W      = (BEATS > 2) ? 2 : 1
) (
    input wire clk,
    input wire rst_n,

    input wire [NUM_PARTIDS*7-1:0] cfg_mshr_cap,
    input wire [NUM_PARTIDS*7-1:0] cfg_mshr_reserve,
    input wire                     cfg_apply,

    input wire                      mop_valid,
    input wire [    `BLL_MOP_W-1:0] mop_op,
    input wire [   `BLL_LINE_W-1:0] mop_line,
    input wire [      PARTID_W-1:0] mop_partid,
    input wire [ `BLL_LB_IDX_W-1:0] mop_lb,
    input wire [         BEATS-1:0] mop_rows,
    input wire                      mop_installed,
    input wire [`BLL_WBB_IDX_W-1:0] mop_wbb,
    input wire [   NUM_PARTIDS-1:0] mshr_alloc_ok,
    input wire                      mshr_fq_ok,
    input wire                      mshr_wbb_ok,
    input wire [`BLL_WBB_IDX_W-1:0] mshr_wbb_free,

    input wire                      fq_req_valid,
    input wire                      fq_req_ready,
    input wire [ `BLL_LB_IDX_W-1:0] fq_req_lb,
    input wire [   `BLL_LINE_W-1:0] fq_req_line,
    input wire [`BLL_WBB_IDX_W-1:0] fq_req_wbb,
    input wire                      fq_req_dirty,
    input wire                      fq_req_full,
    input wire                      fq_req_err,

    input wire                     fq_rd_valid,
    input wire                     fq_rd_ready,
    input wire [`BLL_HANDLE_W-1:0] fq_rd_handle,
    input wire [       BEAT_W-1:0] fq_rd_beat,
    input wire [       DATA_W-1:0] fq_rd_data,

    input wire [    NUM_PARTIDS-1:0] mr_pending,
    input wire                       mr_take,
    input wire [       PARTID_W-1:0] mr_take_partid,
    input wire [`BLL_MSHR_IDX_W-1:0] mr_mshr,
    input wire [    `BLL_LINE_W-1:0] mr_line,
    input wire [    NUM_PARTIDS-1:0] mw_pending,
    input wire                       mw_take,
    input wire [       PARTID_W-1:0] mw_take_partid,
    input wire                       mem_r_valid,
    input wire [`BLL_MSHR_IDX_W-1:0] mem_r_mshr,
    input wire                       wbb_release_valid,
    input wire [ `BLL_WBB_IDX_W-1:0] wbb_release_idx,
    input wire                       mem_b_valid,
    input wire [`BLL_WREC_IDX_W-1:0] mem_b_wrec,

    // internal state
    input wire [                          2:0] mshr_state         [0:`BLL_NUM_MSHR-1],
    input wire [              `BLL_LINE_W-1:0] mshr_line          [0:`BLL_NUM_MSHR-1],
    input wire [              `BLL_NUM_FQ-1:0] fq_busy,
    input wire [              `BLL_NUM_FQ-1:0] fq_closed,
    input wire [              `BLL_NUM_FQ-1:0] fq_retire,
    input wire [              `BLL_NUM_FQ-1:0] fq_fill_done_hit,
    input wire [              `BLL_LINE_W-1:0] fq_line            [  0:`BLL_NUM_FQ-1],
    input wire [`BLL_NUM_FQ*`BLL_LB_IDX_W-1:0] fq_lb_flat,
    input wire [              `BLL_NUM_LB-1:0] lb_busy,
    input wire [              `BLL_NUM_LB-1:0] lb_tgt_full,
    input wire [            `BLL_LB_IDX_W-1:0] alloc_lb,
    input wire                                 fd_err,
    input wire                                 fd_full,
    input wire [                 PARTID_W-1:0] conv_partid,
    input wire [            NUM_PARTIDS*7-1:0] used,
    input wire [                         11:0] unused_total,
    input wire                                 scanning,
    input wire [            NUM_PARTIDS*7-1:0] prior_cap,
    input wire [                          1:0] rec_state          [0:NUM_WREC-1],
    input wire [              `BLL_LINE_W-1:0] rec_line           [0:NUM_WREC-1],
    input wire [             `BLL_NUM_WBB-1:0] wbb_busy,
    input wire [             `BLL_NUM_WBB-1:0] wbb_released,
    input wire [             `BLL_NUM_WBB-1:0] pinned,
    input wire                                 credit_grant,
    input wire [           `BLL_WBB_IDX_W-1:0] credit_wbb,
    input wire                                 new_record_from_mop,
    input wire [           `BLL_WBB_IDX_W-1:0] new_wbb,
    input wire [          `BLL_MSHR_IDX_W-1:0] alloc_mshr,
    input wire                                 service_valid,
    input wire [                    BEATS-1:0] service_rows,
    input wire [                NUM_PARTIDS-1:0] alloc_ok_raw,
    input wire [                NUM_PARTIDS-1:0] mshr_wait_ok,
    input wire [               `BLL_NUM_WAIT-1:0] wait_valid,
    input wire [              `BLL_LINE_W-1:0] wait_line          [0:`BLL_NUM_WAIT-1],
    input wire                                 take_hold,
    input wire                                 take_valid,
    input wire [                 PARTID_W-1:0] take_partid,
    input wire [              `BLL_LINE_W-1:0] take_line,
    input wire                                 handover_valid,
    input wire [              `BLL_LINE_W-1:0] handover_line,
    input wire [            `BLL_LB_IDX_W-1:0] handover_lb,
    input wire                                 free_valid,
    input wire                                 move_valid,
    input wire                                 move_room,
    input wire [          `BLL_MSHR_IDX_W-1:0] move_mshr,
    input wire                                 stage_go,
    input wire                                 stage_done,
    input wire                                 stage_valid,
    input wire [          `BLL_MSHR_IDX_W-1:0] stage_mshr,
    input wire [               `BLL_NUM_WAIT-1:0] stage_hit,
    input wire [               `BLL_NUM_WAIT-1:0] claim,
    input wire [               `BLL_NUM_WAIT-1:0] take_sel,
    input wire [               `BLL_NUM_WAIT-1:0] handover_hit,
    input wire [               `BLL_NUM_WAIT-1:0] wait_t4_hit,
    input wire [               `BLL_NUM_WAIT-1:0] wait_locked,
    input wire [               `BLL_NUM_WAIT-1:0] wait_record_hold,
    input wire [          `BLL_WREC_IDX_W-1:0] wait_record        [0:`BLL_NUM_WAIT-1],
    input wire [              `BLL_NUM_MSHR-1:0] mshr_record_hold,
    input wire [          `BLL_WREC_IDX_W-1:0] mshr_record        [0:`BLL_NUM_MSHR-1],
    input wire [                   `BLL_NUM_FQ-1:0] fq_reserved,
    input wire [             `BLL_FQ_IDX_W-1:0] fq_reserved_idx
);

  localparam integer NumMshr = `BLL_NUM_MSHR;
  localparam integer NumFq = `BLL_NUM_FQ;
  localparam integer NumWrec = NUM_WREC;
  localparam integer WrecW = $clog2(NUM_WREC);
  localparam [2:0] MshrFree = 3'd0;
  localparam [2:0] MshrIssued = 3'd2;
  localparam [1:0] RecFree = 2'd0;
  localparam [1:0] RecSent = 2'd3;

  wire [WrecW-1:0] b_rec = mem_b_wrec[WrecW-1:0];

  wire alloc_read = mop_valid && (mop_op == `BLL_MOP_ALLOC_READ);
  wire alloc_line = mop_valid && (mop_op == `BLL_MOP_ALLOC_LINE);
  wire add_read = mop_valid && (mop_op == `BLL_MOP_ADD_READ);
  wire fill_done = mop_valid && (mop_op == `BLL_MOP_FILL_DONE);
  wire evict = mop_valid && (mop_op == `BLL_MOP_EVICT);
  wire write_thru = mop_valid && (mop_op == `BLL_MOP_WRITE_THRU);
  wire alloc_wait = mop_valid && (mop_op == `BLL_MOP_ALLOC_WAIT);

  // Line and entry summaries
  reg [NumMshr-1:0] mshr_has_line;
  reg [NumFq-1:0] fq_has_line;
  reg [NumWrec-1:0] rec_has_mr_line;
  reg [NumWrec-1:0] rec_has_mop_line;
  reg [NumMshr-1:0] mshr_busy;
  reg [11:0] unused_sum;
  reg [`BLL_LB_IDX_W-1:0] fq_lb[0:NumFq-1];
  integer index;

  always @(*) begin
    for (index = 0; index < NumMshr; index = index + 1) begin
      mshr_busy[index] = (mshr_state[index] != MshrFree);
      mshr_has_line[index] = mshr_busy[index] && (mshr_line[index] == mop_line);
    end
    for (index = 0; index < NumFq; index = index + 1) begin
      fq_lb[index] = fq_lb_flat[index*`BLL_LB_IDX_W+:`BLL_LB_IDX_W];
      fq_has_line[index] = fq_busy[index] && (fq_line[index] == mop_line);
    end
    for (index = 0; index < NumWrec; index = index + 1) begin
      rec_has_mr_line[index] = rec_state[index][1] && (rec_line[index] == mr_line);
      rec_has_mop_line[index] = rec_state[index][1] && (rec_line[index] == mop_line);
    end
    unused_sum = 12'd0;
    for (index = 0; index < NUM_PARTIDS; index = index + 1) begin
      if (cfg_mshr_reserve[index*7+:7] > used[index*7+:7]) begin
        unused_sum = unused_sum + {5'd0, cfg_mshr_reserve[index*7+:7] - used[index*7+:7]};
      end
    end
  end

  wire [6:0] used_of_mop = used[mop_partid*7+:7];
  // caps of the previous configuration stay in force while the total is rebuilt
  wire [6:0] cap_of_mop = (scanning || cfg_apply) ? prior_cap[mop_partid*7+:7] :
      cfg_mshr_cap[mop_partid*7+:7];

  // One MSHR or fill-queue entry per line, closed entries included
  a_one_entry_per_line :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (alloc_read || alloc_line) |-> (mshr_has_line == '0) && (fq_has_line == '0));

  // Exactly one retirement per fill: FILL_DONE finds one entry, and only a
  // busy entry retires
  a_fill_done_one_entry :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) fill_done |-> $onehot(
      fq_fill_done_hit
  ));
  a_retire_busy :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) (fq_retire & ~(fq_busy & fq_closed)) == '0);

  // Target rows. Every target reads at least one row, and no target joins
  // an entry whose service may have begun.
  reg [NumFq-1:0] fq_closed_lb;

  always @(*) begin
    for (index = 0; index < NumFq; index = index + 1) begin
      fq_closed_lb[index] = fq_busy[index] && fq_closed[index] && (fq_lb[index] == mop_lb);
    end
  end

  a_target_has_rows :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (alloc_read || add_read) |-> (mop_rows != '0));
  a_add_read_open :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      add_read |-> (fq_closed_lb == '0));
  a_service_rows :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      service_valid |-> (service_rows != '0));

  // A busy fill-queue entry leaves only by retiring, and a line buffer
  // retires once, after the FILL_DONE of its fill
  reg [NumFq-1:0] fq_kept_reg;
  reg [`BLL_NUM_LB-1:0] lb_closed_reg;
  reg [`BLL_NUM_LB-1:0] retire_lbs;

  always @(*) begin
    retire_lbs = '0;
    for (index = 0; index < NumFq; index = index + 1) begin
      if (fq_retire[index]) begin
        retire_lbs[fq_lb[index]] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fq_kept_reg   <= '0;
      lb_closed_reg <= '0;
    end else begin
      fq_kept_reg <= fq_busy & ~fq_retire;
      lb_closed_reg <= (lb_closed_reg & ~retire_lbs) | (fill_done ? ({{(`BLL_NUM_LB - 1) {1'b0}}, 1'b1} << mop_lb) : '0);
    end
  end

  a_fq_entry_kept :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) (fq_kept_reg & ~fq_busy) == '0);
  a_retire_after_fill_done :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) (retire_lbs & ~lb_closed_reg) == '0);

  // Progress for reservations. Once the rebuild after an apply is over and
  // every MSHR allocated up to its end has freed, a PARTID below its
  // reservation may allocate, so it waits at most one MSHR lifetime.
  localparam integer SettleValue = NUM_PARTIDS + 2;
  localparam [5:0] SettleCycles = SettleValue[5:0];
  reg [5:0] since_apply_reg;
  reg [NumMshr-1:0] mshr_old_reg;
  reg [NumMshr-1:0] mshr_old_base;
  wire apply_window = cfg_apply || (since_apply_reg < SettleCycles);
  wire [NumMshr-1:0] alloc_bit = alloc_read ? ({{(NumMshr - 1) {1'b0}}, 1'b1} << alloc_mshr) : '0;

  always @(*) begin
    mshr_old_base = cfg_apply ? mshr_busy : mshr_old_reg;
    if (apply_window) begin
      mshr_old_base = mshr_old_base | alloc_bit;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      since_apply_reg <= 6'h3f;
      mshr_old_reg <= '0;
    end else begin
      if (cfg_apply) begin
        since_apply_reg <= 6'd0;
      end else if (since_apply_reg != 6'h3f) begin
        since_apply_reg <= since_apply_reg + 6'd1;
      end
      mshr_old_reg <= mshr_old_base & (mshr_busy | alloc_bit);
    end
  end

  wire reserve_settled = !apply_window && (mshr_old_reg == '0);

  genvar partid_index;
  generate
    for (
        partid_index = 0; partid_index < NUM_PARTIDS; partid_index = partid_index + 1
    ) begin : g_progress
      a_reserved_progress :
      assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
          (reserve_settled && (used[partid_index*7+:7] < cfg_mshr_reserve[partid_index*7+:7]))
          |-> alloc_ok_raw[partid_index]);
    end
  endgenerate

  // Counts within caps
  a_alloc_under_cap :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) alloc_read |-> (used_of_mop < cap_of_mop));

  wire [6:0] used_of_take = used[take_partid*7+:7];
  wire [6:0] cap_of_take = (scanning || cfg_apply) ? prior_cap[take_partid*7+:7] :
      cfg_mshr_cap[take_partid*7+:7];
  a_take_under_cap :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) take_valid |-> (used_of_take < cap_of_take));

  // Waiting misses. A take never meets a T4 allocation, a hand-over reloads
  // the MSHR that leaves, and every line has one MSHR, fill-queue entry or
  // waiting miss at most.
  reg [`BLL_NUM_WAIT-1:0] wait_has_line;
  reg [NumMshr-1:0] mshr_has_take;
  reg [NumMshr-1:0] mshr_has_handover;
  reg [NumFq-1:0] fq_has_take;
  reg [NumFq-1:0] fq_has_handover;

  always @(*) begin
    for (index = 0; index < `BLL_NUM_WAIT; index = index + 1) begin
      wait_has_line[index] = wait_valid[index] && (wait_line[index] == mop_line);
    end
    for (index = 0; index < NumMshr; index = index + 1) begin
      mshr_has_take[index] = mshr_busy[index] && (mshr_line[index] == take_line);
      mshr_has_handover[index] = mshr_busy[index] && (mshr_line[index] == handover_line);
    end
    for (index = 0; index < NumFq; index = index + 1) begin
      fq_has_take[index] = fq_busy[index] && (fq_line[index] == take_line);
      fq_has_handover[index] = fq_busy[index] && (fq_line[index] == handover_line);
    end
  end

  a_take_alone :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      take_hold |-> !alloc_read && !alloc_line && (mshr_alloc_ok == '0) && !mshr_fq_ok);
  a_take_allowed :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      take_valid |-> take_hold && alloc_ok_raw[take_partid] && !mshr_busy[alloc_mshr] && !lb_busy[alloc_lb]);
  a_take_line_alone :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      take_valid |-> (mshr_has_take == '0) && (fq_has_take == '0));
  a_handover_on_free :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      handover_valid |-> free_valid && move_valid && !lb_busy[handover_lb] &&
      (mshr_has_handover == '0) && (fq_has_handover == '0));

  // No read is taken from the MSHR that leaves in the same cycle
  a_no_take_on_move :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (mr_take && mr_pending[mr_take_partid] && move_valid) |-> (mr_mshr != move_mshr));

  // Staged hand-overs. One entry is claimed while a stage is held, and no take
  // or other hand-over picks it. The fill-queue entry reserved at the stage
  // is free when the MSHR moves in, and the MSHR comes back issued.
  a_stage_one_entry :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      stage_go |-> $onehot(stage_hit) && ((stage_hit & (claim | take_sel | handover_hit)) == '0) &&
      ((stage_hit & wait_valid) == stage_hit));
  a_stage_claim :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      stage_valid |-> $onehot(claim) && ((claim & wait_valid) == claim) && ((claim & take_sel) == '0) &&
      $onehot(fq_reserved) && fq_reserved[fq_reserved_idx] && !fq_busy[fq_reserved_idx]);
  a_stage_plain_apart :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (handover_valid && !stage_done) |-> ((handover_hit & claim) == '0));
  a_stage_idle :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      !stage_valid |-> (claim == '0) && (fq_reserved == '0));
  a_stage_move :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      stage_done |-> move_valid && (move_mshr == stage_mshr) && handover_valid && (handover_hit == claim) &&
      (mshr_state[stage_mshr] == MshrIssued));
  a_stage_issued :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      stage_done |=> (mshr_state[$past(stage_mshr)] == MshrIssued) &&
      (mshr_line[$past(stage_mshr)] == $past(handover_line)));
  a_handover_lb_apart :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (handover_valid && (alloc_read || alloc_line || take_valid)) |-> (handover_lb != alloc_lb));
  a_wait_allowed :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      alloc_wait |-> mshr_wait_ok[mop_partid] && !mshr_alloc_ok[mop_partid] && (wait_valid != '1));
  a_wait_line_alone :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      alloc_wait |-> (wait_has_line == '0));

  // A waiting miss found at T2 is the one of the T4 line, and an allocation
  // of the line takes it along
  a_wait_line_carried :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (alloc_read || alloc_line || alloc_wait || write_thru) |-> (wait_has_line == wait_t4_hit));
  a_wait_line_adopted :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      ((alloc_read || alloc_line) && (wait_t4_hit != '0)) |=> ((wait_valid & $past(wait_t4_hit)) == '0));

  // A locked entry gets no MSHR, a marked one is never staged, and a mark
  // outlasts no record
  a_wait_locked_apart :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      ((take_sel | (stage_done ? '0 : handover_hit) | (stage_go ? stage_hit : '0)) & wait_locked) == '0);
  a_wait_marked_unstaged :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      stage_go |-> ((stage_hit & wait_record_hold) == '0));
  reg hold_without_record;

  always @(*) begin
    hold_without_record = 1'b0;
    for (index = 0; index < `BLL_NUM_WAIT; index = index + 1) begin
      if (wait_valid[index] && wait_record_hold[index] && !rec_state[wait_record[index][WrecW-1:0]][1]) begin
        hold_without_record = 1'b1;
      end
    end
  end

  a_wait_hold_record :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) !hold_without_record);

  reg mshr_hold_without_record;

  always @(*) begin
    mshr_hold_without_record = 1'b0;
    for (index = 0; index < NumMshr; index = index + 1) begin
      if (mshr_busy[index] && mshr_record_hold[index] && !rec_state[mshr_record[index][WrecW-1:0]][1]) begin
        mshr_hold_without_record = 1'b1;
      end
    end
  end

  a_mshr_hold_record :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) !mshr_hold_without_record);
  a_wait_line_free :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      alloc_wait |-> (mshr_has_line == '0) && (fq_has_line == '0) && (rec_has_mop_line == '0));
  a_unused_total :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (!scanning && !cfg_apply) |-> (unused_total == unused_sum));

  // Operations only when the levels allowed them
  a_alloc_ok :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) alloc_read |-> mshr_alloc_ok[mop_partid]);
  a_fq_ok :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) alloc_line |-> mshr_fq_ok);

  // A whole-line write leaves an entry for a move, so a move or a stage
  // needs only its own entry
  a_fq_ok_room :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      mshr_fq_ok |-> ($countones(~fq_busy & ~fq_reserved) >= 2));
  a_move_room :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      ((~fq_busy & ~fq_reserved) != '0) |-> move_room);
  a_wbb_ok :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) (write_thru || evict) |-> mshr_wbb_ok);
  a_evict_entry :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) evict |-> (mop_wbb == mshr_wbb_free));
  a_add_read_room :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) add_read |-> !lb_tgt_full[mop_lb] && lb_busy[mop_lb]);
  a_fill_done_good :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) (fill_done && mop_installed) |-> !(fd_err && !fd_full));

  // A fill that installs nothing writes its line or its merged bytes under
  // the PARTID that missed, whoever merged the bytes
  a_fill_write_partid :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (fill_done && !mop_installed) |-> (conv_partid == mop_partid));

  a_alloc_mshr_free :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) alloc_read |-> !mshr_busy[alloc_mshr]);
  a_new_lb_free :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) (alloc_read || alloc_line) |-> !lb_busy[alloc_lb]);

  // No memory read while a write record of the line is valid
  a_read_after_records :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) mr_take |-> (rec_has_mr_line == '0));

  // Egress and memory handshakes
  a_mr_take_pending :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) mr_take |-> mr_pending[mr_take_partid]);
  a_mw_take_pending :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) mw_take |-> mw_pending[mw_take_partid]);
  a_r_for_issued :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) mem_r_valid |-> (mshr_state[mem_r_mshr] == MshrIssued));
  a_mr_issue_free :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) mr_take |-> mshr_busy[mr_mshr]);
  a_b_for_sent :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) mem_b_valid |-> (rec_state[b_rec] == RecSent));
  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      wbb_release_valid |-> wbb_busy[wbb_release_idx] && !wbb_released[wbb_release_idx]);

  // Pinned or busy entries are never handed out again
  a_credit_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      credit_grant |-> !wbb_busy[credit_wbb] && !pinned[credit_wbb]);
  a_op_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      new_record_from_mop |-> !wbb_busy[new_wbb] && !pinned[new_wbb]);
  a_entries_distinct :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (credit_grant && new_record_from_mop) |-> (credit_wbb != new_wbb));
  a_b_record_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) mem_b_valid |-> 32'(mem_b_wrec) < NUM_WREC);
  a_record_freed_once :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) mem_b_valid |-> (rec_state[b_rec] != RecFree));

  // Valid/ready channels hold their payload
  a_fq_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (fq_req_valid && !fq_req_ready) |=> fq_req_valid && $stable(
      fq_req_lb
  ) && $stable(
      fq_req_line
  ) && $stable(
      fq_req_wbb
  ) && $stable(
      {fq_req_dirty, fq_req_full, fq_req_err}
  ));
  a_fq_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (fq_rd_valid && !fq_rd_ready) |=> fq_rd_valid && $stable(
      fq_rd_handle
  ) && $stable(
      fq_rd_beat
  ) && $stable(
      fq_rd_data
  ));

endmodule

bind bll_mshr bll_mshr_sva #(
    .DATA_W(DATA_W),
    .PARTID_W(PARTID_W),
    .NUM_WREC(NUM_WREC),
    .NUM_PARTIDS(NUM_PARTIDS),
    .BEATS(BEATS),
    .BEAT_W(BEAT_W)
) u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_mshr_cap(cfg_mshr_cap),
    .cfg_mshr_reserve(cfg_mshr_reserve),
    .cfg_apply(cfg_apply),
    .mop_valid(mop_valid),
    .mop_op(mop_op),
    .mop_line(mop_line),
    .mop_partid(mop_partid),
    .mop_lb(mop_lb),
    .mop_rows(mop_rows),
    .mop_installed(mop_installed),
    .mop_wbb(mop_wbb),
    .mshr_alloc_ok(mshr_alloc_ok),
    .mshr_fq_ok(mshr_fq_ok),
    .mshr_wbb_ok(mshr_wbb_ok),
    .mshr_wbb_free(mshr_wbb_free),
    .fq_req_valid(fq_req_valid),
    .fq_req_ready(fq_req_ready),
    .fq_req_lb(fq_req_lb),
    .fq_req_line(fq_req_line),
    .fq_req_wbb(fq_req_wbb),
    .fq_req_dirty(fq_req_dirty),
    .fq_req_full(fq_req_full),
    .fq_req_err(fq_req_err),
    .fq_rd_valid(fq_rd_valid),
    .fq_rd_ready(fq_rd_ready),
    .fq_rd_handle(fq_rd_handle),
    .fq_rd_beat(fq_rd_beat),
    .fq_rd_data(fq_rd_data),
    .mr_pending(mr_pending),
    .mr_take(mr_take),
    .mr_take_partid(mr_take_partid),
    .mr_mshr(mr_mshr),
    .mr_line(mr_line),
    .mw_pending(mw_pending),
    .mw_take(mw_take),
    .mw_take_partid(mw_take_partid),
    .mem_r_valid(mem_r_valid),
    .mem_r_mshr(mem_r_mshr),
    .wbb_release_valid(wbb_release_valid),
    .wbb_release_idx(wbb_release_idx),
    .mem_b_valid(mem_b_valid),
    .mem_b_wrec(mem_b_wrec),
    .mshr_state(u_table.mshr_state_reg),
    .mshr_line(u_table.mshr_line_reg),
    .fq_busy(u_table.u_fq.fq_busy_reg),
    .fq_closed(u_table.u_fq.fq_closed_vec),
    .fq_retire(u_table.u_fq.fq_retire_vec),
    .fq_fill_done_hit(u_table.u_fq.fq_fill_done_hit),
    .fq_line(u_table.u_fq.fq_line_reg),
    .fq_lb_flat(fq_lb_flat),
    .lb_busy(u_table.lb_busy_reg),
    .lb_tgt_full(lb_tgt_full),
    .alloc_lb(alloc_lb),
    .fd_err(fd_err),
    .fd_full(fd_full),
    .conv_partid(conv_partid),
    .used(u_alloc.used_reg),
    .unused_total(u_alloc.unused_reg),
    .scanning(u_alloc.scan_reg),
    .prior_cap(u_alloc.prior_cap_reg),
    .rec_state(u_wbb.rec_state_reg),
    .rec_line(u_wbb.rec_line_reg),
    .wbb_busy(u_wbb.wbb_busy_reg),
    .wbb_released(u_wbb.wbb_released_reg),
    .pinned(u_wbb.pinned_vec),
    .credit_grant(credit_grant),
    .credit_wbb(credit_wbb),
    .new_record_from_mop(u_wbb.new_record_from_mop),
    .new_wbb(u_wbb.new_wbb),
    .alloc_mshr(alloc_mshr),
    .service_valid(u_lb.service_valid_reg),
    .service_rows(u_lb.service_rows_reg),
    .alloc_ok_raw(alloc_ok_raw),
    .mshr_wait_ok(mshr_wait_ok),
    .wait_valid(u_wait.valid_reg),
    .wait_line(u_wait.line_reg),
    .take_hold(take_hold),
    .take_valid(take_valid),
    .take_partid(take_partid),
    .take_line(take_line),
    .handover_valid(handover_valid),
    .handover_line(handover_line),
    .handover_lb(handover_lb),
    .free_valid(free_valid),
    .move_valid(u_table.move_valid),
    .move_room(u_table.move_room),
    .move_mshr(u_table.move_mshr),
    .stage_go(stage_go),
    .stage_done(stage_done),
    .stage_valid(u_wait.stage_valid_reg),
    .stage_mshr(u_wait.stage_mshr_reg),
    .stage_hit(u_wait.stage_hit),
    .claim(u_wait.claim_reg),
    .take_sel(u_wait.take_sel),
    .handover_hit(u_wait.handover_hit),
    .wait_t4_hit(u_wait.t4_hit_reg),
    .wait_locked(u_wait.locked),
    .wait_record_hold(u_wait.record_hold_reg),
    .wait_record(u_wait.record_reg),
    .mshr_record_hold(u_table.mshr_record_hold_reg),
    .mshr_record(u_table.mshr_record_reg),
    .fq_reserved(u_table.u_fq.reserved_reg),
    .fq_reserved_idx(u_table.u_fq.reserved_idx_reg)
);
