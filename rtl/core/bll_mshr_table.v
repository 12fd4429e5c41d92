`include "bll_defs.vh"

// The MSHRs (64 in both variants), the line buffer pool and the CAM, with the fill queue below
// them. An MSHR tracks one line read from allocation to its last R beat (or to
// the end of a copy), then hands its line buffer to a fill-queue entry. An
// MSHR can be reloaded in the cycle it leaves, with a waiting miss and a new
// line buffer, and a waiting miss can take a free MSHR like an ALLOC_READ or
// join a T4 allocation of its line.
// A staged MSHR moves into the fill-queue entry reserved for it and comes
// back already issued, since its read left with its last beat.
module bll_mshr_table #(
    parameter integer PARTID_W    = 5,
    parameter integer NUM_PARTIDS = 1 << PARTID_W,
    parameter integer NUM_MSHR    = `BLL_NUM_MSHR,
    parameter integer MSHR_IDX_W  = `BLL_MSHR_IDX_W,
    parameter integer NUM_FQ      = `BLL_NUM_FQ,
    parameter integer FQ_IDX_W    = `BLL_FQ_IDX_W,
    parameter integer NUM_LB      = `BLL_NUM_LB,
    parameter integer LB_IDX_W    = `BLL_LB_IDX_W,
    parameter integer LINE_W      = `BLL_LINE_W,
    parameter integer WREC_W      = `BLL_WREC_IDX_W
) (
    input wire clk,
    input wire rst_n,

    // CAM query (T2) and registered result (T3)
    input  wire                cam_valid,
    input  wire [  LINE_W-1:0] cam_line,
    input  wire [  NUM_LB-1:0] lb_tgt_full,
    output wire                cam_lb_hit,
    output wire [LB_IDX_W-1:0] cam_lb_idx,
    output wire                cam_lb_closed,
    output wire                cam_tgt_full,

    // T4 operations
    input  wire                      alloc_read_valid,
    input  wire                      alloc_read_copy,
    input  wire                      alloc_line_valid,
    input  wire                      fill_done_valid,
    input  wire [        LINE_W-1:0] mop_line,
    input  wire [      PARTID_W-1:0] mop_partid,
    input  wire [      LB_IDX_W-1:0] mop_lb,
    input  wire [`BLL_WBB_IDX_W-1:0] mop_copy_wbb,
    input  wire                      mop_installed,
    input  wire                      mop_stash,
    input  wire                      mop_victim_dirty,
    input  wire [        LINE_W-1:0] mop_victim_line,
    input  wire [      PARTID_W-1:0] mop_victim_partid,
    output wire [    MSHR_IDX_W-1:0] alloc_mshr,
    output wire [      LB_IDX_W-1:0] alloc_lb,
    output wire                      mshr_fq_ok,
    output wire                      mshr_fq_force,

    // waiting misses: take, hand-over and their CAM hit
    input  wire                take_valid,
    input  wire [  LINE_W-1:0] take_line,
    input  wire [PARTID_W-1:0] take_partid,
    input  wire                take_tracked,
    input  wire                take_record_valid,
    input  wire [  WREC_W-1:0] take_record,
    input  wire                handover_valid,
    input  wire [  LINE_W-1:0] handover_line,
    input  wire                handover_tracked,
    input  wire                handover_record_valid,
    input  wire [  WREC_W-1:0] handover_record,
    output wire [LB_IDX_W-1:0] handover_lb,
    input  wire                wait_cam_staged,
    input  wire                adopt_valid,
    input  wire                adopt_tracked,

    // hand-over staged at the memory port
    input  wire [MSHR_IDX_W-1:0] stage_mshr,
    output wire [  PARTID_W-1:0] stage_partid,
    output wire                  stage_room,
    input  wire                  stage_go,
    input  wire                  stage_done,

    // line buffer state of mop_lb at FILL_DONE
    input wire fd_dirty,
    input wire fd_full,
    input wire fd_err,

    // MSHR frees for the counters
    output wire                free_valid,
    output wire [PARTID_W-1:0] free_partid,
    output wire                free_sure,
    output wire [PARTID_W-1:0] free_sure_partid,

    // memory reads
    input  wire [   NUM_MSHR-1:0] mshr_blocked,
    output wire [NUM_PARTIDS-1:0] mr_pending,
    input  wire                   mr_take,
    input  wire [   PARTID_W-1:0] mr_take_partid,
    output wire [ MSHR_IDX_W-1:0] mr_mshr,
    output wire [     LINE_W-1:0] mr_line,
    input  wire                   mem_r_valid,
    input  wire [ MSHR_IDX_W-1:0] mem_r_mshr,
    input  wire                   mem_r_last,
    input  wire                   mem_b_valid,
    input  wire [     WREC_W-1:0] mem_b_wrec,
    output wire [   LB_IDX_W-1:0] r_lb,
    output wire [     LINE_W-1:0] r_line,
    output wire [   PARTID_W-1:0] r_partid,

    // copies from the writeback buffer
    output wire                      copy_req_valid,
    input  wire                      copy_req_ready,
    output wire [    MSHR_IDX_W-1:0] copy_req_mshr,
    output wire [      LB_IDX_W-1:0] copy_req_lb,
    output wire [`BLL_WBB_IDX_W-1:0] copy_req_wbb,
    input  wire                      copy_done_valid,
    input  wire [    MSHR_IDX_W-1:0] copy_done_mshr,
    output wire [        LINE_W-1:0] copy_line,
    output wire [      PARTID_W-1:0] copy_partid,

    // writeback credits
    output wire                       credit_req,
    input  wire                       credit_grant,
    input  wire [ `BLL_WBB_IDX_W-1:0] credit_wbb,
    input  wire [`BLL_WREC_IDX_W-1:0] credit_wrec,
    output wire                       conv_valid,
    output wire [                1:0] conv_kind,
    output wire [ `BLL_WBB_IDX_W-1:0] conv_wbb,
    output wire [`BLL_WREC_IDX_W-1:0] conv_wrec,
    output wire [         LINE_W-1:0] conv_line,
    output wire [       PARTID_W-1:0] conv_partid,

    // write-through copies of fills that were not installed
    output wire                      wt_req_valid,
    input  wire                      wt_req_ready,
    output wire [      LB_IDX_W-1:0] wt_req_lb,
    output wire [`BLL_WBB_IDX_W-1:0] wt_req_wbb,
    output wire [      FQ_IDX_W-1:0] wt_req_fq,
    input  wire                      wt_done_valid,
    input  wire [      FQ_IDX_W-1:0] wt_done_fq,

    // fill passes
    output wire                      fq_req_valid,
    input  wire                      fq_req_ready,
    output wire [      LB_IDX_W-1:0] fq_req_lb,
    output wire [        LINE_W-1:0] fq_req_line,
    output wire [      PARTID_W-1:0] fq_req_partid,
    output wire [`BLL_WBB_IDX_W-1:0] fq_req_wbb,
    output wire                      fq_req_stash,

    // target service and retirement
    output wire [         NUM_FQ-1:0] fq_serve,
    output wire [NUM_FQ*LB_IDX_W-1:0] fq_lb_flat,
    input  wire [         NUM_LB-1:0] lb_tgt_empty,
    input  wire                       dt_fill_done_valid,
    input  wire [       LB_IDX_W-1:0] dt_fill_done_lb,
    output wire                       retire_event,

    // walk-end snapshot for MAINT_DONE
    input  wire                mt_snap,
    input  wire                mt_snap_all,
    input  wire [PARTID_W-1:0] mt_snap_partid,
    output wire                mt_fills_pending,
    output wire                conv_tracked
);

  localparam integer NumMshr = NUM_MSHR;
  localparam integer NumFq = NUM_FQ;
  localparam integer NumLb = NUM_LB;
  localparam integer MshrW = MSHR_IDX_W;
  localparam integer LbW = LB_IDX_W;
  localparam integer LineW = LINE_W;
  localparam integer WbbW = `BLL_WBB_IDX_W;

  localparam [2:0] MshrFree = 3'd0;
  localparam [2:0] MshrWait = 3'd1;
  localparam [2:0] MshrIssued = 3'd2;
  localparam [2:0] MshrCopyWait = 3'd3;
  localparam [2:0] MshrCopy = 3'd4;
  localparam [2:0] MshrData = 3'd5;

  // MSHR entries
  reg [2:0] mshr_state_reg[0:NumMshr-1];
  reg [LineW-1:0] mshr_line_reg[0:NumMshr-1];
  reg [PARTID_W-1:0] mshr_partid_reg[0:NumMshr-1];
  reg [LbW-1:0] mshr_lb_reg[0:NumMshr-1];
  reg [WbbW-1:0] mshr_copy_wbb_reg[0:NumMshr-1];

  reg [NumLb-1:0] lb_busy_reg;

  // Records whose B an MSHR from a marked waiting miss waits for
  reg [NumMshr-1:0] mshr_record_hold_reg;
  reg [WREC_W-1:0] mshr_record_reg[0:NumMshr-1];

  reg cam_hit_reg;
  reg [LbW-1:0] cam_lb_reg;
  reg cam_closed_reg;
  reg cam_tgt_full_reg;

  // Entry vectors
  reg [NumMshr-1:0] mshr_free_vec;
  reg [NumMshr-1:0] mshr_data_vec;
  reg [NumMshr-1:0] mshr_copy_wait_vec;
  reg [NumMshr-1:0] mshr_issue_vec;
  reg [NumMshr-1:0] mshr_take_vec;
  reg [NUM_PARTIDS-1:0] mr_pending_vec;
  wire [NumFq-1:0] fq_retire;
  wire fq_cam_hit;
  wire fq_cam_closed;
  wire [LbW-1:0] fq_cam_lb;
  wire fq_waiting;
  wire fq_stage_room;
  wire fq_stage_room_move;

  // Priority encoders
  // The lowest request is isolated by one carry chain and encoded with OR
  // trees, which keeps them shallow where a loop of ifs would chain 64 muxes.
  function automatic [MshrW:0] first_mshr;
    input [NumMshr-1:0] vector;
    reg [NumMshr-1:0] lowest;
    integer bit_index;
    begin
      lowest = vector & (~vector + 1'b1);
      first_mshr = {|vector, {MshrW{1'b0}}};
      for (bit_index = 0; bit_index < NumMshr; bit_index = bit_index + 1) begin
        first_mshr[MshrW-1:0] = first_mshr[MshrW-1:0] | ({MshrW{lowest[bit_index]}} & bit_index[MshrW-1:0]);
      end
    end
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [LbW:0] last_lb;
    input [NumLb-1:0] vector;
    reg [NumLb-1:0] reversed;
    reg [NumLb-1:0] lowest;
    integer bit_index;
    reg [31:0] value;
    begin
      for (bit_index = 0; bit_index < NumLb; bit_index = bit_index + 1) begin
        reversed[bit_index] = vector[NumLb-1-bit_index];
      end
      lowest  = reversed & (~reversed + 1'b1);
      last_lb = {|vector, {LbW{1'b0}}};
      for (bit_index = 0; bit_index < NumLb; bit_index = bit_index + 1) begin
        value = NumLb - 1 - bit_index;
        last_lb[LbW-1:0] = last_lb[LbW-1:0] | ({LbW{lowest[bit_index]}} & value[LbW-1:0]);
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic [LbW:0] first_lb;
    input [NumLb-1:0] vector;
    reg [NumLb-1:0] lowest;
    integer bit_index;
    begin
      lowest   = vector & (~vector + 1'b1);
      first_lb = {|vector, {LbW{1'b0}}};
      for (bit_index = 0; bit_index < NumLb; bit_index = bit_index + 1) begin
        first_lb[LbW-1:0] = first_lb[LbW-1:0] | ({LbW{lowest[bit_index]}} & bit_index[LbW-1:0]);
      end
    end
  endfunction

  // State vectors
  always @(*) begin : b_vectors
    integer index;

    for (index = 0; index < NumMshr; index = index + 1) begin
      mshr_free_vec[index] = (mshr_state_reg[index] == MshrFree);
      mshr_data_vec[index] = (mshr_state_reg[index] == MshrData);
      mshr_copy_wait_vec[index] = (mshr_state_reg[index] == MshrCopyWait);
      mshr_issue_vec[index] = (mshr_state_reg[index] == MshrWait) && !mshr_blocked[index] &&
          !mshr_record_hold_reg[index];
    end
    mr_pending_vec = {NUM_PARTIDS{1'b0}};
    for (index = 0; index < NumMshr; index = index + 1) begin
      if (mshr_issue_vec[index]) begin
        mr_pending_vec[mshr_partid_reg[index]] = 1'b1;
      end
    end
  end

  // Kept apart from the pending vector, which must not depend on the take
  always @(*) begin : b_take
    integer index;
    for (index = 0; index < NumMshr; index = index + 1) begin
      mshr_take_vec[index] = mshr_issue_vec[index] && (mshr_partid_reg[index] == mr_take_partid);
    end
  end

  // Free entries
  // The tagpipe allocates only while the levels promise a free MSHR and line
  // buffer, so the found bits of these picks are not needed here. A
  // hand-over takes the highest free line buffer. Every busy buffer belongs
  // to a busy MSHR or fill-queue entry, so when an allocation and a
  // hand-over meet, at least two are free.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MshrW:0] mshr_pick = first_mshr(mshr_free_vec);
  wire [  LbW:0] lb_pick = first_lb(~lb_busy_reg);
  wire [  LbW:0] lb_last_pick = last_lb(~lb_busy_reg);
  /* verilator lint_on UNUSEDSIGNAL */

  assign alloc_mshr  = mshr_pick[MshrW-1:0];
  assign alloc_lb    = lb_pick[LbW-1:0];
  assign handover_lb = lb_last_pick[LbW-1:0];

  // ALLOC_READ and take share the allocation, never in one cycle
  wire alloc_any = alloc_read_valid || take_valid;
  wire [LineW-1:0] alloc_line_in = take_valid ? take_line : mop_line;
  wire [PARTID_W-1:0] alloc_partid_in = take_valid ? take_partid : mop_partid;
  wire alloc_copy_in = alloc_read_valid && alloc_read_copy;

  // Memory read take, combinational on mr_take_partid
  wire [MshrW:0] take_pick = first_mshr(mshr_take_vec);
  wire read_take = mr_take && take_pick[MshrW];

  assign mr_pending = mr_pending_vec;
  assign mr_mshr = take_pick[MshrW-1:0];
  assign mr_line = mshr_line_reg[take_pick[MshrW-1:0]];

  // PARTID of the MSHR whose beat is at the memory port
  assign stage_partid = mshr_partid_reg[stage_mshr];

  // R beats
  wire r_last = mem_r_valid && mem_r_last;
  assign r_lb = mshr_lb_reg[mem_r_mshr];
  assign r_line = mshr_line_reg[mem_r_mshr];
  assign r_partid = mshr_partid_reg[mem_r_mshr];

  // Copies
  wire [MshrW:0] copy_pick = first_mshr(mshr_copy_wait_vec);
  assign copy_req_valid = copy_pick[MshrW];
  assign copy_req_mshr = copy_pick[MshrW-1:0];
  assign copy_req_lb = mshr_lb_reg[copy_pick[MshrW-1:0]];
  assign copy_req_wbb = mshr_copy_wbb_reg[copy_pick[MshrW-1:0]];
  assign copy_line = mshr_line_reg[copy_done_mshr];
  assign copy_partid = mshr_partid_reg[copy_done_mshr];
  wire copy_start = copy_req_valid && copy_req_ready;

  // Move to the fill queue. MSHRs that found the queue full go first, so the
  // last R beat of another MSHR waits its turn behind them.
  // The waiter to move is picked a cycle ahead and held until it moves, so the
  // 64-way arbiter stays off the path from the move into the MSHR counts.
  reg pick_valid_reg;
  reg [MshrW-1:0] pick_mshr_reg;
  reg [PARTID_W-1:0] pick_partid_reg;
  wire [MshrW-1:0] data_grant_index;
  wire [NumMshr-1:0] data_grant;
  wire [NumMshr-1:0] picked = {{(NumMshr - 1) {1'b0}}, pick_valid_reg} << pick_mshr_reg;
  wire [NumMshr-1:0] pick_request = mshr_data_vec & ~picked;
  wire waiter = |mshr_data_vec;
  wire move_room;
  wire move_room_sure;

  // The staged MSHR moves at its last beat into its reserved entry, ahead of
  // a waiter, which moves a cycle later.
  wire move_from_data = pick_valid_reg && move_room && !stage_done;
  wire move_from_r = !waiter && r_last && move_room && !stage_done;
  wire move_valid = stage_done || move_from_data || move_from_r;
  wire [MshrW-1:0] move_mshr = move_from_data ? pick_mshr_reg : mem_r_mshr;
  wire pick_load = !pick_valid_reg || move_from_data;

  bll_rr_arb #(
      .N(NumMshr)
  ) u_move_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(pick_request),
      .advance(pick_load),
      .grant(data_grant),
      .grant_index(data_grant_index)
  );

  // The index is reset as well, because it shifts the mask above even while
  // no pick is held, and an unknown index would make the whole mask unknown.
  always @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_reg <= 1'b0;
      pick_mshr_reg  <= {MshrW{1'b0}};
    end else if (pick_load) begin
      pick_valid_reg <= |data_grant;
      pick_mshr_reg  <= data_grant_index;
    end
  end

  always @(posedge clk) begin
    if (pick_load) begin
      pick_partid_reg <= mshr_partid_reg[data_grant_index];
    end
  end

  assign free_valid = move_valid;
  assign free_partid = move_from_data ? pick_partid_reg : mshr_partid_reg[mem_r_mshr];

  // Moves that no ALLOC_LINE of the same cycle can refuse. Only these are
  // handed over, which keeps the T4 decision off the hand-over.
  assign free_sure = move_room_sure && (pick_valid_reg || (!waiter && r_last));
  assign free_sure_partid = pick_valid_reg ? pick_partid_reg : mshr_partid_reg[mem_r_mshr];

  // A stage needs one free fill-queue entry for its reservation, or three
  // when another MSHR may move in the same cycle beside a whole-line write.
  assign stage_room = fq_stage_room_move || (fq_stage_room && !pick_valid_reg && !(r_last && !stage_done));

  // MSHR state
  always @(posedge clk) begin : b_mshr
    integer index;

    if (!rst_n) begin
      for (index = 0; index < NumMshr; index = index + 1) begin
        mshr_state_reg[index] <= MshrFree;
      end
    end else begin
      if (alloc_any) begin
        mshr_state_reg[alloc_mshr] <= alloc_copy_in ? MshrCopyWait : MshrWait;
      end
      if (read_take) begin
        mshr_state_reg[mr_mshr] <= MshrIssued;
      end
      if (r_last) begin
        mshr_state_reg[mem_r_mshr] <= MshrData;
      end
      if (copy_start) begin
        mshr_state_reg[copy_req_mshr] <= MshrCopy;
      end
      if (copy_done_valid) begin
        mshr_state_reg[copy_done_mshr] <= MshrData;
      end
      if (move_valid) begin
        if (!handover_valid) begin
          mshr_state_reg[move_mshr] <= MshrFree;
        end else if (stage_done) begin
          mshr_state_reg[move_mshr] <= MshrIssued;
        end else begin
          mshr_state_reg[move_mshr] <= MshrWait;
        end
      end
    end
  end

  // A hand-over keeps the PARTID, which is the waiting miss's own
  always @(posedge clk) begin
    if (alloc_any) begin
      mshr_line_reg[alloc_mshr] <= alloc_line_in;
      mshr_partid_reg[alloc_mshr] <= alloc_partid_in;
      mshr_lb_reg[alloc_mshr] <= alloc_lb;
      mshr_copy_wbb_reg[alloc_mshr] <= mop_copy_wbb;
    end
    if (handover_valid) begin
      mshr_line_reg[move_mshr] <= handover_line;
      mshr_lb_reg[move_mshr]   <= handover_lb;
    end
  end

  // A waiting miss marked by a write-through brings its record along. The
  // memory read waits for that record's B, as a T4 allocation waits for the
  // records it links to.
  always @(posedge clk) begin : b_record_hold
    integer index;

    if (!rst_n) begin
      mshr_record_hold_reg <= {NumMshr{1'b0}};
    end else begin
      for (index = 0; index < NumMshr; index = index + 1) begin
        if (mem_b_valid && (mem_b_wrec == mshr_record_reg[index])) begin
          mshr_record_hold_reg[index] <= 1'b0;
        end
      end
      if (alloc_any) begin
        mshr_record_hold_reg[alloc_mshr] <= take_valid && take_record_valid;
      end
      if (handover_valid) begin
        mshr_record_hold_reg[move_mshr] <= handover_record_valid;
      end
    end
  end

  always @(posedge clk) begin
    if (take_valid) begin
      mshr_record_reg[alloc_mshr] <= take_record;
    end
    if (handover_valid) begin
      mshr_record_reg[move_mshr] <= handover_record;
    end
  end

  // Line buffer pool
  reg [NumLb-1:0] lb_retire_vec;

  always @(*) begin : b_lb_retire
    integer index;

    lb_retire_vec = {NumLb{1'b0}};
    for (index = 0; index < NumFq; index = index + 1) begin
      if (fq_retire[index]) begin
        lb_retire_vec[fq_lb_flat[index*LbW+:LbW]] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      lb_busy_reg <= {NumLb{1'b0}};
    end else begin
      lb_busy_reg <= lb_busy_reg & ~lb_retire_vec;
      if (alloc_any || alloc_line_valid) begin
        lb_busy_reg[alloc_lb] <= 1'b1;
      end
      if (handover_valid) begin
        lb_busy_reg[handover_lb] <= 1'b1;
      end
    end
  end

  // Fill-queue control
  // CAM over MSHRs, joined with the fill queue's own. A staged waiting miss
  // shows as a closed entry, which refuses a tag miss of its line.
  reg cam_hit_comb;
  reg cam_closed_comb;
  reg [LbW-1:0] cam_lb_comb;

  always @(*) begin : b_cam
    integer index;

    cam_hit_comb = 1'b0;
    cam_closed_comb = 1'b0;
    cam_lb_comb = {LbW{1'b0}};
    for (index = 0; index < NumMshr; index = index + 1) begin
      if (!mshr_free_vec[index] && (mshr_line_reg[index] == cam_line)) begin
        cam_hit_comb = 1'b1;
        cam_lb_comb  = cam_lb_comb | mshr_lb_reg[index];
      end
    end
    if (fq_cam_hit) begin
      cam_hit_comb = 1'b1;
      cam_closed_comb = fq_cam_closed;
      cam_lb_comb = cam_lb_comb | fq_cam_lb;
    end
    if (wait_cam_staged) begin
      cam_hit_comb = 1'b1;
      cam_closed_comb = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cam_hit_reg <= 1'b0;
      cam_closed_reg <= 1'b0;
      cam_tgt_full_reg <= 1'b0;
      cam_lb_reg <= {LbW{1'b0}};
    end else begin
      cam_hit_reg <= cam_valid && cam_hit_comb;
      cam_closed_reg <= cam_valid && cam_closed_comb;
      cam_tgt_full_reg <= cam_valid && cam_hit_comb && !wait_cam_staged && lb_tgt_full[cam_lb_comb];
      cam_lb_reg <= cam_lb_comb;
    end
  end

  assign cam_lb_hit = cam_hit_reg;
  assign cam_lb_idx = cam_lb_reg;
  assign cam_lb_closed = cam_closed_reg;
  assign cam_tgt_full = cam_tgt_full_reg;

  // Walk-end snapshot. An MSHR's bit follows it into the fill queue, and a
  // waiting miss brings its own bit into the MSHR it gets. One that joins a
  // whole-line write keeps its bit by line buffer until the buffer retires.
  reg [NumMshr-1:0] mshr_snap_reg;
  reg [NumMshr-1:0] mshr_snap_now;
  reg [NumMshr-1:0] mshr_snap_next;

  always @(*) begin : b_snapshot
    integer index;

    for (index = 0; index < NumMshr; index = index + 1) begin
      mshr_snap_now[index] = mt_snap ? (!mshr_free_vec[index] &&
          (mt_snap_all || mshr_partid_reg[index] == mt_snap_partid)) : mshr_snap_reg[index];
    end
    mshr_snap_next = mshr_snap_now;
    if (move_valid) begin
      mshr_snap_next[move_mshr] = handover_valid && handover_tracked;
    end
    if (take_valid) begin
      mshr_snap_next[alloc_mshr] = take_tracked;
    end
    if (alloc_read_valid) begin
      mshr_snap_next[alloc_mshr] = adopt_valid && adopt_tracked;
    end
  end

  reg [NumLb-1:0] lb_snap_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      lb_snap_reg <= {NumLb{1'b0}};
    end else begin
      lb_snap_reg <= (mt_snap ? {NumLb{1'b0}} : lb_snap_reg & ~lb_retire_vec) |
          ({{(NumLb - 1) {1'b0}}, alloc_line_valid && adopt_valid && adopt_tracked} << alloc_lb);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mshr_snap_reg <= {NumMshr{1'b0}};
    end else begin
      mshr_snap_reg <= mshr_snap_next;
    end
  end

  assign mt_fills_pending = (|mshr_snap_reg) || (|lb_snap_reg) || fq_waiting;

  // Fill queue
  bll_mshr_fq #(
      .PARTID_W(PARTID_W),
      .NUM_FQ  (NUM_FQ),
      .FQ_IDX_W(FQ_IDX_W),
      .NUM_LB  (NUM_LB),
      .LB_IDX_W(LB_IDX_W),
      .LINE_W  (LINE_W)
  ) u_fq (
      .clk(clk),
      .rst_n(rst_n),
      .cam_line(cam_line),
      .fq_cam_hit(fq_cam_hit),
      .fq_cam_closed(fq_cam_closed),
      .fq_cam_lb(fq_cam_lb),
      .alloc_line_valid(alloc_line_valid),
      .mop_line(mop_line),
      .mop_partid(mop_partid),
      .mop_stash(mop_stash),
      .alloc_lb(alloc_lb),
      .move_room(move_room),
      .move_room_sure(move_room_sure),
      .stage_room(fq_stage_room),
      .stage_room_move(fq_stage_room_move),
      .stage_reserve(stage_go),
      .move_reserved(stage_done),
      .move_valid(move_valid),
      .move_line(mshr_line_reg[move_mshr]),
      .move_partid(mshr_partid_reg[move_mshr]),
      .move_lb(mshr_lb_reg[move_mshr]),
      .move_tracked(mshr_snap_now[move_mshr]),
      .fill_done_valid(fill_done_valid),
      .mop_lb(mop_lb),
      .mop_installed(mop_installed),
      .mop_victim_dirty(mop_victim_dirty),
      .mop_victim_line(mop_victim_line),
      .mop_victim_partid(mop_victim_partid),
      .fd_dirty(fd_dirty),
      .fd_full(fd_full),
      .fd_err(fd_err),
      .credit_req(credit_req),
      .credit_grant(credit_grant),
      .credit_wbb(credit_wbb),
      .credit_wrec(credit_wrec),
      .conv_valid(conv_valid),
      .conv_kind(conv_kind),
      .conv_wbb(conv_wbb),
      .conv_wrec(conv_wrec),
      .conv_line(conv_line),
      .conv_partid(conv_partid),
      .wt_req_valid(wt_req_valid),
      .wt_req_ready(wt_req_ready),
      .wt_req_lb(wt_req_lb),
      .wt_req_wbb(wt_req_wbb),
      .wt_req_fq(wt_req_fq),
      .wt_done_valid(wt_done_valid),
      .wt_done_fq(wt_done_fq),
      .fq_req_valid(fq_req_valid),
      .fq_req_ready(fq_req_ready),
      .fq_req_lb(fq_req_lb),
      .fq_req_line(fq_req_line),
      .fq_req_partid(fq_req_partid),
      .fq_req_wbb(fq_req_wbb),
      .fq_req_stash(fq_req_stash),
      .mshr_fq_ok(mshr_fq_ok),
      .mshr_fq_force(mshr_fq_force),
      .fq_serve(fq_serve),
      .fq_lb_flat(fq_lb_flat),
      .fq_retire(fq_retire),
      .lb_tgt_empty(lb_tgt_empty),
      .dt_fill_done_valid(dt_fill_done_valid),
      .dt_fill_done_lb(dt_fill_done_lb),
      .retire_event(retire_event),
      .mt_snap(mt_snap),
      .mt_snap_all(mt_snap_all),
      .mt_snap_partid(mt_snap_partid),
      .fq_waiting(fq_waiting),
      .conv_tracked(conv_tracked)
  );

endmodule
