`include "bll_defs.vh"

// Tag lookup and serialization point of a slice. Requests from the fill queue,
// the data unit, maintenance and the ingress wait at T0 until their set is
// free in T1 to T4, in the tag write queues and in the partial-write locks,
// then read the tag and SRRIP banks (T1), correct them (T2), compare (T3) and
// are decided in T4. Row updates leave T4 through a write stage into a
// four-entry queue per bank, which takes the bank in cycles no lookup needs.
module bll_tagpipe #(
    parameter integer SET_W       = 11,
    parameter integer PARTID_W    = 5,
    parameter integer NUM_PARTIDS = 1 << PARTID_W
) (
    input  wire clk,
    input  wire rst_n,
    output wire init_done,

    // ingress requests
    input  wire                       ig_req_valid,
    output wire                       ig_req_ready,
    input  wire                       ig_req_write,
    input  wire [    `BLL_LINE_W-1:0] ig_req_line,
    input  wire [       PARTID_W-1:0] ig_req_partid,
    input  wire                       ig_req_stash,
    input  wire [  `BLL_IDSLOT_W-1:0] ig_req_slot,
    input  wire [     `BLL_SEQ_W-1:0] ig_req_seq,
    input  wire [  `BLL_HANDLE_W-1:0] ig_req_handle,
    input  wire [`BLL_LINE_BYTES-1:0] ig_req_mask,
    input  wire [ `BLL_LINE_BITS-1:0] ig_req_wdata,

    // T4 responses to the ingress
    output wire                     tp_rsp_valid,
    output wire                     tp_rsp_write,
    output wire [`BLL_HANDLE_W-1:0] tp_rsp_handle,
    output wire [   `BLL_RSP_W-1:0] tp_rsp_code,

    // fill passes from the fill queue
    input  wire                      fq_req_valid,
    output wire                      fq_req_ready,
    input  wire [ `BLL_LB_IDX_W-1:0] fq_req_lb,
    input  wire [   `BLL_LINE_W-1:0] fq_req_line,
    input  wire [      PARTID_W-1:0] fq_req_partid,
    input  wire [`BLL_WBB_IDX_W-1:0] fq_req_wbb,
    input  wire                      fq_req_dirty,
    input  wire                      fq_req_full,
    input  wire                      fq_req_err,
    input  wire                      fq_req_stash,

    // internal operations from the data unit
    input  wire                     dt_iop_valid,
    output wire                     dt_iop_ready,
    input  wire [   `BLL_IOP_W-1:0] dt_iop_op,
    input  wire [  `BLL_LINE_W-1:0] dt_iop_line,
    input  wire [   `BLL_WAY_W-1:0] dt_iop_way,
    input  wire [`BLL_HANDLE_W-1:0] dt_iop_handle,
    input  wire                     dt_iop_write,

    // internal operations from maintenance
    input  wire                   mt_iop_valid,
    output wire                   mt_iop_ready,
    input  wire [ `BLL_IOP_W-1:0] mt_iop_op,
    input  wire [`BLL_LINE_W-1:0] mt_iop_line,
    input  wire [ `BLL_WAY_W-1:0] mt_iop_way,

    // read-modify-write check results
    input wire                  dt_rmw_valid,
    input wire [     SET_W-1:0] dt_rmw_set,
    input wire [`BLL_WAY_W-1:0] dt_rmw_way,
    input wire                  dt_rmw_bad,

    // MSHR, fill-queue and write-record CAM (query at T2, result at T3)
    output wire                      cam_valid,
    output wire [   `BLL_LINE_W-1:0] cam_line,
    input  wire                      cam_lb_hit,
    input  wire [ `BLL_LB_IDX_W-1:0] cam_lb_idx,
    input  wire                      cam_lb_closed,
    input  wire                      cam_tgt_full,
    input  wire                      cam_wrec_hit,
    input  wire                      cam_wrec_full,
    input  wire [`BLL_WBB_IDX_W-1:0] cam_wrec_wbb,

    // MSHR resource levels
    input wire [   NUM_PARTIDS-1:0] mshr_alloc_ok,
    input wire                      mshr_fq_ok,
    input wire                      mshr_wbb_ok,
    input wire [`BLL_WBB_IDX_W-1:0] mshr_wbb_free,

    // T4 operations to the MSHR unit
    output wire                       mop_valid,
    output wire [     `BLL_MOP_W-1:0] mop_op,
    output wire [    `BLL_LINE_W-1:0] mop_line,
    output wire [       PARTID_W-1:0] mop_partid,
    output wire [  `BLL_LB_IDX_W-1:0] mop_lb,
    output wire [  `BLL_HANDLE_W-1:0] mop_handle,
    output wire [`BLL_LINE_BYTES-1:0] mop_mask,
    output wire [ `BLL_LINE_BITS-1:0] mop_wdata,
    output wire                       mop_copy,
    output wire [ `BLL_WBB_IDX_W-1:0] mop_copy_wbb,
    output wire                       mop_installed,
    output wire [     `BLL_WAY_W-1:0] mop_way,
    output wire [ `BLL_WBB_IDX_W-1:0] mop_wbb,
    output wire                       mop_victim_dirty,
    output wire [    `BLL_LINE_W-1:0] mop_victim_line,
    output wire [       PARTID_W-1:0] mop_victim_partid,

    // T4 operations to the data unit
    input  wire [     `BLL_BANKS-1:0] dt_bank_afull,
    output wire                       dop_valid,
    output wire [     `BLL_DOP_W-1:0] dop_op,
    output wire [          SET_W-1:0] dop_set,
    output wire [     `BLL_WAY_W-1:0] dop_way,
    output wire [    `BLL_LINE_W-1:0] dop_line,
    output wire [       PARTID_W-1:0] dop_partid,
    output wire [  `BLL_HANDLE_W-1:0] dop_handle,
    output wire [`BLL_LINE_BYTES-1:0] dop_mask,
    output wire [ `BLL_LINE_BITS-1:0] dop_wdata,
    output wire                       dop_clean,
    output wire [  `BLL_LB_IDX_W-1:0] dop_lb,
    output wire [ `BLL_WBB_IDX_W-1:0] dop_wbb,
    output wire                       dop_victim_dirty,
    output wire [    `BLL_LINE_W-1:0] dop_victim_line,
    output wire [       PARTID_W-1:0] dop_victim_partid,

    // quota status per PARTID
    input wire [NUM_PARTIDS-1:0] q_at_ceiling,
    input wire [NUM_PARTIDS-1:0] q_over_ceiling,
    input wire [NUM_PARTIDS-1:0] q_over_guarantee,
    input wire [NUM_PARTIDS-1:0] q_alloc_blocked,
    input wire [NUM_PARTIDS-1:0] q_evict_blocked,

    // occupancy and event counters
    output wire                             occ_inc_valid,
    output wire [             PARTID_W-1:0] occ_inc_partid,
    output wire                             occ_dec_valid,
    output wire [             PARTID_W-1:0] occ_dec_partid,
    output wire [         `BLL_NUM_CNT-1:0] ev_valid,
    output wire [`BLL_NUM_CNT*PARTID_W-1:0] ev_partid,
    output wire [          `BLL_LINE_W-1:0] ev_line,

    // error log
    output wire                   err_valid,
    output wire [ `BLL_ERR_W-1:0] err_type,
    output wire [`BLL_LINE_W-1:0] err_line,
    output wire [   PARTID_W-1:0] err_partid,
    output wire [ `BLL_WAY_W-1:0] err_way,
    output wire [            7:0] err_syndrome
);

  localparam integer LINE_W = `BLL_LINE_W;
  localparam integer TAG_W = LINE_W - SET_W;
  localparam integer ROW_W = SET_W - 2;
  localparam integer ROWS = 1 << ROW_W;
  localparam integer WAYS = `BLL_WAYS;
  localparam integer WAY_W = `BLL_WAY_W;
  localparam integer BANKS = `BLL_BANKS;
  localparam integer ENTRY_W = `BLL_TAG_ENTRY_W;
  localparam integer ECC_W = `BLL_TAG_ECC_W;
  localparam integer CODE_W = `BLL_TAG_CODE_W;
  localparam integer ENTRY_ROW_W = WAYS * ENTRY_W;
  localparam integer TAG_ROW_W = WAYS * CODE_W;
  localparam integer RRPV_ROW_W = WAYS * `BLL_RRPV_W;
  localparam integer WQ_DEPTH = `BLL_TAG_WQ_DEPTH;
  localparam integer LOCKS = 8;
  localparam integer VALID_BIT = 30;
  localparam integer LAST_ROW_VALUE = ROWS - 1;
  localparam [ROW_W-1:0] LAST_ROW = LAST_ROW_VALUE[ROW_W-1:0];
  localparam [3:0] WQ_LIMIT = WQ_DEPTH[3:0];
  localparam [4:0] LOCK_LIMIT = LOCKS[4:0];

  // Sources, also the T0 priority order with the ingress last
  localparam integer SOURCES = 5;
  localparam integer SRC_RMW = 0;
  localparam integer SRC_FILL = 1;
  localparam integer SRC_DT = 2;
  localparam integer SRC_MT = 3;
  localparam integer SRC_IG = 4;
  localparam [2:0] CODE_IG = 3'd4;
  localparam [1:0] SHARE_WAIT = 2'd3;

  // Request fields carried from T0 to T4
  localparam integer P_WAY = 0;
  localparam integer P_OP = P_WAY + WAY_W;
  localparam integer P_BAD = P_OP + `BLL_IOP_W;
  localparam integer P_ERR = P_BAD + 1;
  localparam integer P_FULL = P_ERR + 1;
  localparam integer P_DIRTY = P_FULL + 1;
  localparam integer P_WBB = P_DIRTY + 1;
  localparam integer P_LB = P_WBB + `BLL_WBB_IDX_W;
  localparam integer P_PARTIAL = P_LB + `BLL_LB_IDX_W;
  localparam integer P_FULL_LINE = P_PARTIAL + 1;
  localparam integer P_WDATA = P_FULL_LINE + 1;
  localparam integer P_MASK = P_WDATA + `BLL_LINE_BITS;
  localparam integer P_HANDLE = P_MASK + `BLL_LINE_BYTES;
  localparam integer P_SEQ = P_HANDLE + `BLL_HANDLE_W;
  localparam integer P_SLOT = P_SEQ + `BLL_SEQ_W;
  localparam integer P_WRITE = P_SLOT + `BLL_IDSLOT_W;
  localparam integer P_PARTID = P_WRITE + 1;
  localparam integer P_LINE = P_PARTID + PARTID_W;
  localparam integer P_SRC = P_LINE + LINE_W;
  localparam integer PAYLOAD_W = P_SRC + 3;

  localparam integer IG_HOLD_W = 1 + LINE_W + PARTID_W + `BLL_IDSLOT_W + `BLL_SEQ_W +
      `BLL_HANDLE_W + `BLL_LINE_BYTES + `BLL_LINE_BITS;
  localparam integer FILL_HOLD_W = `BLL_LB_IDX_W + LINE_W + PARTID_W + `BLL_WBB_IDX_W + 3;
  localparam integer DT_HOLD_W = `BLL_IOP_W + LINE_W + WAY_W + `BLL_HANDLE_W + 1;
  localparam integer MT_HOLD_W = `BLL_IOP_W + LINE_W + WAY_W;

  // Init walk
  reg init_active_reg;
  reg init_done_reg;
  reg [ROW_W-1:0] init_row_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_active_reg <= 1'b1;
      init_done_reg <= 1'b0;
      init_row_reg <= {ROW_W{1'b0}};
    end else if (init_active_reg) begin
      init_row_reg <= init_row_reg + 1'b1;
      if (init_row_reg == LAST_ROW) begin
        init_active_reg <= 1'b0;
        init_done_reg   <= 1'b1;
      end
    end
  end

  assign init_done = init_done_reg;

  // T0 holders
  wire ig_hold_ready;
  wire ig_hold_valid;
  wire [IG_HOLD_W-1:0] ig_hold;
  wire fill_hold_ready;
  wire fill_hold_valid;
  wire [FILL_HOLD_W-1:0] fill_hold;
  wire dt_hold_ready;
  wire dt_hold_valid;
  wire [DT_HOLD_W-1:0] dt_hold;
  wire mt_hold_ready;
  wire mt_hold_valid;
  wire [MT_HOLD_W-1:0] mt_hold;
  wire [SOURCES-1:0] grant;

  assign ig_req_ready = ig_hold_ready && init_done_reg;
  assign fq_req_ready = fill_hold_ready && init_done_reg;
  assign dt_iop_ready = dt_hold_ready && init_done_reg;
  assign mt_iop_ready = mt_hold_ready && init_done_reg;

  bll_skid #(
      .WIDTH(IG_HOLD_W)
  ) u_ig_hold (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(ig_req_valid && init_done_reg),
      .s_ready(ig_hold_ready),
      .s_data({
        ig_req_line,
        ig_req_partid,
        ig_req_write,
        ig_req_slot,
        ig_req_seq,
        ig_req_handle,
        ig_req_mask,
        ig_req_wdata
      }),
      .m_valid(ig_hold_valid),
      .m_ready(grant[SRC_IG]),
      .m_data(ig_hold)
  );

  bll_skid #(
      .WIDTH(FILL_HOLD_W)
  ) u_fill_hold (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(fq_req_valid && init_done_reg),
      .s_ready(fill_hold_ready),
      .s_data({
        fq_req_lb, fq_req_line, fq_req_partid, fq_req_wbb, fq_req_dirty, fq_req_full, fq_req_err
      }),
      .m_valid(fill_hold_valid),
      .m_ready(grant[SRC_FILL]),
      .m_data(fill_hold)
  );

  bll_skid #(
      .WIDTH(DT_HOLD_W)
  ) u_dt_hold (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(dt_iop_valid && init_done_reg),
      .s_ready(dt_hold_ready),
      .s_data({dt_iop_op, dt_iop_line, dt_iop_way, dt_iop_handle, dt_iop_write}),
      .m_valid(dt_hold_valid),
      .m_ready(grant[SRC_DT]),
      .m_data(dt_hold)
  );

  bll_skid #(
      .WIDTH(MT_HOLD_W)
  ) u_mt_hold (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(mt_iop_valid && init_done_reg),
      .s_ready(mt_hold_ready),
      .s_data({mt_iop_op, mt_iop_line, mt_iop_way}),
      .m_valid(mt_hold_valid),
      .m_ready(grant[SRC_MT]),
      .m_data(mt_hold)
  );

  // Stashing is not built in this release, so both hints are dropped here
  wire unused_stash = ig_req_stash | fq_req_stash;

  // Partial-write locks
  wire lock_alloc;
  wire lock_ready_valid;
  wire [LINE_W-1:0] lock_ready_line;
  wire [WAY_W-1:0] lock_ready_way;
  wire [PARTID_W-1:0] lock_ready_partid;
  wire [`BLL_HANDLE_W-1:0] lock_ready_handle;
  wire [`BLL_IDSLOT_W-1:0] lock_ready_slot;
  wire [`BLL_SEQ_W-1:0] lock_ready_seq;
  wire lock_ready_bad;
  wire [LOCKS-1:0] lock_valid;
  wire [LOCKS*SET_W-1:0] lock_set;
  wire [3:0] lock_count;
  reg [PAYLOAD_W-1:0] t4_payload_reg;
  reg [WAY_W-1:0] t4_hit_way_reg;

  bll_tagpipe_locks #(
      .SET_W(SET_W),
      .PARTID_W(PARTID_W),
      .LOCKS(LOCKS)
  ) u_locks (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(lock_alloc),
      .alloc_way(t4_hit_way_reg),
      .alloc_line(t4_payload_reg[P_LINE+:LINE_W]),
      .alloc_partid(t4_payload_reg[P_PARTID+:PARTID_W]),
      .alloc_handle(t4_payload_reg[P_HANDLE+:`BLL_HANDLE_W]),
      .alloc_slot(t4_payload_reg[P_SLOT+:`BLL_IDSLOT_W]),
      .alloc_seq(t4_payload_reg[P_SEQ+:`BLL_SEQ_W]),
      .rmw_valid(dt_rmw_valid),
      .rmw_set(dt_rmw_set),
      .rmw_bad(dt_rmw_bad),
      .ready_valid(lock_ready_valid),
      .ready_line(lock_ready_line),
      .ready_way(lock_ready_way),
      .ready_partid(lock_ready_partid),
      .ready_handle(lock_ready_handle),
      .ready_slot(lock_ready_slot),
      .ready_seq(lock_ready_seq),
      .ready_bad(lock_ready_bad),
      .take(grant[SRC_RMW]),
      .lock_valid(lock_valid),
      .lock_set(lock_set),
      .count(lock_count)
  );

  // A lock is found by its set alone, and the way of the result is not needed
  wire [WAY_W-1:0] unused_rmw_way = dt_rmw_way;

  // Candidate requests at T0
  reg [`BLL_LINE_BYTES/8-1:0] word_partial;
  integer word;

  always @(*) begin
    for (word = 0; word < `BLL_LINE_BYTES / 8; word = word + 1) begin
      word_partial[word] = (ig_hold[`BLL_LINE_BITS+8*word+:8] != 8'h00) &&
          (ig_hold[`BLL_LINE_BITS+8*word+:8] != 8'hff);
    end
  end

  wire ig_write = ig_hold[`BLL_LINE_BITS+`BLL_LINE_BYTES+`BLL_HANDLE_W+`BLL_SEQ_W+`BLL_IDSLOT_W];
  wire ig_partial = ig_write && |word_partial;
  wire ig_full_line = &ig_hold[`BLL_LINE_BITS+:`BLL_LINE_BYTES];
  wire [SOURCES*PAYLOAD_W-1:0] candidate;
  wire [SOURCES-1:0] candidate_valid = {
    ig_hold_valid, mt_hold_valid, dt_hold_valid, fill_hold_valid, lock_ready_valid
  };

  assign candidate[SRC_RMW*PAYLOAD_W+:PAYLOAD_W] = {
    3'd0,
    lock_ready_line,
    lock_ready_partid,
    1'b1,
    lock_ready_slot,
    lock_ready_seq,
    lock_ready_handle,
    {`BLL_LINE_BYTES{1'b0}},
    {`BLL_LINE_BITS{1'b0}},
    2'b00,
    {`BLL_LB_IDX_W{1'b0}},
    {`BLL_WBB_IDX_W{1'b0}},
    3'b000,
    lock_ready_bad,
    {`BLL_IOP_W{1'b0}},
    lock_ready_way
  };
  assign candidate[SRC_FILL*PAYLOAD_W+:PAYLOAD_W] = {
    3'd1,
    fill_hold[FILL_HOLD_W-`BLL_LB_IDX_W-1-:LINE_W],
    fill_hold[`BLL_WBB_IDX_W+3+:PARTID_W],
    1'b0,
    {`BLL_IDSLOT_W{1'b0}},
    {`BLL_SEQ_W{1'b0}},
    {`BLL_HANDLE_W{1'b0}},
    {`BLL_LINE_BYTES{1'b0}},
    {`BLL_LINE_BITS{1'b0}},
    2'b00,
    fill_hold[FILL_HOLD_W-1-:`BLL_LB_IDX_W],
    fill_hold[3+:`BLL_WBB_IDX_W],
    fill_hold[2:0],
    1'b0,
    {`BLL_IOP_W{1'b0}},
    {WAY_W{1'b0}}
  };
  assign candidate[SRC_DT*PAYLOAD_W+:PAYLOAD_W] = {
    3'd2,
    dt_hold[DT_HOLD_W-`BLL_IOP_W-1-:LINE_W],
    {PARTID_W{1'b0}},
    dt_hold[0],
    {`BLL_IDSLOT_W{1'b0}},
    {`BLL_SEQ_W{1'b0}},
    dt_hold[1+:`BLL_HANDLE_W],
    {`BLL_LINE_BYTES{1'b0}},
    {`BLL_LINE_BITS{1'b0}},
    2'b00,
    {`BLL_LB_IDX_W{1'b0}},
    {`BLL_WBB_IDX_W{1'b0}},
    4'b0000,
    dt_hold[DT_HOLD_W-1-:`BLL_IOP_W],
    dt_hold[1+`BLL_HANDLE_W+:WAY_W]
  };
  assign candidate[SRC_MT*PAYLOAD_W+:PAYLOAD_W] = {
    3'd3,
    mt_hold[MT_HOLD_W-`BLL_IOP_W-1-:LINE_W],
    {PARTID_W{1'b0}},
    1'b0,
    {`BLL_IDSLOT_W{1'b0}},
    {`BLL_SEQ_W{1'b0}},
    {`BLL_HANDLE_W{1'b0}},
    {`BLL_LINE_BYTES{1'b0}},
    {`BLL_LINE_BITS{1'b0}},
    2'b00,
    {`BLL_LB_IDX_W{1'b0}},
    {`BLL_WBB_IDX_W{1'b0}},
    4'b0000,
    mt_hold[MT_HOLD_W-1-:`BLL_IOP_W],
    mt_hold[WAY_W-1:0]
  };
  assign candidate[SRC_IG*PAYLOAD_W+:PAYLOAD_W] = {
    3'd4,
    ig_hold,
    ig_full_line,
    ig_partial,
    {`BLL_LB_IDX_W{1'b0}},
    {`BLL_WBB_IDX_W{1'b0}},
    4'b0000,
    {`BLL_IOP_W{1'b0}},
    {WAY_W{1'b0}}
  };

  // Pipeline registers
  reg t1_valid_reg;
  reg [PAYLOAD_W-1:0] t1_payload_reg;
  reg t2_valid_reg;
  reg [PAYLOAD_W-1:0] t2_payload_reg;
  reg [TAG_ROW_W-1:0] t2_tag_row_reg;
  reg [RRPV_ROW_W-1:0] t2_rrpv_row_reg;
  reg t3_valid_reg;
  reg [PAYLOAD_W-1:0] t3_payload_reg;
  reg [ENTRY_ROW_W-1:0] t3_entries_reg;
  reg [RRPV_ROW_W-1:0] t3_rrpv_row_reg;
  reg [WAYS-1:0] t3_fatal_reg;
  reg [WAYS-1:0] t3_corr_reg;
  reg [WAYS*ECC_W-1:0] t3_syndrome_reg;
  reg t4_valid_reg;
  reg [ENTRY_ROW_W-1:0] t4_entries_reg;
  reg [RRPV_ROW_W-1:0] t4_rrpv_row_reg;
  reg t4_hit_reg;
  reg [WAYS-1:0] t4_own_mask_reg;
  reg [WAYS-1:0] t4_over_ceiling_mask_reg;
  reg [WAYS-1:0] t4_over_guarantee_mask_reg;
  reg t4_own_only_reg;
  reg t4_row_err_reg;
  reg t4_err_fatal_reg;
  reg [WAY_W-1:0] t4_err_way_reg;
  reg [ECC_W-1:0] t4_err_syndrome_reg;
  reg t4_cam_lb_hit_reg;
  reg [`BLL_LB_IDX_W-1:0] t4_cam_lb_idx_reg;
  reg t4_cam_lb_closed_reg;
  reg t4_cam_tgt_full_reg;
  reg t4_cam_wrec_hit_reg;
  reg t4_cam_wrec_full_reg;
  reg [`BLL_WBB_IDX_W-1:0] t4_cam_wrec_wbb_reg;
  reg wr_valid_reg;
  reg [SET_W-1:0] wr_set_reg;
  wire row_write;
  wire [ENTRY_ROW_W-1:0] entries_next;
  wire [RRPV_ROW_W-1:0] rrpv_next;
  reg [ENTRY_ROW_W-1:0] wr_entries_reg;
  reg [RRPV_ROW_W-1:0] wr_rrpv_row_reg;

  wire [SET_W-1:0] t1_set = t1_payload_reg[P_LINE+:SET_W];
  wire [SET_W-1:0] t2_set = t2_payload_reg[P_LINE+:SET_W];
  wire [SET_W-1:0] t3_set = t3_payload_reg[P_LINE+:SET_W];
  wire [SET_W-1:0] t4_set = t4_payload_reg[P_LINE+:SET_W];
  wire [2:0] t4_src = t4_payload_reg[P_SRC+:3];
  wire t4_partial = t4_payload_reg[P_PARTIAL];

  // Same-set interlock and bank credits
  wire [BANKS*WQ_DEPTH-1:0] slot_valid_all;
  wire [BANKS*WQ_DEPTH*SET_W-1:0] slot_set_all;
  wire [BANKS*3-1:0] wq_count_all;
  wire [BANKS-1:0] wq_force;
  reg [SOURCES-1:0] pipe_busy;
  reg [SOURCES-1:0] queue_busy;
  reg [SOURCES-1:0] lock_busy;
  reg [SOURCES-1:0] eligible;
  reg [BANKS*WQ_DEPTH-1:0] slot_needed;
  reg [BANKS-1:0] credit_ok;
  reg [2:0] inflight;
  reg [SET_W-1:0] source_set;
  reg [4:0] locks_claimed;
  reg [3:0] lock_reserved_reg;
  integer source;
  integer slot;
  integer bank_index;

  always @(*) begin
    for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin
      inflight = {2'd0, t1_valid_reg && (t1_set[1:0] == bank_index[1:0])} +
          {2'd0, t2_valid_reg && (t2_set[1:0] == bank_index[1:0])} +
          {2'd0, t3_valid_reg && (t3_set[1:0] == bank_index[1:0])} +
          {2'd0, t4_valid_reg && (t4_set[1:0] == bank_index[1:0])} +
          {2'd0, wr_valid_reg && (wr_set_reg[1:0] == bank_index[1:0])};
      credit_ok[bank_index] = ({1'b0, wq_count_all[bank_index*3+:3]} + {1'b0, inflight}) < WQ_LIMIT;
    end

    locks_claimed = {1'b0, lock_count} + {1'b0, lock_reserved_reg};
    slot_needed   = {BANKS * WQ_DEPTH{1'b0}};
    for (source = 0; source < SOURCES; source = source + 1) begin
      source_set = candidate[source*PAYLOAD_W+P_LINE+:SET_W];
      pipe_busy[source] = (t1_valid_reg && (t1_set == source_set)) ||
          (t2_valid_reg && (t2_set == source_set)) || (t3_valid_reg && (t3_set == source_set)) ||
          (t4_valid_reg && (t4_set == source_set)) || (wr_valid_reg && (wr_set_reg == source_set));
      queue_busy[source] = 1'b0;
      for (slot = 0; slot < BANKS * WQ_DEPTH; slot = slot + 1) begin
        if (slot_valid_all[slot] && (slot_set_all[slot*SET_W+:SET_W] == source_set)) begin
          queue_busy[source] = 1'b1;
          if (candidate_valid[source]) begin
            slot_needed[slot] = 1'b1;
          end
        end
      end
      lock_busy[source] = 1'b0;
      for (slot = 0; slot < LOCKS; slot = slot + 1) begin
        if (lock_valid[slot] && (lock_set[slot*SET_W+:SET_W] == source_set)) begin
          lock_busy[source] = 1'b1;
        end
      end
      eligible[source] = candidate_valid[source] && !pipe_busy[source] && !queue_busy[source] &&
          !wq_force[source_set[1:0]] && credit_ok[source_set[1:0]];
    end

    // The lock pass owns its set, data operations need room in the data bank,
    // and a partial write needs a lock it may take at T4
    for (source = SRC_FILL; source < SOURCES; source = source + 1) begin
      if (lock_busy[source]) begin
        eligible[source] = 1'b0;
      end
    end
    if (dt_bank_afull[candidate[SRC_FILL*PAYLOAD_W+P_LINE+:2]]) begin
      eligible[SRC_FILL] = 1'b0;
    end
    if (dt_bank_afull[candidate[SRC_IG*PAYLOAD_W+P_LINE+:2]] ||
        (ig_partial && (locks_claimed >= LOCK_LIMIT))) begin
      eligible[SRC_IG] = 1'b0;
    end
  end

  // Fixed priority, and the ingress goes first after three lost cycles
  reg [1:0] ig_wait_reg;
  reg [SOURCES-1:0] grant_value;
  reg [PAYLOAD_W-1:0] grant_payload;
  integer pick;

  always @(*) begin
    grant_value = {SOURCES{1'b0}};
    if ((ig_wait_reg == SHARE_WAIT) && eligible[SRC_IG]) begin
      grant_value[SRC_IG] = 1'b1;
    end else begin
      for (pick = SOURCES - 1; pick >= 0; pick = pick - 1) begin
        if (eligible[pick]) begin
          grant_value = {SOURCES{1'b0}};
          grant_value[pick] = 1'b1;
        end
      end
    end
    grant_payload = {PAYLOAD_W{1'b0}};
    for (pick = 0; pick < SOURCES; pick = pick + 1) begin
      if (grant_value[pick]) begin
        grant_payload = grant_payload | candidate[pick*PAYLOAD_W+:PAYLOAD_W];
      end
    end
  end

  assign grant = grant_value;
  wire any_grant = |grant_value;
  wire [SET_W-1:0] grant_set = grant_payload[P_LINE+:SET_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      ig_wait_reg <= 2'd0;
      lock_reserved_reg <= 4'd0;
    end else begin
      if (grant_value[SRC_IG]) begin
        ig_wait_reg <= 2'd0;
      end else if (eligible[SRC_IG] && (ig_wait_reg != SHARE_WAIT)) begin
        ig_wait_reg <= ig_wait_reg + 2'd1;
      end
      lock_reserved_reg <= lock_reserved_reg + {3'd0, grant_value[SRC_IG] && ig_partial} -
          {3'd0, t4_valid_reg && (t4_src == CODE_IG) && t4_partial};
    end
  end

  // Tag and SRRIP banks
  wire [BANKS*TAG_ROW_W-1:0] tag_rdata_all;
  wire [BANKS*RRPV_ROW_W-1:0] rrpv_rdata_all;
  wire [TAG_ROW_W-1:0] wr_tag_row;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire lookup_here = any_grant && (grant_set[1:0] == bank);
      wire push_here = wr_valid_reg && (wr_set_reg[1:0] == bank);
      wire write_go;
      wire [ROW_W-1:0] write_row;
      wire [TAG_ROW_W-1:0] write_tag_row;
      wire [RRPV_ROW_W-1:0] write_rrpv_row;

      bll_tagpipe_wq #(
          .SET_W(SET_W),
          .TAG_ROW_W(TAG_ROW_W),
          .RRPV_ROW_W(RRPV_ROW_W)
      ) u_write_queue (
          .clk(clk),
          .rst_n(rst_n),
          .push_valid(push_here),
          .push_set(wr_set_reg),
          .push_tag_row(wr_tag_row),
          .push_rrpv_row(wr_rrpv_row_reg),
          .needed(slot_needed[bank*WQ_DEPTH+:WQ_DEPTH]),
          .lookup_busy(lookup_here),
          .force_write(wq_force[bank]),
          .write_go(write_go),
          .write_row(write_row),
          .write_tag_row(write_tag_row),
          .write_rrpv_row(write_rrpv_row),
          .slot_valid(slot_valid_all[bank*WQ_DEPTH+:WQ_DEPTH]),
          .slot_set(slot_set_all[bank*WQ_DEPTH*SET_W+:WQ_DEPTH*SET_W]),
          .count(wq_count_all[bank*3+:3])
      );

      // The init walk clears one row a cycle in every bank
      wire ram_en = init_active_reg || write_go || lookup_here;
      wire ram_we = init_active_reg || write_go;
      wire [ROW_W-1:0] ram_addr = init_active_reg ? init_row_reg :
          (write_go ? write_row : grant_set[SET_W-1:2]);

      bll_ram_sp #(
          .DEPTH(ROWS),
          .WIDTH(TAG_ROW_W)
      ) u_tag_ram (
          .clk(clk),
          .en(ram_en),
          .we(ram_we),
          .addr(ram_addr),
          .wdata(init_active_reg ? {TAG_ROW_W{1'b0}} : write_tag_row),
          .rdata(tag_rdata_all[bank*TAG_ROW_W+:TAG_ROW_W])
      );

      bll_ram_sp #(
          .DEPTH(ROWS),
          .WIDTH(RRPV_ROW_W)
      ) u_rrpv_ram (
          .clk(clk),
          .en(ram_en),
          .we(ram_we),
          .addr(ram_addr),
          .wdata(init_active_reg ? {RRPV_ROW_W{1'b0}} : write_rrpv_row),
          .rdata(rrpv_rdata_all[bank*RRPV_ROW_W+:RRPV_ROW_W])
      );
    end
  endgenerate

  // T2 correction of all 16 ways
  wire [ENTRY_ROW_W-1:0] t2_entries;
  wire [WAYS-1:0] t2_fatal;
  wire [WAYS-1:0] t2_corr;
  wire [WAYS*ECC_W-1:0] t2_syndromes;

  genvar way;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_decode
      wire [ENTRY_W-1:0] corrected;

      bll_secded_dec #(
          .DATA_W(ENTRY_W)
      ) u_dec (
          .data(t2_tag_row_reg[way*CODE_W+:ENTRY_W]),
          .check(t2_tag_row_reg[way*CODE_W+ENTRY_W+:ECC_W]),
          .corrected_data(corrected),
          .syndrome(t2_syndromes[way*ECC_W+:ECC_W]),
          .single_error(t2_corr[way]),
          .double_error(t2_fatal[way])
      );

      // An uncorrectable entry reads as an invalid way from here on
      assign t2_entries[way*ENTRY_W+:ENTRY_W] = t2_fatal[way] ? {ENTRY_W{1'b0}} : corrected;
    end
  endgenerate

  assign cam_valid = t2_valid_reg && (t2_payload_reg[P_SRC+:3] == CODE_IG);
  assign cam_line  = t2_payload_reg[P_LINE+:LINE_W];

  // T3 compare and quota flags per way
  wire [TAG_W-1:0] t3_tag = t3_payload_reg[P_LINE+SET_W+:TAG_W];
  wire [PARTID_W-1:0] t3_partid = t3_payload_reg[P_PARTID+:PARTID_W];
  reg [WAYS-1:0] t3_hit_mask;
  reg [WAYS-1:0] t3_own_mask;
  reg [WAYS-1:0] t3_over_ceiling_mask;
  reg [WAYS-1:0] t3_over_guarantee_mask;
  reg [WAY_W-1:0] t3_hit_way;
  reg [WAY_W-1:0] t3_err_way;
  reg [ENTRY_W-1:0] t3_entry;
  reg [PARTID_W-1:0] t3_owner;
  integer index;

  always @(*) begin
    t3_hit_way = {WAY_W{1'b0}};
    t3_err_way = {WAY_W{1'b0}};
    for (index = WAYS - 1; index >= 0; index = index - 1) begin
      t3_entry = t3_entries_reg[index*ENTRY_W+:ENTRY_W];
      t3_owner = t3_entry[TAG_W+:PARTID_W];
      t3_hit_mask[index] = t3_entry[VALID_BIT] && (t3_entry[TAG_W-1:0] == t3_tag);
      t3_own_mask[index] = t3_entry[VALID_BIT] && (t3_owner == t3_partid);
      t3_over_ceiling_mask[index] = t3_entry[VALID_BIT] && q_over_ceiling[t3_owner] &&
          !q_evict_blocked[t3_owner];
      t3_over_guarantee_mask[index] = t3_entry[VALID_BIT] && q_over_guarantee[t3_owner] &&
          !q_evict_blocked[t3_owner];
      if (t3_hit_mask[index]) begin
        t3_hit_way = index[WAY_W-1:0];
      end
      if (t3_corr_reg[index] && !(|t3_fatal_reg)) begin
        t3_err_way = index[WAY_W-1:0];
      end
    end
    for (index = WAYS - 1; index >= 0; index = index - 1) begin
      if (t3_fatal_reg[index]) begin
        t3_err_way = index[WAY_W-1:0];
      end
    end
  end

  // Stage registers
  always @(posedge clk) begin
    if (!rst_n) begin
      t1_valid_reg <= 1'b0;
      t2_valid_reg <= 1'b0;
      t3_valid_reg <= 1'b0;
      t4_valid_reg <= 1'b0;
      wr_valid_reg <= 1'b0;
    end else begin
      t1_valid_reg <= any_grant;
      t2_valid_reg <= t1_valid_reg;
      t3_valid_reg <= t2_valid_reg;
      t4_valid_reg <= t3_valid_reg;
      wr_valid_reg <= row_write;
    end
  end

  always @(posedge clk) begin
    t1_payload_reg <= grant_payload;

    t2_payload_reg <= t1_payload_reg;
    t2_tag_row_reg <= tag_rdata_all[t1_set[1:0]*TAG_ROW_W+:TAG_ROW_W];
    t2_rrpv_row_reg <= rrpv_rdata_all[t1_set[1:0]*RRPV_ROW_W+:RRPV_ROW_W];

    t3_payload_reg <= t2_payload_reg;
    t3_entries_reg <= t2_entries;
    t3_rrpv_row_reg <= t2_rrpv_row_reg;
    t3_fatal_reg <= t2_fatal;
    t3_corr_reg <= t2_corr;
    t3_syndrome_reg <= t2_syndromes;

    t4_payload_reg <= t3_payload_reg;
    t4_entries_reg <= t3_entries_reg;
    t4_rrpv_row_reg <= t3_rrpv_row_reg;
    t4_hit_reg <= |t3_hit_mask;
    t4_hit_way_reg <= t3_hit_way;
    t4_own_mask_reg <= t3_own_mask;
    t4_over_ceiling_mask_reg <= t3_over_ceiling_mask;
    t4_over_guarantee_mask_reg <= t3_over_guarantee_mask;
    t4_own_only_reg <= q_at_ceiling[t3_partid] || q_alloc_blocked[t3_partid];
    t4_row_err_reg <= |{t3_fatal_reg, t3_corr_reg};
    t4_err_fatal_reg <= |t3_fatal_reg;
    t4_err_way_reg <= t3_err_way;
    t4_err_syndrome_reg <= t3_syndrome_reg[t3_err_way*ECC_W+:ECC_W];
    t4_cam_lb_hit_reg <= cam_lb_hit;
    t4_cam_lb_idx_reg <= cam_lb_idx;
    t4_cam_lb_closed_reg <= cam_lb_closed;
    t4_cam_tgt_full_reg <= cam_tgt_full;
    t4_cam_wrec_hit_reg <= cam_wrec_hit;
    t4_cam_wrec_full_reg <= cam_wrec_full;
    t4_cam_wrec_wbb_reg <= cam_wrec_wbb;

    wr_set_reg <= t4_set;
    wr_entries_reg <= entries_next;
    wr_rrpv_row_reg <= rrpv_next;
  end

  // T4 decision
  wire [WAY_W-1:0] victim_way;
  wire [`BLL_RSP_W-1:0] rsp_code;
  wire rsp_valid;
  wire decide_mop_valid;
  wire decide_dop_valid;

  bll_tagpipe_decide #(
      .SET_W(SET_W),
      .PARTID_W(PARTID_W),
      .NUM_PARTIDS(NUM_PARTIDS)
  ) u_decide (
      .clk(clk),
      .rst_n(rst_n),
      .t4_valid(t4_valid_reg),
      .t4_src(t4_src),
      .t4_line(t4_payload_reg[P_LINE+:LINE_W]),
      .t4_partid(t4_payload_reg[P_PARTID+:PARTID_W]),
      .t4_write(t4_payload_reg[P_WRITE]),
      .t4_slot(t4_payload_reg[P_SLOT+:`BLL_IDSLOT_W]),
      .t4_seq(t4_payload_reg[P_SEQ+:`BLL_SEQ_W]),
      .t4_handle(t4_payload_reg[P_HANDLE+:`BLL_HANDLE_W]),
      .t4_partial(t4_partial),
      .t4_full_line(t4_payload_reg[P_FULL_LINE]),
      .t4_lb(t4_payload_reg[P_LB+:`BLL_LB_IDX_W]),
      .t4_fill_dirty(t4_payload_reg[P_DIRTY]),
      .t4_fill_full(t4_payload_reg[P_FULL]),
      .t4_fill_err(t4_payload_reg[P_ERR]),
      .t4_rmw_bad(t4_payload_reg[P_BAD]),
      .t4_op(t4_payload_reg[P_OP+:`BLL_IOP_W]),
      .t4_way(t4_payload_reg[P_WAY+:WAY_W]),
      .t4_entries(t4_entries_reg),
      .t4_rrpv(t4_rrpv_row_reg),
      .t4_hit(t4_hit_reg),
      .t4_hit_way(t4_hit_way_reg),
      .t4_own_mask(t4_own_mask_reg),
      .t4_over_ceiling_mask(t4_over_ceiling_mask_reg),
      .t4_over_guarantee_mask(t4_over_guarantee_mask_reg),
      .t4_own_only(t4_own_only_reg),
      .t4_row_err(t4_row_err_reg),
      .t4_err_fatal(t4_err_fatal_reg),
      .t4_cam_lb_hit(t4_cam_lb_hit_reg),
      .t4_cam_lb_idx(t4_cam_lb_idx_reg),
      .t4_cam_lb_closed(t4_cam_lb_closed_reg),
      .t4_cam_tgt_full(t4_cam_tgt_full_reg),
      .t4_cam_wrec_hit(t4_cam_wrec_hit_reg),
      .t4_cam_wrec_full(t4_cam_wrec_full_reg),
      .mshr_alloc_ok(mshr_alloc_ok),
      .mshr_fq_ok(mshr_fq_ok),
      .mshr_wbb_ok(mshr_wbb_ok),
      .rsp_valid(rsp_valid),
      .rsp_code(rsp_code),
      .rsp_write(tp_rsp_write),
      .rsp_handle(tp_rsp_handle),
      .mop_valid(decide_mop_valid),
      .mop_op(mop_op),
      .mop_lb(mop_lb),
      .mop_copy(mop_copy),
      .mop_installed(mop_installed),
      .mop_victim_dirty(mop_victim_dirty),
      .victim_way(victim_way),
      .victim_line(mop_victim_line),
      .victim_partid(mop_victim_partid),
      .dop_valid(decide_dop_valid),
      .dop_op(dop_op),
      .dop_way(dop_way),
      .dop_partid(dop_partid),
      .dop_clean(dop_clean),
      .occ_inc_valid(occ_inc_valid),
      .occ_dec_valid(occ_dec_valid),
      .occ_dec_partid(occ_dec_partid),
      .ev_valid(ev_valid),
      .ev_partid(ev_partid),
      .err_valid(err_valid),
      .err_type(err_type),
      .row_write(row_write),
      .entries_next(entries_next),
      .rrpv_next(rrpv_next),
      .lock_alloc(lock_alloc)
  );

  // T4 outputs
  assign tp_rsp_valid = rsp_valid;
  assign tp_rsp_code = rsp_code;

  assign mop_valid = decide_mop_valid;
  assign mop_line = t4_payload_reg[P_LINE+:LINE_W];
  assign mop_partid = t4_payload_reg[P_PARTID+:PARTID_W];
  assign mop_handle = t4_payload_reg[P_HANDLE+:`BLL_HANDLE_W];
  assign mop_mask = t4_payload_reg[P_MASK+:`BLL_LINE_BYTES];
  assign mop_wdata = t4_payload_reg[P_WDATA+:`BLL_LINE_BITS];
  assign mop_copy_wbb = t4_cam_wrec_wbb_reg;
  assign mop_way = victim_way;
  assign mop_wbb = t4_payload_reg[P_WBB+:`BLL_WBB_IDX_W];

  assign dop_valid = decide_dop_valid;
  assign dop_set = t4_set;
  assign dop_line = t4_payload_reg[P_LINE+:LINE_W];
  assign dop_handle = t4_payload_reg[P_HANDLE+:`BLL_HANDLE_W];
  assign dop_mask = t4_payload_reg[P_MASK+:`BLL_LINE_BYTES];
  assign dop_wdata = t4_payload_reg[P_WDATA+:`BLL_LINE_BITS];
  assign dop_lb = t4_payload_reg[P_LB+:`BLL_LB_IDX_W];
  assign dop_wbb = t4_payload_reg[P_WBB+:`BLL_WBB_IDX_W];
  assign dop_victim_dirty = mop_victim_dirty;
  assign dop_victim_line = mop_victim_line;
  assign dop_victim_partid = mop_victim_partid;

  assign occ_inc_partid = t4_payload_reg[P_PARTID+:PARTID_W];
  assign ev_line = t4_payload_reg[P_LINE+:LINE_W];

  assign err_line = t4_payload_reg[P_LINE+:LINE_W];
  assign err_partid = t4_payload_reg[P_PARTID+:PARTID_W];
  assign err_way = t4_err_way_reg;
  assign err_syndrome = {1'b0, t4_err_syndrome_reg};

  // Maintenance evictions are not built, so EVICT never needs a free entry
  wire [`BLL_WBB_IDX_W-1:0] unused_wbb_free = mshr_wbb_free;

  // Write stage: encode the row and queue it for its bank
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_encode
      assign wr_tag_row[way*CODE_W+:ENTRY_W] = wr_entries_reg[way*ENTRY_W+:ENTRY_W];

      bll_secded_enc #(
          .DATA_W(ENTRY_W)
      ) u_enc (
          .data (wr_entries_reg[way*ENTRY_W+:ENTRY_W]),
          .check(wr_tag_row[way*CODE_W+ENTRY_W+:ECC_W])
      );
    end
  endgenerate

endmodule
