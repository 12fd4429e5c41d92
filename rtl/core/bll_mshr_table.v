`include "bll_defs.vh"

// The 64 MSHRs and the 8-entry fill queue. An MSHR tracks one line read from
// allocation to its last R beat (or to the end of a copy), then hands its line
// buffer to a fill-queue entry. A fill-queue entry takes a writeback credit,
// requests its fill pass, closes at FILL_DONE and retires once its targets are
// served and its data has gone to the data array or to memory.
module bll_mshr_table #(
    parameter integer PARTID_W    = 5,
    parameter integer NUM_PARTIDS = 1 << PARTID_W
) (
    input wire clk,
    input wire rst_n,

    // CAM query (T2) and registered result (T3)
    input  wire                     cam_valid,
    input  wire [  `BLL_LINE_W-1:0] cam_line,
    input  wire [  `BLL_NUM_LB-1:0] lb_tgt_full,
    output wire                     cam_lb_hit,
    output wire [`BLL_LB_IDX_W-1:0] cam_lb_idx,
    output wire                     cam_lb_closed,
    output wire                     cam_tgt_full,

    // T4 operations
    input  wire                       alloc_read_valid,
    input  wire                       alloc_read_copy,
    input  wire                       alloc_line_valid,
    input  wire                       fill_done_valid,
    input  wire [    `BLL_LINE_W-1:0] mop_line,
    input  wire [       PARTID_W-1:0] mop_partid,
    input  wire [  `BLL_LB_IDX_W-1:0] mop_lb,
    input  wire [ `BLL_WBB_IDX_W-1:0] mop_copy_wbb,
    input  wire                       mop_installed,
    input  wire                       mop_victim_dirty,
    input  wire [    `BLL_LINE_W-1:0] mop_victim_line,
    input  wire [       PARTID_W-1:0] mop_victim_partid,
    output wire [`BLL_MSHR_IDX_W-1:0] alloc_mshr,
    output wire [  `BLL_LB_IDX_W-1:0] alloc_lb,
    output wire                       mshr_fq_ok,

    // line buffer state of mop_lb at FILL_DONE
    input wire                fd_dirty,
    input wire                fd_full,
    input wire                fd_err,
    input wire [PARTID_W-1:0] fd_writer,

    // MSHR frees for the counters
    output wire                free_valid,
    output wire [PARTID_W-1:0] free_partid,

    // memory reads
    input  wire [  `BLL_NUM_MSHR-1:0] mshr_blocked,
    output wire [    NUM_PARTIDS-1:0] mr_pending,
    input  wire                       mr_take,
    input  wire [       PARTID_W-1:0] mr_take_partid,
    output wire [`BLL_MSHR_IDX_W-1:0] mr_mshr,
    output wire [    `BLL_LINE_W-1:0] mr_line,
    input  wire                       mem_r_valid,
    input  wire [`BLL_MSHR_IDX_W-1:0] mem_r_mshr,
    input  wire                       mem_r_last,
    output wire [  `BLL_LB_IDX_W-1:0] r_lb,
    output wire [    `BLL_LINE_W-1:0] r_line,
    output wire [       PARTID_W-1:0] r_partid,

    // copies from the writeback buffer
    output wire                       copy_req_valid,
    input  wire                       copy_req_ready,
    output wire [`BLL_MSHR_IDX_W-1:0] copy_req_mshr,
    output wire [  `BLL_LB_IDX_W-1:0] copy_req_lb,
    output wire [ `BLL_WBB_IDX_W-1:0] copy_req_wbb,
    input  wire                       copy_done_valid,
    input  wire [`BLL_MSHR_IDX_W-1:0] copy_done_mshr,
    output wire [    `BLL_LINE_W-1:0] copy_line,
    output wire [       PARTID_W-1:0] copy_partid,

    // writeback credits
    output wire                       credit_req,
    input  wire                       credit_grant,
    input  wire [ `BLL_WBB_IDX_W-1:0] credit_wbb,
    input  wire [`BLL_WREC_IDX_W-1:0] credit_wrec,
    output wire                       conv_valid,
    output wire [                1:0] conv_kind,
    output wire [ `BLL_WBB_IDX_W-1:0] conv_wbb,
    output wire [`BLL_WREC_IDX_W-1:0] conv_wrec,
    output wire [    `BLL_LINE_W-1:0] conv_line,
    output wire [       PARTID_W-1:0] conv_partid,

    // write-through copies of fills that were not installed
    output wire                      wt_req_valid,
    input  wire                      wt_req_ready,
    output wire [ `BLL_LB_IDX_W-1:0] wt_req_lb,
    output wire [`BLL_WBB_IDX_W-1:0] wt_req_wbb,
    output wire [ `BLL_FQ_IDX_W-1:0] wt_req_fq,
    input  wire                      wt_done_valid,
    input  wire [ `BLL_FQ_IDX_W-1:0] wt_done_fq,

    // fill passes
    output wire                      fq_req_valid,
    input  wire                      fq_req_ready,
    output wire [ `BLL_LB_IDX_W-1:0] fq_req_lb,
    output wire [   `BLL_LINE_W-1:0] fq_req_line,
    output wire [      PARTID_W-1:0] fq_req_partid,
    output wire [`BLL_WBB_IDX_W-1:0] fq_req_wbb,

    // target service and retirement
    output wire [              `BLL_NUM_FQ-1:0] fq_serve,
    output wire [`BLL_NUM_FQ*`BLL_LB_IDX_W-1:0] fq_lb_flat,
    input  wire [              `BLL_NUM_LB-1:0] lb_tgt_empty,
    input  wire                                 dt_fill_done_valid,
    input  wire [            `BLL_LB_IDX_W-1:0] dt_fill_done_lb,
    output wire                                 retire_event
);

  localparam integer NumMshr = `BLL_NUM_MSHR;
  localparam integer NumFq = `BLL_NUM_FQ;
  localparam integer NumLb = `BLL_NUM_LB;
  localparam integer MshrW = `BLL_MSHR_IDX_W;
  localparam integer FqW = `BLL_FQ_IDX_W;
  localparam integer LbW = `BLL_LB_IDX_W;
  localparam integer LineW = `BLL_LINE_W;
  localparam integer WbbW = `BLL_WBB_IDX_W;
  localparam integer WrecW = `BLL_WREC_IDX_W;

  localparam [2:0] MshrFree = 3'd0;
  localparam [2:0] MshrWait = 3'd1;
  localparam [2:0] MshrIssued = 3'd2;
  localparam [2:0] MshrCopyWait = 3'd3;
  localparam [2:0] MshrCopy = 3'd4;
  localparam [2:0] MshrData = 3'd5;

  localparam [1:0] FqCredit = 2'd0;
  localparam [1:0] FqReq = 2'd1;
  localparam [1:0] FqPass = 2'd2;
  localparam [1:0] FqClosed = 2'd3;

  localparam [1:0] ConvReturn = 2'd0;
  localparam [1:0] ConvVictim = 2'd1;
  localparam [1:0] ConvWholeLine = 2'd2;
  localparam [1:0] ConvMerged = 2'd3;

  // MSHR entries
  reg [2:0] mshr_state_reg[0:NumMshr-1];
  reg [LineW-1:0] mshr_line_reg[0:NumMshr-1];
  reg [PARTID_W-1:0] mshr_partid_reg[0:NumMshr-1];
  reg [LbW-1:0] mshr_lb_reg[0:NumMshr-1];
  reg [WbbW-1:0] mshr_copy_wbb_reg[0:NumMshr-1];

  // Fill-queue entries
  reg [NumFq-1:0] fq_busy_reg;
  reg [1:0] fq_state_reg[0:NumFq-1];
  reg [LineW-1:0] fq_line_reg[0:NumFq-1];
  reg [PARTID_W-1:0] fq_partid_reg[0:NumFq-1];
  reg [LbW-1:0] fq_lb_reg[0:NumFq-1];
  reg [WbbW-1:0] fq_wbb_reg[0:NumFq-1];
  reg [WrecW-1:0] fq_wrec_reg[0:NumFq-1];
  reg [NumFq-1:0] fq_installed_reg;
  reg [NumFq-1:0] fq_data_done_reg;
  reg [NumFq-1:0] fq_wt_pending_reg;
  reg [NumFq-1:0] fq_wt_started_reg;

  reg [NumLb-1:0] lb_busy_reg;
  reg [NumFq-1:0] fq_busy_next;
  reg fq_ok_reg;
  reg req_sel_valid_reg;
  reg [FqW-1:0] req_sel_reg;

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
  reg [NumFq-1:0] fq_closed_vec;
  reg [NumFq-1:0] fq_credit_vec;
  reg [NumFq-1:0] fq_retire_vec;
  reg [NumFq-1:0] fq_fill_done_hit;
  reg [NumFq-1:0] fq_data_hit;
  reg [NumFq-1:0] fq_wt_vec;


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

  function automatic [FqW:0] first_fq;
    input [NumFq-1:0] vector;
    reg [NumFq-1:0] lowest;
    integer bit_index;
    begin
      lowest   = vector & (~vector + 1'b1);
      first_fq = {|vector, {FqW{1'b0}}};
      for (bit_index = 0; bit_index < NumFq; bit_index = bit_index + 1) begin
        first_fq[FqW-1:0] = first_fq[FqW-1:0] | ({FqW{lowest[bit_index]}} & bit_index[FqW-1:0]);
      end
    end
  endfunction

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
      mshr_issue_vec[index] = (mshr_state_reg[index] == MshrWait) && !mshr_blocked[index];
    end
    mr_pending_vec = {NUM_PARTIDS{1'b0}};
    for (index = 0; index < NumMshr; index = index + 1) begin
      if (mshr_issue_vec[index]) begin
        mr_pending_vec[mshr_partid_reg[index]] = 1'b1;
      end
    end
    for (index = 0; index < NumFq; index = index + 1) begin
      fq_closed_vec[index] = fq_busy_reg[index] && (fq_state_reg[index] == FqClosed);
      fq_credit_vec[index] = fq_busy_reg[index] && (fq_state_reg[index] == FqCredit);
      fq_retire_vec[index] = fq_closed_vec[index] && lb_tgt_empty[fq_lb_reg[index]]
          && (fq_installed_reg[index] ? fq_data_done_reg[index] : !fq_wt_pending_reg[index]);
      fq_fill_done_hit[index] = fill_done_valid && fq_busy_reg[index]
          && (fq_state_reg[index] == FqPass) && (fq_lb_reg[index] == mop_lb);
      fq_data_hit[index] = dt_fill_done_valid && fq_closed_vec[index]
          && (fq_lb_reg[index] == dt_fill_done_lb);
      fq_wt_vec[index] = fq_closed_vec[index] && fq_wt_pending_reg[index]
          && !fq_wt_started_reg[index];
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
  // buffer, so the found bits of these two picks are not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MshrW:0] mshr_pick = first_mshr(mshr_free_vec);
  wire [LbW:0] lb_pick = first_lb(~lb_busy_reg);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [FqW:0] fq_first = first_fq(~fq_busy_reg);
  wire [FqW:0] fq_second = first_fq(
      ~fq_busy_reg & ~({{(NumFq - 1) {1'b0}}, 1'b1} << fq_first[FqW-1:0])
  );

  assign alloc_mshr = mshr_pick[MshrW-1:0];
  assign alloc_lb   = lb_pick[LbW-1:0];

  // Memory read take, combinational on mr_take_partid
  wire [MshrW:0] take_pick = first_mshr(mshr_take_vec);
  wire take_valid = mr_take && take_pick[MshrW];

  assign mr_pending = mr_pending_vec;
  assign mr_mshr = take_pick[MshrW-1:0];
  assign mr_line = mshr_line_reg[take_pick[MshrW-1:0]];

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
  wire [FqW:0] move_slot = alloc_line_valid ? fq_second : fq_first;
  wire move_from_data = pick_valid_reg && move_slot[FqW];
  wire move_from_r = !waiter && r_last && move_slot[FqW];
  wire move_valid = move_from_data || move_from_r;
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

  assign free_valid  = move_valid;
  assign free_partid = move_from_data ? pick_partid_reg : mshr_partid_reg[mem_r_mshr];

  // Writeback credits, one entry a cycle
  wire [FqW:0] credit_pick = first_fq(fq_credit_vec);
  assign credit_req = credit_pick[FqW];

  // FILL_DONE and the fate of the credit
  wire [FqW:0] done_pick = first_fq(fq_fill_done_hit);
  wire [FqW-1:0] done_fq = done_pick[FqW-1:0];
  wire failed_fill = fd_err && !fd_full;
  reg [1:0] conv_kind_comb;

  always @(*) begin
    if (mop_installed) begin
      conv_kind_comb = mop_victim_dirty ? ConvVictim : ConvReturn;
    end else if (!fd_dirty) begin
      conv_kind_comb = ConvReturn;
    end else begin
      conv_kind_comb = failed_fill ? ConvMerged : ConvWholeLine;
    end
  end

  assign conv_valid = done_pick[FqW];
  assign conv_kind = conv_kind_comb;
  assign conv_wbb = fq_wbb_reg[done_fq];
  assign conv_wrec = fq_wrec_reg[done_fq];
  assign conv_line = (conv_kind_comb == ConvVictim) ? mop_victim_line : fq_line_reg[done_fq];
  assign conv_partid = (conv_kind_comb == ConvVictim) ? mop_victim_partid :
      (conv_kind_comb == ConvMerged) ? fd_writer : fq_partid_reg[done_fq];
  wire conv_write_through = conv_valid && conv_kind_comb[1];

  // Write-through copies
  wire [FqW:0] wt_pick = first_fq(fq_wt_vec);
  assign wt_req_valid = wt_pick[FqW];
  assign wt_req_fq = wt_pick[FqW-1:0];
  assign wt_req_lb = fq_lb_reg[wt_pick[FqW-1:0]];
  assign wt_req_wbb = fq_wbb_reg[wt_pick[FqW-1:0]];
  wire wt_start = wt_req_valid && wt_req_ready;

  // Fill pass request, held until taken
  wire fq_req_take = req_sel_valid_reg && fq_req_ready;
  reg [NumFq-1:0] fq_req_next_vec;
  wire [FqW:0] req_pick = first_fq(fq_req_next_vec);

  assign fq_req_valid = req_sel_valid_reg;
  assign fq_req_lb = fq_lb_reg[req_sel_reg];
  assign fq_req_line = fq_line_reg[req_sel_reg];
  assign fq_req_partid = fq_partid_reg[req_sel_reg];
  assign fq_req_wbb = fq_wbb_reg[req_sel_reg];

  // Entries that reach FqReq this cycle may be chosen for the next one
  always @(*) begin : b_req_candidates
    integer index;

    for (index = 0; index < NumFq; index = index + 1) begin
      fq_req_next_vec[index] = fq_busy_reg[index]
          && ((fq_state_reg[index] == FqReq) || (credit_grant && (credit_pick[FqW-1:0] == index[FqW-1:0])))
          && !(fq_req_take && (req_sel_reg == index[FqW-1:0]));
    end
  end

  // Fill-queue occupancy for the next cycle
  always @(*) begin
    fq_busy_next = fq_busy_reg & ~fq_retire_vec;
    if (alloc_line_valid) begin
      fq_busy_next[fq_first[FqW-1:0]] = 1'b1;
    end
    if (move_valid) begin
      fq_busy_next[move_slot[FqW-1:0]] = 1'b1;
    end
  end

  // MSHR state
  always @(posedge clk) begin : b_mshr
    integer index;

    if (!rst_n) begin
      for (index = 0; index < NumMshr; index = index + 1) begin
        mshr_state_reg[index] <= MshrFree;
      end
    end else begin
      if (alloc_read_valid) begin
        mshr_state_reg[alloc_mshr] <= alloc_read_copy ? MshrCopyWait : MshrWait;
      end
      if (take_valid) begin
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
        mshr_state_reg[move_mshr] <= MshrFree;
      end
    end
  end

  always @(posedge clk) begin
    if (alloc_read_valid) begin
      mshr_line_reg[alloc_mshr] <= mop_line;
      mshr_partid_reg[alloc_mshr] <= mop_partid;
      mshr_lb_reg[alloc_mshr] <= alloc_lb;
      mshr_copy_wbb_reg[alloc_mshr] <= mop_copy_wbb;
    end
  end

  // Line buffer pool
  always @(posedge clk) begin : b_lb_pool
    integer index;

    if (!rst_n) begin
      lb_busy_reg <= {NumLb{1'b0}};
    end else begin
      for (index = 0; index < NumFq; index = index + 1) begin
        if (fq_retire_vec[index]) begin
          lb_busy_reg[fq_lb_reg[index]] <= 1'b0;
        end
      end
      if (alloc_read_valid || alloc_line_valid) begin
        lb_busy_reg[alloc_lb] <= 1'b1;
      end
    end
  end

  // Fill-queue control
  always @(posedge clk) begin : b_fq
    integer index;

    if (!rst_n) begin
      fq_busy_reg <= {NumFq{1'b0}};
      fq_installed_reg <= {NumFq{1'b0}};
      fq_data_done_reg <= {NumFq{1'b0}};
      fq_wt_pending_reg <= {NumFq{1'b0}};
      fq_wt_started_reg <= {NumFq{1'b0}};
      for (index = 0; index < NumFq; index = index + 1) begin
        fq_state_reg[index] <= FqCredit;
      end
    end else begin
      fq_busy_reg <= fq_busy_next;
      if (credit_grant) begin
        fq_state_reg[credit_pick[FqW-1:0]] <= FqReq;
      end
      if (fq_req_take) begin
        fq_state_reg[req_sel_reg] <= FqPass;
      end
      if (conv_valid) begin
        fq_state_reg[done_fq] <= FqClosed;
        fq_installed_reg[done_fq] <= mop_installed;
        fq_wt_pending_reg[done_fq] <= conv_write_through;
      end
      if (wt_start) begin
        fq_wt_started_reg[wt_req_fq] <= 1'b1;
      end
      if (wt_done_valid) begin
        fq_wt_pending_reg[wt_done_fq] <= 1'b0;
      end
      for (index = 0; index < NumFq; index = index + 1) begin
        if (fq_data_hit[index]) begin
          fq_data_done_reg[index] <= 1'b1;
        end
      end
      if (alloc_line_valid) begin
        fq_state_reg[fq_first[FqW-1:0]] <= FqCredit;
        fq_data_done_reg[fq_first[FqW-1:0]] <= 1'b0;
        fq_wt_started_reg[fq_first[FqW-1:0]] <= 1'b0;
        fq_wt_pending_reg[fq_first[FqW-1:0]] <= 1'b0;
      end
      if (move_valid) begin
        fq_state_reg[move_slot[FqW-1:0]] <= FqCredit;
        fq_data_done_reg[move_slot[FqW-1:0]] <= 1'b0;
        fq_wt_started_reg[move_slot[FqW-1:0]] <= 1'b0;
        fq_wt_pending_reg[move_slot[FqW-1:0]] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (credit_grant) begin
      fq_wbb_reg[credit_pick[FqW-1:0]]  <= credit_wbb;
      fq_wrec_reg[credit_pick[FqW-1:0]] <= credit_wrec;
    end
    if (alloc_line_valid) begin
      fq_line_reg[fq_first[FqW-1:0]] <= mop_line;
      fq_partid_reg[fq_first[FqW-1:0]] <= mop_partid;
      fq_lb_reg[fq_first[FqW-1:0]] <= alloc_lb;
    end
    if (move_valid) begin
      fq_line_reg[move_slot[FqW-1:0]] <= mshr_line_reg[move_mshr];
      fq_partid_reg[move_slot[FqW-1:0]] <= mshr_partid_reg[move_mshr];
      fq_lb_reg[move_slot[FqW-1:0]] <= mshr_lb_reg[move_mshr];
    end
  end

  // Fill pass selection
  always @(posedge clk) begin
    if (!rst_n) begin
      req_sel_valid_reg <= 1'b0;
      req_sel_reg <= {FqW{1'b0}};
      fq_ok_reg <= 1'b0;
    end else begin
      if (!req_sel_valid_reg || fq_req_take) begin
        req_sel_valid_reg <= req_pick[FqW];
        req_sel_reg <= req_pick[FqW-1:0];
      end
      fq_ok_reg <= !(&fq_busy_next);
    end
  end

  assign mshr_fq_ok = fq_ok_reg;

  // CAM over MSHRs and open or bypassed fill-queue entries. A closed entry
  // whose fill installed matches nothing, the tags answer for it.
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
    for (index = 0; index < NumFq; index = index + 1) begin
      if (fq_busy_reg[index] && !fq_retire_vec[index] && (fq_line_reg[index] == cam_line)
          && !(fq_closed_vec[index] && fq_installed_reg[index])) begin
        cam_hit_comb = 1'b1;
        cam_closed_comb = cam_closed_comb | fq_closed_vec[index];
        cam_lb_comb = cam_lb_comb | fq_lb_reg[index];
      end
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
      cam_tgt_full_reg <= cam_valid && cam_hit_comb && lb_tgt_full[cam_lb_comb];
      cam_lb_reg <= cam_lb_comb;
    end
  end

  assign cam_lb_hit = cam_hit_reg;
  assign cam_lb_idx = cam_lb_reg;
  assign cam_lb_closed = cam_closed_reg;
  assign cam_tgt_full = cam_tgt_full_reg;

  // Target service and retirement
  genvar fq_index;
  generate
    for (fq_index = 0; fq_index < NumFq; fq_index = fq_index + 1) begin : g_fq_out
      assign fq_lb_flat[fq_index*LbW+:LbW] = fq_lb_reg[fq_index];
    end
  endgenerate

  assign fq_serve = fq_closed_vec;
  assign retire_event = |fq_retire_vec;

endmodule
