`include "bll_defs.vh"

// The 8-entry fill queue. An entry starts from an MSHR whose data is complete
// or from a whole-line write, takes a writeback credit, requests its fill
// pass, closes at FILL_DONE and retires once its targets are served and its
// data has gone to the data array or to memory. An entry can be reserved for
// a staged MSHR, and it counts as taken until that MSHR moves in.
module bll_mshr_fq #(
    parameter integer PARTID_W = 5,
    parameter integer NUM_FQ   = `BLL_NUM_FQ,
    parameter integer FQ_IDX_W = `BLL_FQ_IDX_W,
    parameter integer NUM_LB   = `BLL_NUM_LB,
    parameter integer LB_IDX_W = `BLL_LB_IDX_W,
    parameter integer LINE_W   = `BLL_LINE_W
) (
    input wire clk,
    input wire rst_n,

    // CAM query, answered in the same cycle
    input  wire [  LINE_W-1:0] cam_line,
    output reg                 fq_cam_hit,
    output reg                 fq_cam_closed,
    output reg  [LB_IDX_W-1:0] fq_cam_lb,

    // new entries
    input  wire                alloc_line_valid,
    input  wire [  LINE_W-1:0] mop_line,
    input  wire [PARTID_W-1:0] mop_partid,
    input  wire                mop_stash,
    input  wire [LB_IDX_W-1:0] alloc_lb,
    output wire                move_room,
    output wire                move_room_sure,
    output wire                stage_room,
    output wire                stage_room_move,
    input  wire                stage_reserve,
    input  wire                move_reserved,
    input  wire                move_valid,
    input  wire [  LINE_W-1:0] move_line,
    input  wire [PARTID_W-1:0] move_partid,
    input  wire [LB_IDX_W-1:0] move_lb,
    input  wire                move_tracked,

    // FILL_DONE
    input wire                fill_done_valid,
    input wire [LB_IDX_W-1:0] mop_lb,
    input wire                mop_installed,
    input wire                mop_victim_dirty,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [  LINE_W-1:0] mop_victim_line,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [PARTID_W-1:0] mop_victim_partid,
    input wire                fd_dirty,
    input wire                fd_full,
    input wire                fd_err,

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

    // write-through copies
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
    output wire                      mshr_fq_ok,
    output wire                      mshr_fq_force,

    // target service and retirement
    output wire [         NUM_FQ-1:0] fq_serve,
    output wire [NUM_FQ*LB_IDX_W-1:0] fq_lb_flat,
    output wire [         NUM_FQ-1:0] fq_retire,
    input  wire [         NUM_LB-1:0] lb_tgt_empty,
    input  wire                       dt_fill_done_valid,
    input  wire [       LB_IDX_W-1:0] dt_fill_done_lb,
    output wire                       retire_event,

    // walk-end snapshot
    input  wire                mt_snap,
    input  wire                mt_snap_all,
    input  wire [PARTID_W-1:0] mt_snap_partid,
    output wire                fq_waiting,
    output wire                conv_tracked
);

  localparam integer NumFq = NUM_FQ;
  localparam integer FqW = FQ_IDX_W;
  localparam integer LbW = LB_IDX_W;
  localparam integer LineW = LINE_W;
  localparam integer WbbW = `BLL_WBB_IDX_W;
  localparam integer WrecW = `BLL_WREC_IDX_W;

  localparam [1:0] FqCredit = 2'd0;
  localparam [1:0] FqReq = 2'd1;
  localparam [1:0] FqPass = 2'd2;
  localparam [1:0] FqClosed = 2'd3;

  localparam [1:0] ConvReturn = 2'd0;
  localparam [1:0] ConvVictim = 2'd1;
  localparam [1:0] ConvWholeLine = 2'd2;
  localparam [1:0] ConvMerged = 2'd3;

  // Entries
  reg [NumFq-1:0] fq_busy_reg;
  reg [1:0] fq_state_reg[0:NumFq-1];
  reg [LineW-1:0] fq_line_reg[0:NumFq-1];
  reg [PARTID_W-1:0] fq_partid_reg[0:NumFq-1];
  reg [LbW-1:0] fq_lb_reg[0:NumFq-1];
  reg [WbbW-1:0] fq_wbb_reg[0:NumFq-1];
  reg [WrecW-1:0] fq_wrec_reg[0:NumFq-1];
  reg [NumFq-1:0] fq_installed_reg;
  reg [NumFq-1:0] fq_stash_reg;
  reg [NumFq-1:0] fq_data_done_reg;
  reg [NumFq-1:0] fq_wt_pending_reg;
  reg [NumFq-1:0] fq_wt_started_reg;

  reg [NumFq-1:0] fq_busy_next;
  reg [NumFq-1:0] reserved_reg;
  reg [FqW-1:0] reserved_idx_reg;
  reg fq_ok_reg;
  reg stage_room_reg;
  reg stage_room_move_reg;
  reg req_sel_valid_reg;
  reg [FqW-1:0] req_sel_reg;

  // Entry vectors
  reg [NumFq-1:0] fq_closed_vec;
  reg [NumFq-1:0] fq_credit_vec;
  reg [NumFq-1:0] fq_retire_vec;
  reg [NumFq-1:0] fq_fill_done_hit;
  reg [NumFq-1:0] fq_data_hit;
  reg [NumFq-1:0] fq_wt_vec;

  // The lowest request is isolated by one carry chain and encoded with OR
  // trees.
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

  always @(*) begin : b_vectors
    integer index;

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

  // Free entries. A whole-line write takes the first, so an MSHR moving in
  // the same cycle takes the second. A reservation takes the last. A
  // whole-line write is let in only while two entries are free, so one free
  // entry is always enough for a move or a reservation.
  wire [NumFq-1:0] fq_open = ~fq_busy_reg & ~reserved_reg;
  wire [FqW:0] fq_first = first_fq(fq_open);
  wire [FqW:0] fq_second = first_fq(
      fq_open & ~({{(NumFq - 1) {1'b0}}, 1'b1} << fq_first[FqW-1:0])
  );
  reg [NumFq-1:0] fq_open_reversed;
  integer open_index;

  always @(*) begin
    for (open_index = 0; open_index < NumFq; open_index = open_index + 1) begin
      fq_open_reversed[open_index] = fq_open[NumFq-1-open_index];
    end
  end

  // Only the index is used, a reservation is made only when entries are free
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FqW:0] fq_last_reversed = first_fq(fq_open_reversed);
  /* verilator lint_on UNUSEDSIGNAL */
  localparam integer LastFqValue = NUM_FQ - 1;
  localparam [FqW-1:0] LastFq = LastFqValue[FqW-1:0];
  wire [FqW-1:0] fq_last = LastFq - fq_last_reversed[FqW-1:0];
  wire [FqW:0] move_slot = move_reserved ? {1'b1, reserved_idx_reg} :
      (alloc_line_valid ? fq_second : fq_first);

  assign move_room = move_slot[FqW];
  assign move_room_sure = fq_first[FqW];
  assign stage_room = stage_room_reg;
  assign stage_room_move = stage_room_move_reg;

  wire [NumFq-1:0] reserved_kept = move_reserved ? {NumFq{1'b0}} : reserved_reg;
  wire [NumFq-1:0] reserved_next = reserved_kept |
      ({{(NumFq - 1) {1'b0}}, stage_reserve} << fq_last);

  // Writeback credits, one entry a cycle
  wire [FqW:0] credit_pick = first_fq(fq_credit_vec);
  assign credit_req = credit_pick[FqW];

  // FILL_DONE and the fate of the credit
  // Exactly one entry in FqPass holds the buffer, so its fields are gathered
  // with an AND-OR mux on the hit vector rather than through an encoder.
  wire failed_fill = fd_err && !fd_full;
  reg [1:0] conv_kind_comb;
  reg [WbbW-1:0] done_wbb;
  reg [WrecW-1:0] done_wrec;
  reg [LineW-1:0] done_line;
  reg [PARTID_W-1:0] done_partid;
  reg done_tracked;
  reg [NumFq-1:0] fq_wait_now;

  always @(*) begin
    if (mop_installed) begin
      conv_kind_comb = mop_victim_dirty ? ConvVictim : ConvReturn;
    end else if (!fd_dirty) begin
      conv_kind_comb = ConvReturn;
    end else begin
      conv_kind_comb = failed_fill ? ConvMerged : ConvWholeLine;
    end
  end

  always @(*) begin : b_done_fields
    integer index;

    done_wbb = {WbbW{1'b0}};
    done_wrec = {WrecW{1'b0}};
    done_line = {LineW{1'b0}};
    done_partid = {PARTID_W{1'b0}};
    done_tracked = 1'b0;
    for (index = 0; index < NumFq; index = index + 1) begin
      done_wbb = done_wbb | ({WbbW{fq_fill_done_hit[index]}} & fq_wbb_reg[index]);
      done_wrec = done_wrec | ({WrecW{fq_fill_done_hit[index]}} & fq_wrec_reg[index]);
      done_line = done_line | ({LineW{fq_fill_done_hit[index]}} & fq_line_reg[index]);
      done_partid = done_partid | ({PARTID_W{fq_fill_done_hit[index]}} & fq_partid_reg[index]);
      done_tracked = done_tracked || (fq_fill_done_hit[index] && fq_wait_now[index]);
    end
  end

  assign conv_valid = |fq_fill_done_hit;
  assign conv_kind = conv_kind_comb;
  assign conv_wbb = done_wbb;
  assign conv_wrec = done_wrec;
  // The writeback buffer takes the victim line of a ConvVictim itself, after
  // its record compare, because the kind settles late in T4. The victim line
  // input is left unread here.
  assign conv_line = done_line;
  assign conv_partid = (conv_kind_comb == ConvVictim) ? mop_victim_partid : done_partid;
  wire conv_write_through = conv_kind_comb[1];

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
  assign fq_req_stash = fq_stash_reg[req_sel_reg];

  // Entries that reach FqReq this cycle may be chosen for the next one
  always @(*) begin : b_req_candidates
    integer index;

    for (index = 0; index < NumFq; index = index + 1) begin
      fq_req_next_vec[index] = fq_busy_reg[index]
          && ((fq_state_reg[index] == FqReq) || (credit_grant && (credit_pick[FqW-1:0] == index[FqW-1:0])))
          && !(fq_req_take && (req_sel_reg == index[FqW-1:0]));
    end
  end

  // Occupancy for the next cycle
  always @(*) begin
    fq_busy_next = fq_busy_reg & ~fq_retire_vec;
    if (alloc_line_valid) begin
      fq_busy_next[fq_first[FqW-1:0]] = 1'b1;
    end
    if (move_valid) begin
      fq_busy_next[move_slot[FqW-1:0]] = 1'b1;
    end
  end

  // Entry control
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
      for (index = 0; index < NumFq; index = index + 1) begin
        if (fq_fill_done_hit[index]) begin
          fq_state_reg[index] <= FqClosed;
          fq_installed_reg[index] <= mop_installed;
          fq_wt_pending_reg[index] <= conv_write_through;
        end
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
      fq_stash_reg[fq_first[FqW-1:0]] <= mop_stash;
      fq_line_reg[fq_first[FqW-1:0]] <= mop_line;
      fq_partid_reg[fq_first[FqW-1:0]] <= mop_partid;
      fq_lb_reg[fq_first[FqW-1:0]] <= alloc_lb;
    end
    if (move_valid) begin
      fq_stash_reg[move_slot[FqW-1:0]] <= 1'b0;
      fq_line_reg[move_slot[FqW-1:0]] <= move_line;
      fq_partid_reg[move_slot[FqW-1:0]] <= move_partid;
      fq_lb_reg[move_slot[FqW-1:0]] <= move_lb;
    end
  end

  // Nearly full. A reservation counts as a used entry. The new one is added
  // last, because it is decided at the memory port late in the cycle.
  localparam integer FqForceLevel = NUM_FQ - 2;
  localparam integer LineRoomLevel = NUM_FQ - 1;
  localparam integer MoveRoomLevel = NUM_FQ - 2;
  reg fq_force_reg;
  reg [FqW:0] fq_used_base;
  integer fq_entry;

  always @(*) begin
    fq_used_base = {(FqW + 1) {1'b0}};
    for (fq_entry = 0; fq_entry < NumFq; fq_entry = fq_entry + 1) begin
      fq_used_base = fq_used_base + {{FqW{1'b0}}, fq_busy_next[fq_entry] | reserved_kept[fq_entry]};
    end
  end

  wire [FqW:0] fq_used_next = fq_used_base + {{FqW{1'b0}}, stage_reserve};

  // Fill pass selection
  always @(posedge clk) begin
    if (!rst_n) begin
      req_sel_valid_reg <= 1'b0;
      req_sel_reg <= {FqW{1'b0}};
      fq_ok_reg <= 1'b0;
      fq_force_reg <= 1'b0;
      stage_room_reg <= 1'b0;
      stage_room_move_reg <= 1'b0;
      reserved_reg <= {NumFq{1'b0}};
      reserved_idx_reg <= {FqW{1'b0}};
    end else begin
      if (!req_sel_valid_reg || fq_req_take) begin
        req_sel_valid_reg <= req_pick[FqW];
        req_sel_reg <= req_pick[FqW-1:0];
      end
      fq_ok_reg <= (fq_used_next < LineRoomLevel[FqW:0]);
      fq_force_reg <= (fq_used_next >= FqForceLevel[FqW:0]);
      stage_room_reg <= (fq_used_next < NumFq[FqW:0]);
      stage_room_move_reg <= (fq_used_next < MoveRoomLevel[FqW:0]);
      reserved_reg <= reserved_next;
      if (stage_reserve) begin
        reserved_idx_reg <= fq_last;
      end
    end
  end

  assign mshr_fq_ok = fq_ok_reg;
  assign mshr_fq_force = fq_force_reg;

  // CAM over every entry that has not retired. A closed entry matches too,
  // also when its fill installed the line. A hit on that line is answered by
  // the tags first, but a miss after an ECC invalidation or an eviction of the
  // line must not allocate a second entry beside it.
  always @(*) begin : b_cam
    integer index;

    fq_cam_hit = 1'b0;
    fq_cam_closed = 1'b0;
    fq_cam_lb = {LbW{1'b0}};
    for (index = 0; index < NumFq; index = index + 1) begin
      if (fq_busy_reg[index] && !fq_retire_vec[index] && (fq_line_reg[index] == cam_line)) begin
        fq_cam_hit = 1'b1;
        fq_cam_closed = fq_cam_closed | fq_closed_vec[index];
        fq_cam_lb = fq_cam_lb | fq_lb_reg[index];
      end
    end
  end

  // Target service and retirement
  genvar fq_index;
  generate
    for (fq_index = 0; fq_index < NumFq; fq_index = fq_index + 1) begin : g_fq_out
      assign fq_lb_flat[fq_index*LbW+:LbW] = fq_lb_reg[fq_index];
    end
  endgenerate

  assign fq_serve = fq_closed_vec;
  assign fq_retire = fq_retire_vec;
  assign retire_event = |fq_retire_vec;

  // Walk-end snapshot. A moving MSHR brings its own bit along.
  reg [NumFq-1:0] fq_wait_reg;
  reg [NumFq-1:0] fq_wait_next;

  always @(*) begin : b_snapshot
    integer index;

    for (index = 0; index < NumFq; index = index + 1) begin
      fq_wait_now[index] = mt_snap ? (fq_busy_reg[index] &&
          (mt_snap_all || fq_partid_reg[index] == mt_snap_partid)) : fq_wait_reg[index];
    end
    fq_wait_next = fq_wait_now & ~fq_retire_vec;
    if (move_valid) begin
      fq_wait_next[move_slot[FqW-1:0]] = move_tracked;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fq_wait_reg <= {NumFq{1'b0}};
    end else begin
      fq_wait_reg <= fq_wait_next;
    end
  end

  assign fq_waiting   = |fq_wait_reg;
  assign conv_tracked = conv_valid && done_tracked;

endmodule
