`include "bll_defs.vh"

// Miss handling for one slice: MSHRs, line buffers and the fill queue, the
// read misses waiting for an MSHR, the writeback buffer with its write
// records, and the per-PARTID MSHR budget. Every T4 operation takes effect
// here in its own cycle, and the CAM answers and resource levels reflect all
// operations of earlier cycles. The exceptions are the MSHR budget, which
// takes a free a cycle late, and the wait-queue room, which sees an entry
// handed an MSHR a cycle late.
module bll_mshr #(
    parameter integer DATA_W      = 256,
    parameter integer PARTID_W    = 5,
    parameter integer NUM_WREC    = `BLL_SRV_NUM_WREC,
    parameter integer NUM_PARTIDS = 1 << PARTID_W,
    parameter integer BEATS       = `BLL_LINE_BITS / DATA_W,
    parameter integer BEAT_W      = (BEATS > 2) ? 2 : 1,
    parameter integer WORDS_BEAT  = DATA_W / 64
) (
    input wire clk,
    input wire rst_n,

    // active configuration
    input wire [NUM_PARTIDS*7-1:0] cfg_mshr_reserve,
    input wire [NUM_PARTIDS*7-1:0] cfg_mshr_cap,
    input wire                     cfg_apply,

    // CAM query from the tagpipe (T2) and result (T3)
    input  wire                      cam_valid,
    input  wire [   `BLL_LINE_W-1:0] cam_line,
    output wire                      cam_lb_hit,
    output wire [ `BLL_LB_IDX_W-1:0] cam_lb_idx,
    output wire                      cam_lb_closed,
    output wire                      cam_tgt_full,
    output wire                      cam_wrec_hit,
    output wire                      cam_wrec_full,
    output wire [`BLL_WBB_IDX_W-1:0] cam_wrec_wbb,

    // resource levels
    output wire [   NUM_PARTIDS-1:0] mshr_alloc_ok,
    output wire [   NUM_PARTIDS-1:0] mshr_wait_ok,
    output wire [   NUM_PARTIDS-1:0] mshr_wait_ok_t4,
    output wire [ NUM_PARTIDS*3-1:0] mshr_alloc_avail,
    output wire                      mshr_fq_ok,
    output wire                      mshr_fq_force,
    output wire                      mshr_wbb_ok,
    output wire [`BLL_WBB_IDX_W-1:0] mshr_wbb_free,
    output wire                      mshr_line_event,

    // T4 operations from the tagpipe
    input wire                       mop_valid,
    input wire [     `BLL_MOP_W-1:0] mop_op,
    input wire [    `BLL_LINE_W-1:0] mop_line,
    input wire [       PARTID_W-1:0] mop_partid,
    input wire [  `BLL_LB_IDX_W-1:0] mop_lb,
    input wire [  `BLL_HANDLE_W-1:0] mop_handle,
    input wire [          BEATS-1:0] mop_rows,
    input wire [`BLL_LINE_BYTES-1:0] mop_mask,
    input wire [ `BLL_LINE_BITS-1:0] mop_wdata,
    input wire                       mop_copy,
    input wire [ `BLL_WBB_IDX_W-1:0] mop_copy_wbb,
    input wire                       mop_installed,
    input wire                       mop_stash,
    // The way matters only to the data unit
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [     `BLL_WAY_W-1:0] mop_way,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [ `BLL_WBB_IDX_W-1:0] mop_wbb,
    input wire                       mop_victim_dirty,
    input wire [    `BLL_LINE_W-1:0] mop_victim_line,
    input wire [       PARTID_W-1:0] mop_victim_partid,

    // T4 reads refused an MSHR, and whether a write record was the reason
    input wire mshr_refuse_valid,
    input wire mshr_refuse_record,

    // fill passes to the tagpipe
    output wire                      fq_req_valid,
    input  wire                      fq_req_ready,
    output wire [ `BLL_LB_IDX_W-1:0] fq_req_lb,
    output wire [   `BLL_LINE_W-1:0] fq_req_line,
    output wire [      PARTID_W-1:0] fq_req_partid,
    output wire [`BLL_WBB_IDX_W-1:0] fq_req_wbb,
    output wire                      fq_req_dirty,
    output wire                      fq_req_full,
    output wire                      fq_req_err,
    output wire                      fq_req_stash,

    // read targets to the ingress
    output wire                     fq_rd_valid,
    input  wire                     fq_rd_ready,
    output wire [`BLL_HANDLE_W-1:0] fq_rd_handle,
    output wire [       BEAT_W-1:0] fq_rd_beat,
    output wire [       DATA_W-1:0] fq_rd_data,
    output wire                     fq_rd_err,

    // line buffer read port for the data unit (data one cycle later)
    input  wire                     lb_rd_valid,
    input  wire [`BLL_LB_IDX_W-1:0] lb_rd_lb,
    input  wire [       BEAT_W-1:0] lb_rd_beat,
    output wire [       DATA_W-1:0] lb_rd_data,
    input  wire                     dt_fill_done_valid,
    input  wire [`BLL_LB_IDX_W-1:0] dt_fill_done_lb,

    // writeback buffer write port for the data unit
    input wire                      wbb_wr_valid,
    input wire [`BLL_WBB_IDX_W-1:0] wbb_wr_idx,
    input wire [        BEAT_W-1:0] wbb_wr_beat,
    input wire [        DATA_W-1:0] wbb_wr_data,
    input wire [    WORDS_BEAT-1:0] wbb_wr_poison,
    input wire                      wbb_wr_last,

    // memory reads to the egress
    output wire [    NUM_PARTIDS-1:0] mr_pending,
    input  wire                       mr_take,
    input  wire [       PARTID_W-1:0] mr_take_partid,
    output wire [`BLL_MSHR_IDX_W-1:0] mr_mshr,
    output wire [    `BLL_LINE_W-1:0] mr_line,

    // hand-over staged at the memory port, and its read to the egress
    input  wire                       port_r_stage,
    input  wire [`BLL_MSHR_IDX_W-1:0] port_r_mshr,
    input  wire [    NUM_PARTIDS-1:0] mr_stage_ok,
    output wire                       mr_stage,
    output wire [    `BLL_LINE_W-1:0] mr_stage_line,
    output wire [       PARTID_W-1:0] mr_stage_partid,

    // memory writes to the egress
    output wire [    NUM_PARTIDS-1:0] mw_pending,
    output wire [    NUM_PARTIDS-1:0] mw_urgent,
    input  wire                       mw_take,
    input  wire [       PARTID_W-1:0] mw_take_partid,
    output wire [`BLL_WREC_IDX_W-1:0] mw_wrec,
    output wire [ `BLL_WBB_IDX_W-1:0] mw_wbb,
    output wire [    `BLL_LINE_W-1:0] mw_line,
    output wire [`BLL_LINE_BYTES-1:0] mw_mask,
    input  wire                       mw_id_free,

    // W data read port for the egress (data one cycle later)
    input  wire                      wbb_rd_valid,
    input  wire [`BLL_WBB_IDX_W-1:0] wbb_rd_idx,
    input  wire [        BEAT_W-1:0] wbb_rd_beat,
    output wire [        DATA_W-1:0] wbb_rd_data,
    output wire [    WORDS_BEAT-1:0] wbb_rd_poison,
    input  wire                      wbb_release_valid,
    input  wire [`BLL_WBB_IDX_W-1:0] wbb_release_idx,

    // memory responses from the egress
    input wire                       mem_r_valid,
    input wire [`BLL_MSHR_IDX_W-1:0] mem_r_mshr,
    input wire [         BEAT_W-1:0] mem_r_beat,
    input wire [         DATA_W-1:0] mem_r_data,
    input wire [     WORDS_BEAT-1:0] mem_r_poison,
    input wire                       mem_r_err,
    input wire                       mem_r_last,
    input wire                       mem_b_valid,
    input wire [`BLL_WREC_IDX_W-1:0] mem_b_wrec,
    input wire                       mem_b_err,

    // error log
    output wire                   err_valid,
    output wire [ `BLL_ERR_W-1:0] err_type,
    output wire [`BLL_LINE_W-1:0] err_line,
    output wire [   PARTID_W-1:0] err_partid,
    output wire [ `BLL_WAY_W-1:0] err_way,
    output wire [            7:0] err_syndrome,

    // walk-end snapshot for MAINT_DONE
    input  wire                mt_snap,
    input  wire                mt_snap_all,
    input  wire [PARTID_W-1:0] mt_snap_partid,
    output wire                mt_drained
);

  localparam integer LbW = `BLL_LB_IDX_W;
  localparam integer WbbW = `BLL_WBB_IDX_W;
  localparam integer WrecW = `BLL_WREC_IDX_W;
  localparam integer MshrW = `BLL_MSHR_IDX_W;
  localparam integer FqW = `BLL_FQ_IDX_W;
  localparam integer LineW = `BLL_LINE_W;
  localparam integer NumLb = `BLL_NUM_LB;
  localparam integer NumFq = `BLL_NUM_FQ;
  localparam integer NumMshr = `BLL_NUM_MSHR;

  // Operation decode
  wire alloc_read_valid = mop_valid && (mop_op == `BLL_MOP_ALLOC_READ);
  wire alloc_line_valid = mop_valid && (mop_op == `BLL_MOP_ALLOC_LINE);
  wire add_read_valid = mop_valid && (mop_op == `BLL_MOP_ADD_READ);
  wire merge_valid = mop_valid && (mop_op == `BLL_MOP_MERGE_WRITE);
  wire write_thru_valid = mop_valid && (mop_op == `BLL_MOP_WRITE_THRU);
  wire fill_done_valid = mop_valid && (mop_op == `BLL_MOP_FILL_DONE);
  wire evict_valid = mop_valid && (mop_op == `BLL_MOP_EVICT);
  wire alloc_wait_valid = mop_valid && (mop_op == `BLL_MOP_ALLOC_WAIT);

  // Nets between the parts
  wire [MshrW-1:0] alloc_mshr;
  wire [LbW-1:0] alloc_lb;
  wire free_valid;
  wire [PARTID_W-1:0] free_partid;
  wire free_sure;
  wire [PARTID_W-1:0] free_sure_partid;
  wire [NumLb-1:0] lb_tgt_full;
  wire [NumLb-1:0] lb_tgt_empty;
  wire [NumMshr-1:0] mshr_blocked;
  wire req_dirty;
  wire req_full;
  wire req_err;
  wire fd_dirty;
  wire fd_full;
  wire fd_err;
  wire [`BLL_LINE_BYTES-1:0] fd_mask;
  wire [LbW-1:0] r_lb;
  wire [LineW-1:0] r_line;
  wire [PARTID_W-1:0] r_partid;
  wire r_read_err;
  wire r_poison;
  wire copy_req_valid;
  wire copy_req_ready;
  wire [MshrW-1:0] copy_req_mshr;
  wire [LbW-1:0] copy_req_lb;
  wire [WbbW-1:0] copy_req_wbb;
  wire copy_done_valid;
  wire [MshrW-1:0] copy_done_mshr;
  wire [LbW-1:0] copy_done_lb;
  wire [LineW-1:0] copy_line;
  wire [PARTID_W-1:0] copy_partid;
  wire copy_poison_seen;
  wire copy_wr_valid;
  wire copy_wr_ready;
  wire [LbW-1:0] copy_wr_lb;
  wire [BEAT_W-1:0] copy_wr_beat;
  wire [DATA_W-1:0] copy_wr_data;
  wire [WORDS_BEAT-1:0] copy_wr_poison;
  wire credit_req;
  wire credit_grant;
  wire [WbbW-1:0] credit_wbb;
  wire [WrecW-1:0] credit_wrec;
  wire conv_valid;
  wire [1:0] conv_kind;
  wire [WbbW-1:0] conv_wbb;
  wire [WrecW-1:0] conv_wrec;
  wire [LineW-1:0] conv_line;
  wire [PARTID_W-1:0] conv_partid;
  wire wt_req_valid;
  wire wt_req_ready;
  wire [LbW-1:0] wt_req_lb;
  wire [WbbW-1:0] wt_req_wbb;
  wire [FqW-1:0] wt_req_fq;
  wire wt_wr_valid;
  wire wt_wr_ready;
  wire [WbbW-1:0] wt_wr_wbb;
  wire [`BLL_LINE_BITS-1:0] wt_wr_data;
  wire wt_done_valid;
  wire [FqW-1:0] wt_done_fq;
  wire [NumFq-1:0] fq_serve;
  wire [NumFq*LbW-1:0] fq_lb_flat;
  wire retire_event;
  wire target_event;
  wire b_err_valid;
  wire mt_fills_pending;
  wire mt_records_pending;
  wire conv_tracked;
  wire [LineW-1:0] b_err_line;
  wire [PARTID_W-1:0] b_err_partid;
  wire [NUM_PARTIDS-1:0] alloc_ok_raw;
  wire [NUM_PARTIDS-1:0] under_cap;
  wire [NUM_PARTIDS-1:0] within_cap;
  wire [NUM_PARTIDS-1:0] under_reserve;
  wire [NUM_PARTIDS-1:0] within_reserve;
  wire pool_fits;
  wire fq_ok_raw;
  wire [NUM_PARTIDS-1:0] wait_any;
  wire [NUM_PARTIDS-1:0] wait_limit;
  wire [NUM_PARTIDS-1:0] own_hold;
  wire [3:0] wait_free;
  wire [PARTID_W-1:0] stage_partid;
  wire stage_room;
  wire stage_go;
  wire stage_done;
  wire wait_cam_staged;
  wire line_wait;
  wire [`BLL_HANDLE_W-1:0] adopt_handle;
  wire [BEATS-1:0] adopt_rows;
  wire adopt_tracked;
  wire [WrecW-1:0] write_thru_wrec;
  wire take_record_valid;
  wire [WrecW-1:0] take_record;
  wire handover_record_valid;
  wire [WrecW-1:0] handover_record;
  wire take_hold;
  wire take_valid;
  wire [LineW-1:0] take_line;
  wire [PARTID_W-1:0] take_partid;
  wire [`BLL_HANDLE_W-1:0] take_handle;
  wire [BEATS-1:0] take_rows;
  wire take_tracked;
  wire handover_valid;
  wire [LineW-1:0] handover_line;
  wire [`BLL_HANDLE_W-1:0] handover_handle;
  wire [BEATS-1:0] handover_rows;
  wire handover_tracked;
  wire [LbW-1:0] handover_lb;
  wire mt_waits_pending;
  wire wait_event;

  // A take allocates like an ALLOC_READ, in a cycle the tagpipe cannot
  // allocate. The flags are held low on the registered take choice, which
  // covers every take. A PARTID that has a waiting miss queues its new misses
  // behind it, unless a read of it was refused for a write record.
  wire counted_alloc = alloc_read_valid || take_valid;
  wire [PARTID_W-1:0] counted_partid = take_valid ? take_partid : mop_partid;
  wire counted_free = free_valid && !handover_valid;

  assign mshr_alloc_ok = take_hold ? {NUM_PARTIDS{1'b0}} : (alloc_ok_raw & (~wait_any | own_hold));
  assign mshr_fq_ok = fq_ok_raw && !take_hold;

  // A line has one waiting miss at most. One found at T2 joins an allocation
  // of its line at T4 or waits for a write-through's B.
  wire adopt_valid = (alloc_read_valid || alloc_line_valid) && line_wait;
  wire mark_valid = write_thru_valid && line_wait;

  // A read refused because its line already waits is refused for want of its
  // own MSHR only. Like a refusal for a write record it holds its PARTID's
  // own hand-overs, so that its next free counts and the read allocates.
  wire refuse_record = mshr_refuse_record || (line_wait && mshr_wait_ok[mop_partid]);

  assign mshr_wait_ok_t4 = line_wait ? {NUM_PARTIDS{1'b0}} : mshr_wait_ok;

  bll_mshr_alloc #(
      .PARTID_W(PARTID_W),
      .NUM_PARTIDS(NUM_PARTIDS)
  ) u_alloc (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_mshr_reserve(cfg_mshr_reserve),
      .cfg_mshr_cap(cfg_mshr_cap),
      .cfg_apply(cfg_apply),
      .alloc_valid(counted_alloc),
      .alloc_partid(counted_partid),
      .free_valid(counted_free),
      .free_partid(free_partid),
      .alloc_ok(alloc_ok_raw),
      .alloc_avail(mshr_alloc_avail),
      .wait_free(wait_free),
      .wait_limit(wait_limit),
      .under_cap(under_cap),
      .within_cap(within_cap),
      .under_reserve(under_reserve),
      .within_reserve(within_reserve),
      .pool_fits(pool_fits)
  );

  bll_mshr_wait #(
      .PARTID_W(PARTID_W),
      .NUM_PARTIDS(NUM_PARTIDS),
      .BEATS(BEATS)
  ) u_wait (
      .clk(clk),
      .rst_n(rst_n),
      .enq_valid(alloc_wait_valid),
      .enq_line(mop_line),
      .enq_partid(mop_partid),
      .enq_handle(mop_handle),
      .enq_rows(mop_rows),
      .cam_valid(cam_valid),
      .cam_line(cam_line),
      .cam_staged(wait_cam_staged),
      .line_wait(line_wait),
      .adopt_valid(adopt_valid),
      .adopt_handle(adopt_handle),
      .adopt_rows(adopt_rows),
      .adopt_tracked(adopt_tracked),
      .mark_valid(mark_valid),
      .mark_wrec(write_thru_wrec),
      .mem_b_valid(mem_b_valid),
      .mem_b_wrec(mem_b_wrec),
      .alloc_ok(alloc_ok_raw),
      .under_cap(under_cap),
      .within_cap(within_cap),
      .under_reserve(under_reserve),
      .within_reserve(within_reserve),
      .pool_fits(pool_fits),
      .refuse_valid(mshr_refuse_valid),
      .refuse_record(refuse_record),
      .accept_valid(alloc_read_valid || alloc_wait_valid),
      .mop_partid(mop_partid),
      .wait_ok(mshr_wait_ok),
      .wait_any(wait_any),
      .wait_limit(wait_limit),
      .own_hold(own_hold),
      .wait_free(wait_free),
      .take_hold(take_hold),
      .take_valid(take_valid),
      .take_line(take_line),
      .take_partid(take_partid),
      .take_handle(take_handle),
      .take_rows(take_rows),
      .take_tracked(take_tracked),
      .take_record_valid(take_record_valid),
      .take_record(take_record),
      .free_valid(free_sure),
      .free_partid(free_sure_partid),
      .handover_valid(handover_valid),
      .handover_line(handover_line),
      .handover_handle(handover_handle),
      .handover_rows(handover_rows),
      .handover_tracked(handover_tracked),
      .handover_record_valid(handover_record_valid),
      .handover_record(handover_record),
      .stage_beat(port_r_stage),
      .stage_mshr(port_r_mshr),
      .stage_partid(stage_partid),
      .stage_egress_ok(mr_stage_ok),
      .stage_room(stage_room),
      .mem_r_valid(mem_r_valid),
      .mem_r_last(mem_r_last),
      .mem_r_mshr(mem_r_mshr),
      .stage_go(stage_go),
      .stage_line(mr_stage_line),
      .stage_done(stage_done),
      .mt_snap(mt_snap),
      .mt_snap_all(mt_snap_all),
      .mt_snap_partid(mt_snap_partid),
      .wait_pending(mt_waits_pending),
      .line_event(wait_event)
  );

  bll_mshr_table #(
      .PARTID_W(PARTID_W),
      .NUM_PARTIDS(NUM_PARTIDS)
  ) u_table (
      .clk(clk),
      .rst_n(rst_n),
      .cam_valid(cam_valid),
      .cam_line(cam_line),
      .lb_tgt_full(lb_tgt_full),
      .cam_lb_hit(cam_lb_hit),
      .cam_lb_idx(cam_lb_idx),
      .cam_lb_closed(cam_lb_closed),
      .cam_tgt_full(cam_tgt_full),
      .alloc_read_valid(alloc_read_valid),
      .alloc_read_copy(mop_copy),
      .alloc_line_valid(alloc_line_valid),
      .fill_done_valid(fill_done_valid),
      .mop_line(mop_line),
      .mop_partid(mop_partid),
      .mop_lb(mop_lb),
      .mop_copy_wbb(mop_copy_wbb),
      .mop_installed(mop_installed),
      .mop_stash(mop_stash),
      .mop_victim_dirty(mop_victim_dirty),
      .mop_victim_line(mop_victim_line),
      .mop_victim_partid(mop_victim_partid),
      .alloc_mshr(alloc_mshr),
      .alloc_lb(alloc_lb),
      .mshr_fq_ok(fq_ok_raw),
      .mshr_fq_force(mshr_fq_force),
      .take_valid(take_valid),
      .take_line(take_line),
      .take_partid(take_partid),
      .take_tracked(take_tracked),
      .take_record_valid(take_record_valid),
      .take_record(take_record),
      .handover_valid(handover_valid),
      .handover_line(handover_line),
      .handover_tracked(handover_tracked),
      .handover_record_valid(handover_record_valid),
      .handover_record(handover_record),
      .handover_lb(handover_lb),
      .wait_cam_staged(wait_cam_staged),
      .adopt_valid(adopt_valid),
      .adopt_tracked(adopt_tracked),
      .stage_mshr(port_r_mshr),
      .stage_partid(stage_partid),
      .stage_room(stage_room),
      .stage_go(stage_go),
      .stage_done(stage_done),
      .fd_dirty(fd_dirty),
      .fd_full(fd_full),
      .fd_err(fd_err),
      .free_valid(free_valid),
      .free_partid(free_partid),
      .free_sure(free_sure),
      .free_sure_partid(free_sure_partid),
      .mshr_blocked(mshr_blocked),
      .mr_pending(mr_pending),
      .mr_take(mr_take),
      .mr_take_partid(mr_take_partid),
      .mr_mshr(mr_mshr),
      .mr_line(mr_line),
      .mem_r_valid(mem_r_valid),
      .mem_r_mshr(mem_r_mshr),
      .mem_r_last(mem_r_last),
      .mem_b_valid(mem_b_valid),
      .mem_b_wrec(mem_b_wrec),
      .r_lb(r_lb),
      .r_line(r_line),
      .r_partid(r_partid),
      .copy_req_valid(copy_req_valid),
      .copy_req_ready(copy_req_ready),
      .copy_req_mshr(copy_req_mshr),
      .copy_req_lb(copy_req_lb),
      .copy_req_wbb(copy_req_wbb),
      .copy_done_valid(copy_done_valid),
      .copy_done_mshr(copy_done_mshr),
      .copy_line(copy_line),
      .copy_partid(copy_partid),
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
      .fq_serve(fq_serve),
      .fq_lb_flat(fq_lb_flat),
      .lb_tgt_empty(lb_tgt_empty),
      .dt_fill_done_valid(dt_fill_done_valid),
      .dt_fill_done_lb(dt_fill_done_lb),
      .retire_event(retire_event),
      .mt_snap(mt_snap),
      .mt_snap_all(mt_snap_all),
      .mt_snap_partid(mt_snap_partid),
      .mt_fills_pending(mt_fills_pending),
      .conv_tracked(conv_tracked)
  );

  bll_mshr_lb #(
      .DATA_W(DATA_W),
      .BEATS(BEATS),
      .BEAT_W(BEAT_W),
      .WORDS_BEAT(WORDS_BEAT)
  ) u_lb (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_read_valid(counted_alloc),
      .alloc_line_valid(alloc_line_valid),
      .alloc_lb(alloc_lb),
      .alloc_handle(take_valid ? take_handle : mop_handle),
      .alloc_rows(take_valid ? take_rows : mop_rows),
      .handover_valid(handover_valid),
      .handover_lb(handover_lb),
      .handover_handle(handover_handle),
      .handover_rows(handover_rows),
      .adopt_valid(adopt_valid),
      .adopt_handle(adopt_handle),
      .adopt_rows(adopt_rows),
      .add_read_valid(add_read_valid),
      .merge_valid(merge_valid),
      .mop_lb(mop_lb),
      .mop_handle(mop_handle),
      .mop_rows(mop_rows),
      .mop_mask(mop_mask),
      .mop_wdata(mop_wdata),
      .req_lb(fq_req_lb),
      .req_dirty(req_dirty),
      .req_full(req_full),
      .req_err(req_err),
      .fd_dirty(fd_dirty),
      .fd_full(fd_full),
      .fd_err(fd_err),
      .fd_mask(fd_mask),
      .lb_tgt_full(lb_tgt_full),
      .lb_tgt_empty(lb_tgt_empty),
      .poison_lb(copy_done_lb),
      .poison_seen(copy_poison_seen),
      .mem_r_valid(mem_r_valid),
      .r_lb(r_lb),
      .mem_r_beat(mem_r_beat),
      .mem_r_data(mem_r_data),
      .mem_r_poison(mem_r_poison),
      .mem_r_err(mem_r_err),
      .r_read_err(r_read_err),
      .r_poison(r_poison),
      .copy_wr_valid(copy_wr_valid),
      .copy_wr_ready(copy_wr_ready),
      .copy_wr_lb(copy_wr_lb),
      .copy_wr_beat(copy_wr_beat),
      .copy_wr_data(copy_wr_data),
      .copy_wr_poison(copy_wr_poison),
      .lb_rd_valid(lb_rd_valid),
      .lb_rd_lb(lb_rd_lb),
      .lb_rd_beat(lb_rd_beat),
      .lb_rd_data(lb_rd_data),
      .fq_serve(fq_serve),
      .fq_lb_flat(fq_lb_flat),
      .fq_rd_valid(fq_rd_valid),
      .fq_rd_ready(fq_rd_ready),
      .fq_rd_handle(fq_rd_handle),
      .fq_rd_beat(fq_rd_beat),
      .fq_rd_data(fq_rd_data),
      .fq_rd_err(fq_rd_err),
      .target_event(target_event),
      .wt_req_valid(wt_req_valid),
      .wt_req_ready(wt_req_ready),
      .wt_req_lb(wt_req_lb),
      .wt_req_wbb(wt_req_wbb),
      .wt_req_fq(wt_req_fq),
      .wt_wr_valid(wt_wr_valid),
      .wt_wr_ready(wt_wr_ready),
      .wt_wr_wbb(wt_wr_wbb),
      .wt_wr_data(wt_wr_data),
      .wt_done_valid(wt_done_valid),
      .wt_done_fq(wt_done_fq)
  );

  bll_mshr_wbb #(
      .DATA_W(DATA_W),
      .PARTID_W(PARTID_W),
      .NUM_WREC(NUM_WREC),
      .NUM_PARTIDS(NUM_PARTIDS),
      .BEATS(BEATS),
      .BEAT_W(BEAT_W),
      .WORDS_BEAT(WORDS_BEAT)
  ) u_wbb (
      .clk(clk),
      .rst_n(rst_n),
      .cam_valid(cam_valid),
      .cam_line(cam_line),
      .cam_wrec_hit(cam_wrec_hit),
      .cam_wrec_full(cam_wrec_full),
      .cam_wrec_wbb(cam_wrec_wbb),
      .write_thru_valid(write_thru_valid),
      .write_thru_mark(mark_valid),
      .evict_valid(evict_valid),
      .alloc_read_valid(alloc_read_valid),
      .alloc_read_copy(mop_copy),
      .alloc_mshr(alloc_mshr),
      .mop_line(mop_line),
      .mop_partid(mop_partid),
      .mop_mask(mop_mask),
      .mop_wdata(mop_wdata),
      .mop_copy_wbb(mop_copy_wbb),
      .mop_wbb(mop_wbb),
      .mop_victim_line(mop_victim_line),
      .mop_victim_partid(mop_victim_partid),
      .mshr_wbb_ok(mshr_wbb_ok),
      .mshr_wbb_free(mshr_wbb_free),
      .mshr_blocked(mshr_blocked),
      .write_thru_wrec(write_thru_wrec),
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
      .conv_mask(fd_mask),
      .wt_wr_valid(wt_wr_valid),
      .wt_wr_ready(wt_wr_ready),
      .wt_wr_wbb(wt_wr_wbb),
      .wt_wr_data(wt_wr_data),
      .wbb_wr_valid(wbb_wr_valid),
      .wbb_wr_idx(wbb_wr_idx),
      .wbb_wr_beat(wbb_wr_beat),
      .wbb_wr_data(wbb_wr_data),
      .wbb_wr_poison(wbb_wr_poison),
      .wbb_wr_last(wbb_wr_last),
      .mw_pending(mw_pending),
      .mw_urgent(mw_urgent),
      .mw_take(mw_take),
      .mw_take_partid(mw_take_partid),
      .mw_wrec(mw_wrec),
      .mw_wbb(mw_wbb),
      .mw_line(mw_line),
      .mw_mask(mw_mask),
      .mw_id_free(mw_id_free),
      .wbb_rd_valid(wbb_rd_valid),
      .wbb_rd_idx(wbb_rd_idx),
      .wbb_rd_beat(wbb_rd_beat),
      .wbb_rd_data(wbb_rd_data),
      .wbb_rd_poison(wbb_rd_poison),
      .wbb_release_valid(wbb_release_valid),
      .wbb_release_idx(wbb_release_idx),
      .mem_b_valid(mem_b_valid),
      .mem_b_wrec(mem_b_wrec),
      .mem_b_err(mem_b_err),
      .b_err_valid(b_err_valid),
      .b_err_line(b_err_line),
      .b_err_partid(b_err_partid),
      .copy_req_valid(copy_req_valid),
      .copy_req_ready(copy_req_ready),
      .copy_req_mshr(copy_req_mshr),
      .copy_req_lb(copy_req_lb),
      .copy_req_wbb(copy_req_wbb),
      .copy_done_valid(copy_done_valid),
      .copy_done_mshr(copy_done_mshr),
      .copy_done_lb(copy_done_lb),
      .copy_wr_valid(copy_wr_valid),
      .copy_wr_ready(copy_wr_ready),
      .copy_wr_lb(copy_wr_lb),
      .copy_wr_beat(copy_wr_beat),
      .copy_wr_data(copy_wr_data),
      .copy_wr_poison(copy_wr_poison),
      .mt_snap(mt_snap),
      .conv_tracked(conv_tracked),
      .mt_records_pending(mt_records_pending)
  );

  assign mr_stage = stage_go;
  assign mr_stage_partid = stage_partid;

  assign mt_drained = !mt_fills_pending && !mt_waits_pending && !mt_records_pending;

  // Fill pass flags, held from the first cycle offered. A merge can set dirty
  // or full in the line buffer while the request waits, and the tagpipe adds
  // that merge at T4 itself.
  reg req_wait_reg;
  reg [2:0] req_flags_reg;
  wire [2:0] req_flags = req_wait_reg ? req_flags_reg : {req_dirty, req_full, req_err};

  always @(posedge clk) begin
    if (!rst_n) begin
      req_wait_reg <= 1'b0;
    end else begin
      req_wait_reg <= fq_req_valid && !fq_req_ready;
    end
  end

  always @(posedge clk) begin
    req_flags_reg <= req_flags;
  end

  assign fq_req_dirty = req_flags[2];
  assign fq_req_full = req_flags[1];
  assign fq_req_err = req_flags[0];

  assign mshr_line_event = retire_event || target_event || wait_event;

  // Error log. A memory B error goes out at once. Fill errors wait in a
  // holding register for a cycle without one, and a second fill error that
  // arrives while the first still waits replaces it.
  wire r_err_event = mem_r_valid && mem_r_last && (r_read_err || r_poison);
  wire copy_err_event = copy_done_valid && copy_poison_seen;

  reg r_hold_valid_reg;
  reg [`BLL_ERR_W-1:0] r_hold_type_reg;
  reg [LineW-1:0] r_hold_line_reg;
  reg [PARTID_W-1:0] r_hold_partid_reg;
  reg copy_hold_valid_reg;
  reg [LineW-1:0] copy_hold_line_reg;
  reg [PARTID_W-1:0] copy_hold_partid_reg;
  reg err_valid_reg;
  reg [`BLL_ERR_W-1:0] err_type_reg;
  reg [LineW-1:0] err_line_reg;
  reg [PARTID_W-1:0] err_partid_reg;

  wire emit_r = !b_err_valid && r_hold_valid_reg;
  wire emit_copy = !b_err_valid && !r_hold_valid_reg && copy_hold_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      r_hold_valid_reg <= 1'b0;
      copy_hold_valid_reg <= 1'b0;
      err_valid_reg <= 1'b0;
    end else begin
      err_valid_reg <= b_err_valid || emit_r || emit_copy;
      if (r_err_event) begin
        r_hold_valid_reg <= 1'b1;
      end else if (emit_r) begin
        r_hold_valid_reg <= 1'b0;
      end
      if (copy_err_event) begin
        copy_hold_valid_reg <= 1'b1;
      end else if (emit_copy) begin
        copy_hold_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (r_err_event) begin
      r_hold_type_reg   <= r_read_err ? `BLL_ERR_MEM_READ : `BLL_ERR_MEM_POISON;
      r_hold_line_reg   <= r_line;
      r_hold_partid_reg <= r_partid;
    end
    if (copy_err_event) begin
      copy_hold_line_reg   <= copy_line;
      copy_hold_partid_reg <= copy_partid;
    end
    if (b_err_valid) begin
      err_type_reg   <= `BLL_ERR_MEM_WRITE;
      err_line_reg   <= b_err_line;
      err_partid_reg <= b_err_partid;
    end else if (emit_r) begin
      err_type_reg   <= r_hold_type_reg;
      err_line_reg   <= r_hold_line_reg;
      err_partid_reg <= r_hold_partid_reg;
    end else if (emit_copy) begin
      err_type_reg   <= `BLL_ERR_MEM_POISON;
      err_line_reg   <= copy_hold_line_reg;
      err_partid_reg <= copy_hold_partid_reg;
    end
  end

  assign err_valid = err_valid_reg;
  assign err_type = err_type_reg;
  assign err_line = err_line_reg;
  assign err_partid = err_partid_reg;
  assign err_way = {`BLL_WAY_W{1'b0}};
  assign err_syndrome = 8'd0;

endmodule
