`include "bll_defs.vh"
`include "bll_tagpipe_payload.vh"

// Tag lookup and serialization point of a slice. A request granted at T0
// reads the tag and SRRIP banks (T1), has them corrected (T2) and compared
// (T3), and is decided in T4. The bank controls are registered at T0, so the
// read data comes back in T2. Reads of different lines of one set may be in
// T1 to T4 together, so each carries its set's replacement row forwarded from
// T4, the write stage and the queue. The admission in front, the per-way
// compare and the row updates behind are in their own modules.
module bll_tagpipe #(
    parameter integer SET_W       = 11,
    parameter integer PARTID_W    = 5,
    parameter integer NUM_PARTIDS = 1 << PARTID_W,
    parameter integer ROWS_W      = 2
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
    input  wire [         ROWS_W-1:0] ig_req_rows,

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
    input  wire [   PARTID_W-1:0] mt_iop_partid,

    // maintenance answers at T4
    output wire                  mt_rsp_valid,
    output wire                  mt_rsp_acted,
    output wire                  mt_rsp_more,
    output wire [`BLL_WAY_W-1:0] mt_rsp_next_way,
    output wire                  mt_rsp_retry,

    // maintenance command scope, static while busy
    input wire                          mt_cmd_busy,
    input wire [                   1:0] mt_cmd_op,
    input wire [                   1:0] mt_cmd_scope,
    input wire [`BLL_USER_PARTID_W-1:0] mt_cmd_partid,
    input wire [        `BLL_WAY_W-1:0] mt_cmd_way,
    input wire [       `BLL_LINE_W-1:0] mt_cmd_lo_line,
    input wire [       `BLL_LINE_W-1:0] mt_cmd_hi_line,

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
    input wire [   NUM_PARTIDS-1:0] mshr_wait_ok,
    input wire                      mshr_fq_ok,
    input wire                      mshr_fq_force,
    input wire                      mshr_wbb_ok,
    input wire [`BLL_WBB_IDX_W-1:0] mshr_wbb_free,
    output wire                     mshr_refuse_valid,
    output wire                     mshr_refuse_record,

    // T4 operations to the MSHR unit
    output wire                       mop_valid,
    output wire [     `BLL_MOP_W-1:0] mop_op,
    output wire                       mop_stash,
    output wire [    `BLL_LINE_W-1:0] mop_line,
    output wire [       PARTID_W-1:0] mop_partid,
    output wire [  `BLL_LB_IDX_W-1:0] mop_lb,
    output wire [  `BLL_HANDLE_W-1:0] mop_handle,
    output wire [         ROWS_W-1:0] mop_rows,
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

    // stash room per PARTID, and the count changes decided at T4
    input  wire [NUM_PARTIDS*5-1:0] stash_room,
    output wire                     stash_inc_valid,
    output wire [     PARTID_W-1:0] stash_inc_partid,
    output wire                     stash_dec_valid,
    output wire [     PARTID_W-1:0] stash_dec_partid,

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
  localparam [2:0] CODE_MT = `BLL_TP_SRC_MT;
  localparam [2:0] CODE_IG = `BLL_TP_SRC_IG;
  localparam integer SLOTS = BANKS * WQ_DEPTH;

  // Request fields carried from T0 to T4
  localparam integer P_WAY = `BLL_TP_WAY;
  localparam integer P_OP = `BLL_TP_OP;
  localparam integer P_BAD = `BLL_TP_BAD;
  localparam integer P_ERR = `BLL_TP_ERR;
  localparam integer P_FULL = `BLL_TP_FULL;
  localparam integer P_DIRTY = `BLL_TP_DIRTY;
  localparam integer P_WBB = `BLL_TP_WBB;
  localparam integer P_LB = `BLL_TP_LB;
  localparam integer P_PARTIAL = `BLL_TP_PARTIAL;
  localparam integer P_FULL_LINE = `BLL_TP_FULL_LINE;
  localparam integer P_WDATA = `BLL_TP_WDATA;
  localparam integer P_MASK = `BLL_TP_MASK;
  localparam integer P_HANDLE = `BLL_TP_HANDLE;
  localparam integer P_SEQ = `BLL_TP_SEQ;
  localparam integer P_SLOT = `BLL_TP_SLOT;
  localparam integer P_WRITE = `BLL_TP_WRITE;
  localparam integer P_PARTID = `BLL_TP_PARTID;
  localparam integer P_LINE = `BLL_TP_LINE;
  localparam integer P_SRC = `BLL_TP_SRC;
  localparam integer P_STASH = `BLL_TP_STASH;
  localparam integer P_ROWS = `BLL_TP_ROWS;
  localparam integer PAYLOAD_W = `BLL_TP_PAYLOAD_W;

  // Pipeline registers
  reg t1_valid_reg;
  reg [PAYLOAD_W-1:0] t1_payload_reg;
  reg t2_valid_reg;
  reg [PAYLOAD_W-1:0] t2_payload_reg;
  reg t2_forward_reg;
  reg [RRPV_ROW_W-1:0] t2_forward_row_reg;
  reg t3_valid_reg;
  reg [PAYLOAD_W-1:0] t3_payload_reg;
  reg [RRPV_ROW_W-1:0] t3_rrpv_row_reg;
  reg t4_valid_reg;
  reg [PAYLOAD_W-1:0] t4_payload_reg;
  reg [RRPV_ROW_W-1:0] t4_rrpv_row_reg;
  reg t4_own_only_reg;
  reg t4_cam_lb_hit_reg;
  reg [`BLL_LB_IDX_W-1:0] t4_cam_lb_idx_reg;
  reg t4_cam_lb_closed_reg;
  reg t4_cam_tgt_full_reg;
  reg t4_cam_wrec_hit_reg;
  reg t4_cam_wrec_full_reg;
  reg [4:0] t4_stash_room_reg;
  reg [WAYS-1:0] t4_action_mask_reg;
  reg t4_fill_in_scope_reg;
  reg t4_fill_way_scope_reg;
  reg [`BLL_WBB_IDX_W-1:0] t4_cam_wrec_wbb_reg;

  // T4 row and flags from the compare
  wire [ENTRY_ROW_W-1:0] t4_entries;
  wire t4_hit;
  wire [WAY_W-1:0] t4_hit_way;
  wire [WAYS-1:0] t4_own_mask;
  wire [WAYS-1:0] t4_over_ceiling_mask;
  wire [WAYS-1:0] t4_over_guarantee_mask;
  wire [WAYS-1:0] t4_evict_blocked_mask;
  wire t4_row_err;
  wire t4_err_fatal;
  wire [WAY_W-1:0] t4_err_way;
  wire [ECC_W-1:0] t4_err_syndrome;

  // T4 row update
  wire row_write;
  wire row_tag;
  wire [ENTRY_ROW_W-1:0] entries_next;
  wire [RRPV_ROW_W-1:0] rrpv_next;

  wire [SET_W-1:0] t1_set = t1_payload_reg[P_LINE+:SET_W];
  wire [SET_W-1:0] t2_set = t2_payload_reg[P_LINE+:SET_W];
  wire [SET_W-1:0] t3_set = t3_payload_reg[P_LINE+:SET_W];
  wire [SET_W-1:0] t4_set = t4_payload_reg[P_LINE+:SET_W];
  wire [2:0] t4_src = t4_payload_reg[P_SRC+:3];
  wire t4_partial = t4_payload_reg[P_PARTIAL];

  // Everything but an ingress read may change the tags of its set
  wire t1_writer = (t1_payload_reg[P_SRC+:3] != CODE_IG) || t1_payload_reg[P_WRITE];
  wire t2_writer = (t2_payload_reg[P_SRC+:3] != CODE_IG) || t2_payload_reg[P_WRITE];
  wire t3_writer = (t3_payload_reg[P_SRC+:3] != CODE_IG) || t3_payload_reg[P_WRITE];
  wire t4_writer = (t4_src != CODE_IG) || t4_payload_reg[P_WRITE];

  // T0 admission
  wire init_done_value;
  wire grant_valid;
  wire [PAYLOAD_W-1:0] grant_payload;
  wire [SET_W-1:0] grant_set = grant_payload[P_LINE+:SET_W];
  wire wr_valid;
  wire wr_tag;
  wire [LINE_W-1:0] wr_line;
  wire [SET_W-1:0] wr_set = wr_line[SET_W-1:0];
  wire [RRPV_ROW_W-1:0] wr_rrpv;
  wire [BANKS*WQ_DEPTH-1:0] slot_needed;
  wire [BANKS*WQ_DEPTH-1:0] slot_valid_all;
  wire [BANKS*WQ_DEPTH-1:0] slot_tag_all;
  wire [BANKS*WQ_DEPTH*SET_W-1:0] slot_set_all;
  wire [BANKS*WQ_DEPTH*RRPV_ROW_W-1:0] slot_rrpv_all;
  wire sc_push_valid;
  wire [BANKS*3-1:0] wq_count_all;
  wire [BANKS-1:0] wq_force;
  wire lock_alloc;

  assign init_done = init_done_value;

  bll_tagpipe_admit #(
      .SET_W(SET_W),
      .PARTID_W(PARTID_W),
      .ROWS_W(ROWS_W)
  ) u_admit (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done_value),
      .ig_req_valid(ig_req_valid),
      .ig_req_ready(ig_req_ready),
      .ig_req_write(ig_req_write),
      .ig_req_line(ig_req_line),
      .ig_req_partid(ig_req_partid),
      .ig_req_stash(ig_req_stash),
      .ig_req_slot(ig_req_slot),
      .ig_req_seq(ig_req_seq),
      .ig_req_handle(ig_req_handle),
      .ig_req_mask(ig_req_mask),
      .ig_req_wdata(ig_req_wdata),
      .ig_req_rows(ig_req_rows),
      .fq_req_valid(fq_req_valid),
      .fq_req_ready(fq_req_ready),
      .fq_req_lb(fq_req_lb),
      .fq_req_line(fq_req_line),
      .fq_req_partid(fq_req_partid),
      .fq_req_wbb(fq_req_wbb),
      .fq_req_dirty(fq_req_dirty),
      .fq_req_full(fq_req_full),
      .fq_req_err(fq_req_err),
      .fq_req_stash(fq_req_stash),
      .dt_iop_valid(dt_iop_valid),
      .dt_iop_ready(dt_iop_ready),
      .dt_iop_op(dt_iop_op),
      .dt_iop_line(dt_iop_line),
      .dt_iop_way(dt_iop_way),
      .dt_iop_handle(dt_iop_handle),
      .dt_iop_write(dt_iop_write),
      .mt_iop_valid(mt_iop_valid),
      .mt_iop_ready(mt_iop_ready),
      .mt_iop_op(mt_iop_op),
      .mt_iop_line(mt_iop_line),
      .mt_iop_way(mt_iop_way),
      .mt_iop_partid(mt_iop_partid),
      .dt_rmw_valid(dt_rmw_valid),
      .dt_rmw_set(dt_rmw_set),
      .dt_rmw_way(dt_rmw_way),
      .dt_rmw_bad(dt_rmw_bad),
      .t1_valid(t1_valid_reg),
      .t1_writer(t1_writer),
      .t1_line(t1_payload_reg[P_LINE+:LINE_W]),
      .t2_valid(t2_valid_reg),
      .t2_writer(t2_writer),
      .t2_line(t2_payload_reg[P_LINE+:LINE_W]),
      .t3_valid(t3_valid_reg),
      .t3_writer(t3_writer),
      .t3_line(t3_payload_reg[P_LINE+:LINE_W]),
      .t4_valid(t4_valid_reg),
      .t4_writer(t4_writer),
      .t4_line(t4_payload_reg[P_LINE+:LINE_W]),
      .wr_valid(wr_valid),
      .wr_tag(wr_tag),
      .wr_line(wr_line),
      .slot_valid_all(slot_valid_all),
      .slot_tag_all(slot_tag_all),
      .slot_set_all(slot_set_all),
      .wq_count_all(wq_count_all),
      .wq_force(wq_force),
      .dt_bank_afull(dt_bank_afull),
      .fq_force(mshr_fq_force),
      .lock_alloc(lock_alloc),
      .lock_alloc_way(t4_hit_way),
      .lock_alloc_line(t4_payload_reg[P_LINE+:LINE_W]),
      .lock_alloc_partid(t4_payload_reg[P_PARTID+:PARTID_W]),
      .lock_alloc_handle(t4_payload_reg[P_HANDLE+:`BLL_HANDLE_W]),
      .lock_alloc_slot(t4_payload_reg[P_SLOT+:`BLL_IDSLOT_W]),
      .lock_alloc_seq(t4_payload_reg[P_SEQ+:`BLL_SEQ_W]),
      .lock_release(t4_valid_reg && (t4_src == CODE_IG) && t4_partial),
      .sc_push_valid(sc_push_valid),
      .sc_push_line(t4_payload_reg[P_LINE+:LINE_W]),
      .sc_push_way(t4_hit_way),
      .grant_valid(grant_valid),
      .grant_payload(grant_payload),
      .slot_needed(slot_needed)
  );

  // Row updates and the bank ports
  wire [BANKS-1:0] ram_en;
  wire [BANKS-1:0] ram_we;
  wire [BANKS*ROW_W-1:0] ram_addr;
  wire [BANKS*TAG_ROW_W-1:0] ram_tag_wdata;
  wire [BANKS*RRPV_ROW_W-1:0] ram_rrpv_wdata;

  bll_tagpipe_rows #(
      .SET_W(SET_W)
  ) u_rows (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done_value),
      .row_write(row_write),
      .row_tag(row_tag),
      .row_line(t4_payload_reg[P_LINE+:LINE_W]),
      .row_entries(entries_next),
      .row_rrpv(rrpv_next),
      .lookup_valid(grant_valid),
      .lookup_set(grant_set),
      .ram_en(ram_en),
      .ram_we(ram_we),
      .ram_addr(ram_addr),
      .ram_tag_wdata(ram_tag_wdata),
      .ram_rrpv_wdata(ram_rrpv_wdata),
      .slot_needed(slot_needed),
      .wr_valid(wr_valid),
      .wr_tag(wr_tag),
      .wr_line(wr_line),
      .wr_rrpv(wr_rrpv),
      .slot_valid_all(slot_valid_all),
      .slot_tag_all(slot_tag_all),
      .slot_set_all(slot_set_all),
      .slot_rrpv_all(slot_rrpv_all),
      .wq_count_all(wq_count_all),
      .wq_force(wq_force)
  );

  // Tag and SRRIP banks
  wire [ BANKS*TAG_ROW_W-1:0] tag_rdata_all;
  wire [BANKS*RRPV_ROW_W-1:0] rrpv_rdata_all;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      bll_ram_sp #(
          .DEPTH(ROWS),
          .WIDTH(TAG_ROW_W)
      ) u_tag_ram (
          .clk(clk),
          .en(ram_en[bank]),
          .we(ram_we[bank]),
          .addr(ram_addr[bank*ROW_W+:ROW_W]),
          .wdata(ram_tag_wdata[bank*TAG_ROW_W+:TAG_ROW_W]),
          .rdata(tag_rdata_all[bank*TAG_ROW_W+:TAG_ROW_W])
      );

      bll_ram_sp #(
          .DEPTH(ROWS),
          .WIDTH(RRPV_ROW_W)
      ) u_rrpv_ram (
          .clk(clk),
          .en(ram_en[bank]),
          .we(ram_we[bank]),
          .addr(ram_addr[bank*ROW_W+:ROW_W]),
          .wdata(ram_rrpv_wdata[bank*RRPV_ROW_W+:RRPV_ROW_W]),
          .rdata(rrpv_rdata_all[bank*RRPV_ROW_W+:RRPV_ROW_W])
      );
    end
  endgenerate

  // Replacement row forward. At T1 the row T4 writes now comes first, then
  // the write stage, then the queued row of the set. T4's row replaces the
  // carried one in T2 and T3 whenever T4 writes the same set.
  wire t4_row_to_t1 = row_write && (t4_set == t1_set);
  wire t4_row_to_t2 = row_write && (t4_set == t2_set);
  wire t4_row_to_t3 = row_write && (t4_set == t3_set);
  reg t1_forward;
  reg [RRPV_ROW_W-1:0] t1_forward_row;
  integer slot;

  always @(*) begin
    t1_forward = 1'b0;
    t1_forward_row = wr_rrpv;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (slot_valid_all[slot] && (slot_set_all[slot*SET_W+:SET_W] == t1_set)) begin
        t1_forward = 1'b1;
        t1_forward_row = slot_rrpv_all[slot*RRPV_ROW_W+:RRPV_ROW_W];
      end
    end
    if (wr_valid && (wr_set == t1_set)) begin
      t1_forward = 1'b1;
      t1_forward_row = wr_rrpv;
    end
    if (t4_row_to_t1) begin
      t1_forward = 1'b1;
      t1_forward_row = rrpv_next;
    end
  end

  // T2 bank read, correction and T3 compare
  wire [TAG_ROW_W-1:0] t2_tag_row = tag_rdata_all[t2_set[1:0]*TAG_ROW_W+:TAG_ROW_W];
  wire [RRPV_ROW_W-1:0] t2_bank_rrpv_row = rrpv_rdata_all[t2_set[1:0]*RRPV_ROW_W+:RRPV_ROW_W];
  wire [RRPV_ROW_W-1:0] t2_rrpv_row = t4_row_to_t2 ? rrpv_next :
      (t2_forward_reg ? t2_forward_row_reg : t2_bank_rrpv_row);
  wire [PARTID_W-1:0] t3_partid = t3_payload_reg[P_PARTID+:PARTID_W];
  wire [ENTRY_ROW_W-1:0] t3_entries;
  wire [WAYS-1:0] t3_hit_mask;

  bll_tagpipe_compare #(
      .SET_W(SET_W),
      .PARTID_W(PARTID_W),
      .NUM_PARTIDS(NUM_PARTIDS)
  ) u_compare (
      .clk(clk),
      .t2_tag_row(t2_tag_row),
      .t3_tag(t3_payload_reg[P_LINE+SET_W+:TAG_W]),
      .t3_partid(t3_partid),
      .q_over_ceiling(q_over_ceiling),
      .q_over_guarantee(q_over_guarantee),
      .q_evict_blocked(q_evict_blocked),
      .t3_entries(t3_entries),
      .t3_hit_mask(t3_hit_mask),
      .t4_entries(t4_entries),
      .t4_hit(t4_hit),
      .t4_hit_way(t4_hit_way),
      .t4_own_mask(t4_own_mask),
      .t4_over_ceiling_mask(t4_over_ceiling_mask),
      .t4_over_guarantee_mask(t4_over_guarantee_mask),
      .t4_evict_blocked_mask(t4_evict_blocked_mask),
      .t4_row_err(t4_row_err),
      .t4_err_fatal(t4_err_fatal),
      .t4_err_way(t4_err_way),
      .t4_err_syndrome(t4_err_syndrome)
  );

  assign cam_valid = t2_valid_reg && (t2_payload_reg[P_SRC+:3] == CODE_IG);
  assign cam_line  = t2_payload_reg[P_LINE+:LINE_W];

  // Maintenance masks
  wire [WAYS-1:0] t3_way_in_scope;
  wire [WAYS-1:0] t3_action_mask;
  wire t3_fill_in_scope;
  wire t3_fill_way_scope;

  bll_tagpipe_scope #(
      .SET_W(SET_W),
      .PARTID_W(PARTID_W)
  ) u_scope (
      .entries(t3_entries),
      .line(t3_payload_reg[P_LINE+:LINE_W]),
      .partid(t3_partid),
      .maint(t3_payload_reg[P_SRC+:3] == CODE_MT),
      .op(t3_payload_reg[P_OP+:`BLL_IOP_W]),
      .first_way(t3_payload_reg[P_WAY+:WAY_W]),
      .cmd_busy(mt_cmd_busy),
      .cmd_scope(mt_cmd_scope),
      .cmd_partid(mt_cmd_partid),
      .cmd_way(mt_cmd_way),
      .cmd_lo_line(mt_cmd_lo_line),
      .cmd_hi_line(mt_cmd_hi_line),
      .way_in_scope(t3_way_in_scope),
      .action_mask(t3_action_mask),
      .fill_in_scope(t3_fill_in_scope),
      .fill_way_scope(t3_fill_way_scope)
  );

  // The operation kind comes from mt_iop_op, and every command's scope bypasses fills
  wire unused_scope = &{1'b0, mt_cmd_op, t3_way_in_scope};

  // Stage registers
  always @(posedge clk) begin
    if (!rst_n) begin
      t1_valid_reg <= 1'b0;
      t2_valid_reg <= 1'b0;
      t3_valid_reg <= 1'b0;
      t4_valid_reg <= 1'b0;
    end else begin
      t1_valid_reg <= grant_valid;
      t2_valid_reg <= t1_valid_reg;
      t3_valid_reg <= t2_valid_reg;
      t4_valid_reg <= t3_valid_reg;
    end
  end

  always @(posedge clk) begin
    t1_payload_reg <= grant_payload;

    t2_payload_reg <= t1_payload_reg;
    t2_forward_reg <= t1_forward;
    t2_forward_row_reg <= t1_forward_row;

    t3_payload_reg <= t2_payload_reg;
    t3_rrpv_row_reg <= t2_rrpv_row;

    t4_payload_reg <= t3_payload_reg;
    t4_rrpv_row_reg <= t4_row_to_t3 ? rrpv_next : t3_rrpv_row_reg;
    t4_own_only_reg <= q_at_ceiling[t3_partid] || q_alloc_blocked[t3_partid];
    t4_cam_lb_hit_reg <= cam_lb_hit;
    t4_cam_lb_idx_reg <= cam_lb_idx;
    t4_cam_lb_closed_reg <= cam_lb_closed;
    t4_cam_tgt_full_reg <= cam_tgt_full;
    t4_cam_wrec_hit_reg <= cam_wrec_hit;
    t4_cam_wrec_full_reg <= cam_wrec_full;
    t4_cam_wrec_wbb_reg <= cam_wrec_wbb;
    t4_stash_room_reg <= stash_room[t3_partid*5+:5];
    t4_action_mask_reg <= t3_action_mask;
    t4_fill_in_scope_reg <= t3_fill_in_scope;
    t4_fill_way_scope_reg <= t3_fill_way_scope;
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
      .t4_stash(t4_payload_reg[P_STASH]),
      .t4_stash_room(t4_stash_room_reg),
      .t4_entries(t4_entries),
      .t4_rrpv(t4_rrpv_row_reg),
      .t4_hit(t4_hit),
      .t4_hit_way(t4_hit_way),
      .t4_own_mask(t4_own_mask),
      .t4_over_ceiling_mask(t4_over_ceiling_mask),
      .t4_over_guarantee_mask(t4_over_guarantee_mask),
      .t4_own_only(t4_own_only_reg),
      .t4_row_err(t4_row_err),
      .t4_err_fatal(t4_err_fatal),
      .t4_cam_lb_hit(t4_cam_lb_hit_reg),
      .t4_cam_lb_idx(t4_cam_lb_idx_reg),
      .t4_cam_lb_closed(t4_cam_lb_closed_reg),
      .t4_cam_tgt_full(t4_cam_tgt_full_reg),
      .t4_cam_wrec_hit(t4_cam_wrec_hit_reg),
      .t4_cam_wrec_full(t4_cam_wrec_full_reg),
      .t4_action_mask(t4_action_mask_reg),
      .t4_evict_blocked_mask(t4_evict_blocked_mask),
      .t4_fill_in_scope(t4_fill_in_scope_reg),
      .t4_fill_way_scope(t4_fill_way_scope_reg),
      .t4_cmd_way(mt_cmd_way),
      .mshr_alloc_ok(mshr_alloc_ok),
      .mshr_wait_ok(mshr_wait_ok),
      .mshr_fq_ok(mshr_fq_ok),
      .mshr_refuse_valid(mshr_refuse_valid),
      .mshr_refuse_record(mshr_refuse_record),
      .mshr_wbb_ok(mshr_wbb_ok),
      .rsp_valid(rsp_valid),
      .rsp_code(rsp_code),
      .rsp_write(tp_rsp_write),
      .rsp_handle(tp_rsp_handle),
      .mop_valid(decide_mop_valid),
      .mop_op(mop_op),
      .mop_lb(mop_lb),
      .mop_stash(mop_stash),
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
      .stash_inc_valid(stash_inc_valid),
      .stash_inc_partid(stash_inc_partid),
      .stash_dec_valid(stash_dec_valid),
      .stash_dec_partid(stash_dec_partid),
      .mt_rsp_valid(mt_rsp_valid),
      .mt_rsp_acted(mt_rsp_acted),
      .mt_rsp_more(mt_rsp_more),
      .mt_rsp_next_way(mt_rsp_next_way),
      .mt_rsp_retry(mt_rsp_retry),
      .row_write(row_write),
      .sc_push(sc_push_valid),
      .entries_next(entries_next),
      .rrpv_next(rrpv_next),
      .lock_alloc(lock_alloc)
  );

  // A row that changes tags, or corrects them, holds back later reads of its set
  assign row_tag = t4_writer || t4_row_err || (entries_next != t4_entries);

  // T4 outputs
  assign tp_rsp_valid = rsp_valid;
  assign tp_rsp_code = rsp_code;

  assign mop_valid = decide_mop_valid;
  assign mop_line = t4_payload_reg[P_LINE+:LINE_W];
  assign mop_partid = t4_payload_reg[P_PARTID+:PARTID_W];
  assign mop_handle = t4_payload_reg[P_HANDLE+:`BLL_HANDLE_W];
  assign mop_rows = t4_payload_reg[P_ROWS+:ROWS_W];
  assign mop_mask = t4_payload_reg[P_MASK+:`BLL_LINE_BYTES];
  assign mop_wdata = t4_payload_reg[P_WDATA+:`BLL_LINE_BITS];
  assign mop_copy_wbb = t4_cam_wrec_wbb_reg;
  assign mop_way = victim_way;

  // A maintenance eviction writes into the free entry, and a scrub names its way's line
  wire t4_maint = (t4_src == CODE_MT);
  assign mop_wbb = t4_maint ? mshr_wbb_free : t4_payload_reg[P_WBB+:`BLL_WBB_IDX_W];

  assign dop_valid = decide_dop_valid;
  assign dop_set = t4_set;
  assign dop_line = t4_maint ? mop_victim_line : t4_payload_reg[P_LINE+:LINE_W];
  assign dop_handle = t4_payload_reg[P_HANDLE+:`BLL_HANDLE_W];
  assign dop_mask = t4_payload_reg[P_MASK+:`BLL_LINE_BYTES];
  assign dop_wdata = t4_payload_reg[P_WDATA+:`BLL_LINE_BITS];
  assign dop_lb = t4_payload_reg[P_LB+:`BLL_LB_IDX_W];
  assign dop_wbb = mop_wbb;
  assign dop_victim_dirty = mop_victim_dirty;
  assign dop_victim_line = mop_victim_line;
  assign dop_victim_partid = mop_victim_partid;

  assign occ_inc_partid = t4_payload_reg[P_PARTID+:PARTID_W];
  assign ev_line = t4_payload_reg[P_LINE+:LINE_W];

  // An internal operation has only the set, so a corrected entry names the line
  wire [TAG_W+PARTID_W-1:0] t4_err_entry = t4_entries[t4_err_way*ENTRY_W+:TAG_W+PARTID_W];
  wire err_from_entry = t4_maint && !t4_err_fatal;
  assign err_line = err_from_entry ? {t4_err_entry[TAG_W-1:0], t4_set} :
      t4_payload_reg[P_LINE+:LINE_W];
  assign err_partid = err_from_entry ? t4_err_entry[TAG_W+:PARTID_W] :
      t4_payload_reg[P_PARTID+:PARTID_W];
  assign err_way = t4_err_way;
  assign err_syndrome = {1'b0, t4_err_syndrome};

endmodule
