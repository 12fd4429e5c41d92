`include "bll_defs.vh"

// Formal harness for the MSHR table, fill queue and wait queue: one MSHR,
// fill-queue entry or waiting miss per line, and one retirement per fill
module bll_mshr_table_formal #(
    parameter integer PARTID_W    = 1,
    parameter integer NUM_PARTIDS = 1 << PARTID_W,
    parameter integer NUM_MSHR    = 2,
    parameter integer MSHR_IDX_W  = 1,
    parameter integer NUM_FQ      = 4,
    parameter integer FQ_IDX_W    = 2,
    parameter integer NUM_LB      = 8,
    parameter integer LB_IDX_W    = 3,
    parameter integer LINE_W      = 2,
    parameter integer NUM_WAIT    = 2
) (
    input wire clk,
    input wire rst_n,

    input wire              cam_valid,
    input wire [LINE_W-1:0] cam_line,
    input wire [NUM_LB-1:0] lb_tgt_full,
    input wire [NUM_LB-1:0] lb_tgt_empty,

    input wire                       mop_valid,
    input wire [     `BLL_MOP_W-1:0] mop_op,
    input wire                       mop_copy,
    input wire [         LINE_W-1:0] mop_line,
    input wire [       PARTID_W-1:0] mop_partid,
    input wire [       LB_IDX_W-1:0] mop_lb,
    input wire [ `BLL_WBB_IDX_W-1:0] mop_copy_wbb,
    input wire                       mop_installed,
    input wire                       mop_stash,
    input wire                       mop_victim_dirty,
    input wire [         LINE_W-1:0] mop_victim_line,
    input wire [       PARTID_W-1:0] mop_victim_partid,
    input wire                       fd_dirty,
    input wire                       fd_full,
    input wire                       fd_err,
    input wire [       NUM_MSHR-1:0] mshr_blocked,
    input wire                       mr_take,
    input wire [       PARTID_W-1:0] mr_take_partid,
    input wire                       mem_r_valid,
    input wire [     MSHR_IDX_W-1:0] mem_r_mshr,
    input wire                       mem_r_last,
    input wire                       copy_req_ready,
    input wire                       copy_done_valid,
    input wire [     MSHR_IDX_W-1:0] copy_done_mshr,
    input wire                       credit_grant,
    input wire [ `BLL_WBB_IDX_W-1:0] credit_wbb,
    input wire [`BLL_WREC_IDX_W-1:0] credit_wrec,
    input wire                       wt_req_ready,
    input wire                       wt_done_valid,
    input wire [       FQ_IDX_W-1:0] wt_done_fq,
    input wire                       fq_req_ready,
    input wire                       dt_fill_done_valid,
    input wire [       LB_IDX_W-1:0] dt_fill_done_lb,
    input wire                       mt_snap,
    input wire                       mt_snap_all,
    input wire [       PARTID_W-1:0] mt_snap_partid,

    // budget flags and refusals seen by the wait queue
    input wire [    NUM_PARTIDS-1:0] flag_alloc_ok,
    input wire [    NUM_PARTIDS-1:0] flag_under_cap,
    input wire [    NUM_PARTIDS-1:0] flag_within_cap,
    input wire [    NUM_PARTIDS-1:0] flag_under_reserve,
    input wire [    NUM_PARTIDS-1:0] flag_within_reserve,
    input wire                       flag_pool_fits,
    input wire                       refuse_valid,
    input wire                       refuse_record,

    // R beats at the memory port, a cycle ahead of mem_r, and the egress
    input wire                       port_valid,
    input wire [     MSHR_IDX_W-1:0] port_mshr,
    input wire                       port_last,
    input wire [    NUM_PARTIDS-1:0] stage_egress_ok,

    // write-through records and their B
    input wire [`BLL_WREC_IDX_W-1:0] write_thru_wrec,
    input wire                       mem_b_valid,
    input wire [`BLL_WREC_IDX_W-1:0] mem_b_wrec
);

  localparam [2:0] MshrFree = 3'd0;

  wire alloc_read_valid = mop_valid && (mop_op == `BLL_MOP_ALLOC_READ);
  wire alloc_wait_valid = mop_valid && (mop_op == `BLL_MOP_ALLOC_WAIT);
  wire alloc_line_valid = mop_valid && (mop_op == `BLL_MOP_ALLOC_LINE);
  wire write_thru_valid = mop_valid && (mop_op == `BLL_MOP_WRITE_THRU);
  wire fill_done_valid = mop_valid && (mop_op == `BLL_MOP_FILL_DONE);
  wire allocating = alloc_read_valid || alloc_line_valid || alloc_wait_valid;
  wire takes_lb = alloc_read_valid || alloc_line_valid;
  wire line_op = allocating || write_thru_valid;

  /* verilator lint_off UNUSEDSIGNAL */
  wire cam_lb_hit;
  wire [LB_IDX_W-1:0] cam_lb_idx;
  wire cam_lb_closed;
  wire cam_tgt_full;
  wire [MSHR_IDX_W-1:0] alloc_mshr;
  wire [LB_IDX_W-1:0] alloc_lb;
  wire mshr_fq_ok;
  wire mshr_fq_force;
  wire free_valid;
  wire [PARTID_W-1:0] free_partid;
  wire free_sure;
  wire [PARTID_W-1:0] free_sure_partid;
  wire [NUM_PARTIDS-1:0] mr_pending;
  wire [MSHR_IDX_W-1:0] mr_mshr;
  wire [LINE_W-1:0] mr_line;
  wire [LB_IDX_W-1:0] r_lb;
  wire [LINE_W-1:0] r_line;
  wire [PARTID_W-1:0] r_partid;
  wire copy_req_valid;
  wire [MSHR_IDX_W-1:0] copy_req_mshr;
  wire [LB_IDX_W-1:0] copy_req_lb;
  wire [`BLL_WBB_IDX_W-1:0] copy_req_wbb;
  wire [LINE_W-1:0] copy_line;
  wire [PARTID_W-1:0] copy_partid;
  wire credit_req;
  wire conv_valid;
  wire [1:0] conv_kind;
  wire [`BLL_WBB_IDX_W-1:0] conv_wbb;
  wire [`BLL_WREC_IDX_W-1:0] conv_wrec;
  wire [LINE_W-1:0] conv_line;
  wire [PARTID_W-1:0] conv_partid;
  wire wt_req_valid;
  wire [LB_IDX_W-1:0] wt_req_lb;
  wire [`BLL_WBB_IDX_W-1:0] wt_req_wbb;
  wire [FQ_IDX_W-1:0] wt_req_fq;
  wire fq_req_valid;
  wire [LB_IDX_W-1:0] fq_req_lb;
  wire [LINE_W-1:0] fq_req_line;
  wire [PARTID_W-1:0] fq_req_partid;
  wire [`BLL_WBB_IDX_W-1:0] fq_req_wbb;
  wire fq_req_stash;
  wire [NUM_FQ-1:0] fq_serve;
  wire [NUM_FQ*LB_IDX_W-1:0] fq_lb_flat;
  wire retire_event;
  wire mt_fills_pending;
  wire conv_tracked;
  wire wait_cam_staged;
  wire line_wait;
  wire [`BLL_HANDLE_W-1:0] adopt_handle;
  wire [1:0] adopt_rows;
  wire adopt_tracked;
  wire take_record_valid;
  wire [`BLL_WREC_IDX_W-1:0] take_record;
  wire handover_record_valid;
  wire [`BLL_WREC_IDX_W-1:0] handover_record;
  wire [NUM_PARTIDS-1:0] wait_ok;
  wire [NUM_PARTIDS-1:0] wait_any;
  wire [NUM_PARTIDS-1:0] own_hold;
  wire [3:0] wait_free;
  wire take_hold;
  wire take_valid;
  wire [LINE_W-1:0] take_line;
  wire [PARTID_W-1:0] take_partid;
  wire [`BLL_HANDLE_W-1:0] take_handle;
  wire [1:0] take_rows;
  wire take_tracked;
  wire handover_valid;
  wire [LINE_W-1:0] handover_line;
  wire [`BLL_HANDLE_W-1:0] handover_handle;
  wire [1:0] handover_rows;
  wire handover_tracked;
  wire [LB_IDX_W-1:0] handover_lb;
  wire [PARTID_W-1:0] stage_partid;
  wire stage_room;
  wire stage_go;
  wire [LINE_W-1:0] stage_line;
  wire stage_done;
  wire wait_pending;
  wire wait_event;
  /* verilator lint_on UNUSEDSIGNAL */

  wire adopt_valid = (alloc_read_valid || alloc_line_valid) && line_wait;
  wire mark_valid = write_thru_valid && line_wait;

  bll_mshr_wait #(
      .PARTID_W(PARTID_W),
      .NUM_PARTIDS(NUM_PARTIDS),
      .BEATS(2),
      .MSHR_IDX_W(MSHR_IDX_W),
      .NUM_WAIT(NUM_WAIT),
      .LINE_W(LINE_W)
  ) waitq (
      .clk(clk),
      .rst_n(rst_n),
      .enq_valid(alloc_wait_valid),
      .enq_line(mop_line),
      .enq_partid(mop_partid),
      .enq_handle({`BLL_HANDLE_W{1'b0}}),
      .enq_rows(2'b01),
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
      .alloc_ok(flag_alloc_ok),
      .under_cap(flag_under_cap),
      .within_cap(flag_within_cap),
      .under_reserve(flag_under_reserve),
      .within_reserve(flag_within_reserve),
      .pool_fits(flag_pool_fits),
      .refuse_valid(refuse_valid),
      .refuse_record(refuse_record),
      .accept_valid(alloc_read_valid || alloc_wait_valid),
      .mop_partid(mop_partid),
      .wait_ok(wait_ok),
      .wait_any(wait_any),
      .wait_limit(),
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
      .stage_beat(port_valid && !port_last),
      .stage_mshr(port_mshr),
      .stage_partid(stage_partid),
      .stage_egress_ok(stage_egress_ok),
      .stage_room(stage_room),
      .mem_r_valid(mem_r_valid),
      .mem_r_last(mem_r_last),
      .mem_r_mshr(mem_r_mshr),
      .stage_go(stage_go),
      .stage_line(stage_line),
      .stage_done(stage_done),
      .mt_snap(mt_snap),
      .mt_snap_all(mt_snap_all),
      .mt_snap_partid(mt_snap_partid),
      .wait_pending(wait_pending),
      .line_event(wait_event)
  );

  bll_mshr_table #(
      .PARTID_W(PARTID_W),
      .NUM_PARTIDS(NUM_PARTIDS),
      .NUM_MSHR(NUM_MSHR),
      .MSHR_IDX_W(MSHR_IDX_W),
      .NUM_FQ(NUM_FQ),
      .FQ_IDX_W(FQ_IDX_W),
      .NUM_LB(NUM_LB),
      .LB_IDX_W(LB_IDX_W),
      .LINE_W(LINE_W)
  ) dut (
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
      .mshr_fq_ok(mshr_fq_ok),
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
      .stage_mshr(port_mshr),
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

  integer index;

  // Reset in the first cycle
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  always @(*) if (!started_reg) assume (!rst_n);

  // Tagpipe side. The CAM is asked at T2 and answers at T3, and an
  // allocation at T4 follows a CAM miss for its own line. The same-set
  // interlock keeps a second allocation of the line out of the two cycles
  // before it, which the CAM answer cannot reflect yet.
  reg t3_valid_reg;
  reg [LINE_W-1:0] t3_line_reg;
  reg t4_valid_reg;
  reg [LINE_W-1:0] t4_line_reg;
  reg t4_miss_reg;
  reg alloc_one_reg;
  reg [LINE_W-1:0] alloc_one_line_reg;
  reg alloc_two_reg;
  reg [LINE_W-1:0] alloc_two_line_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      t3_valid_reg  <= 1'b0;
      t4_valid_reg  <= 1'b0;
      alloc_one_reg <= 1'b0;
      alloc_two_reg <= 1'b0;
    end else begin
      t3_valid_reg  <= cam_valid;
      t4_valid_reg  <= t3_valid_reg;
      alloc_one_reg <= line_op;
      alloc_two_reg <= alloc_one_reg;
    end
    t3_line_reg <= cam_line;
    t4_line_reg <= t3_line_reg;
    t4_miss_reg <= !cam_lb_hit;
    alloc_one_line_reg <= mop_line;
    alloc_two_line_reg <= alloc_one_line_reg;
  end

  // Environment state: MSHRs in use, reads sent, copies started, fill
  // passes granted, write-through copies started, data writes owed
  reg [3:0] mshr_count_reg;
  reg [NUM_MSHR-1:0] issued_reg;
  reg [NUM_MSHR-1:0] copying_reg;
  reg [NUM_LB-1:0] pass_open_reg;
  reg [NUM_FQ-1:0] wt_started_reg;
  reg [NUM_LB-1:0] data_owed_reg;

  // The memory port: a read is outstanding there from its take, or from the
  // hand-over of a staged MSHR, to its last beat, and mem_r repeats the port
  // a cycle later
  reg [NUM_MSHR-1:0] port_out_reg;
  reg [NUM_MSHR-1:0] port_first_reg;
  reg port_valid_reg;
  reg [MSHR_IDX_W-1:0] port_mshr_reg;
  reg port_last_reg;

  // Line buffers as the harness sees them: taken at an allocation, closed at
  // FILL_DONE and freed at retirement
  reg [NUM_LB-1:0] lb_busy_reg;
  reg [NUM_LB-1:0] lb_closed_reg;
  reg [NUM_LB-1:0] retire_lbs;

  always @(*) begin
    retire_lbs = '0;
    for (index = 0; index < NUM_FQ; index = index + 1) begin
      if (dut.u_fq.fq_retire_vec[index]) retire_lbs[fq_lb_flat[index*LB_IDX_W+:LB_IDX_W]] = 1'b1;
    end
  end

  wire read_take_valid = mr_take && mr_pending[mr_take_partid];

  always @(posedge clk) begin
    port_mshr_reg <= port_mshr;
    port_last_reg <= port_last;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mshr_count_reg <= 4'd0;
      issued_reg <= '0;
      copying_reg <= '0;
      pass_open_reg <= '0;
      wt_started_reg <= '0;
      data_owed_reg <= '0;
      lb_busy_reg <= '0;
      lb_closed_reg <= '0;
      port_out_reg <= '0;
      port_first_reg <= '0;
      port_valid_reg <= 1'b0;
    end else begin
      port_valid_reg <= port_valid;
      if (port_valid) begin
        port_first_reg[port_mshr] <= !port_last;
        if (port_last) port_out_reg[port_mshr] <= 1'b0;
      end
      if (read_take_valid) port_out_reg[mr_mshr] <= 1'b1;
      if (stage_done) port_out_reg[mem_r_mshr] <= 1'b1;
      mshr_count_reg <= mshr_count_reg + ((alloc_read_valid || take_valid) ? 4'd1 : 4'd0) -
          ((free_valid && !handover_valid) ? 4'd1 : 4'd0);
      if (mem_r_valid && mem_r_last) issued_reg[mem_r_mshr] <= 1'b0;
      if (read_take_valid) issued_reg[mr_mshr] <= 1'b1;
      if (stage_done) issued_reg[mem_r_mshr] <= 1'b1;
      if (copy_req_valid && copy_req_ready) copying_reg[copy_req_mshr] <= 1'b1;
      if (copy_done_valid) copying_reg[copy_done_mshr] <= 1'b0;
      if (fq_req_valid && fq_req_ready) pass_open_reg[fq_req_lb] <= 1'b1;
      if (fill_done_valid) pass_open_reg[mop_lb] <= 1'b0;
      if (wt_req_valid && wt_req_ready) wt_started_reg[wt_req_fq] <= 1'b1;
      if (wt_done_valid) wt_started_reg[wt_done_fq] <= 1'b0;
      if (fill_done_valid && mop_installed) data_owed_reg[mop_lb] <= 1'b1;
      if (dt_fill_done_valid) data_owed_reg[dt_fill_done_lb] <= 1'b0;
      lb_busy_reg <= (lb_busy_reg & ~retire_lbs) | ((takes_lb || take_valid) ? (1 << alloc_lb) : '0) |
          (handover_valid ? (1 << handover_lb) : '0);
      lb_closed_reg <= (lb_closed_reg & ~retire_lbs) | (fill_done_valid ? (1 << mop_lb) : '0);
    end
  end

  // Environment rules from the unit interfaces
  always @(*) begin
    if (!rst_n) begin
      assume (!cam_valid && !mop_valid && !mr_take && !mem_r_valid && !copy_done_valid);
      assume (!credit_grant && !wt_done_valid && !dt_fill_done_valid && !mt_snap);
    end
    if (line_op) begin
      assume (t4_valid_reg && t4_miss_reg && (t4_line_reg == mop_line));
      assume (!(alloc_one_reg && alloc_one_line_reg == mop_line));
      assume (!(alloc_two_reg && alloc_two_line_reg == mop_line));
    end
    if (alloc_read_valid) assume (mshr_count_reg < NUM_MSHR);
    // The budget's flags: a take needs a free MSHR, and T4 allocates nothing
    // while a take is chosen
    if (take_valid) assume (mshr_count_reg < NUM_MSHR);
    if (take_hold) assume (!alloc_read_valid && !alloc_line_valid);
    if (alloc_wait_valid) assume (wait_ok[mop_partid] && !line_wait);
    if (alloc_line_valid) assume (mshr_fq_ok);
    if (fill_done_valid) begin
      assume (mop_lb < NUM_LB);
      assume (pass_open_reg[mop_lb]);
      assume (!(mop_installed && fd_err && !fd_full));
    end
    if (mr_take) assume (mr_pending[mr_take_partid]);
    if (mem_r_valid) assume (issued_reg[mem_r_mshr]);
    if (port_valid) assume (port_out_reg[port_mshr] && (port_last == port_first_reg[port_mshr]));
    assume (mem_r_valid == port_valid_reg);
    if (mem_r_valid) assume ((mem_r_mshr == port_mshr_reg) && (mem_r_last == port_last_reg));
    if (copy_done_valid) assume (copying_reg[copy_done_mshr]);
    if (credit_grant) assume (credit_req);
    if (wt_done_valid) assume (wt_started_reg[wt_done_fq]);
    if (dt_fill_done_valid) assume (dt_fill_done_lb < NUM_LB && data_owed_reg[dt_fill_done_lb]);
  end

  // One MSHR or fill-queue entry per line: an allocation finds none
  reg line_taken;
  always @(*) begin
    line_taken = 1'b0;
    for (index = 0; index < NUM_MSHR; index = index + 1) begin
      if (dut.mshr_state_reg[index] != MshrFree && dut.mshr_line_reg[index] == mop_line) line_taken = 1'b1;
    end
    for (index = 0; index < NUM_FQ; index = index + 1) begin
      if (dut.u_fq.fq_busy_reg[index] && dut.u_fq.fq_line_reg[index] == mop_line) begin
        line_taken = 1'b1;
      end
    end
    if (rst_n && allocating) assert (!line_taken);
  end

  // The waiting misses join the rule: a waiting miss of an allocation's line
  // is the one carried from T2 and leaves with the allocation, and a take or
  // hand-over finds no MSHR or fill-queue entry
  reg wait_taken;
  reg take_taken;
  reg handover_taken;
  always @(*) begin
    wait_taken = 1'b0;
    take_taken = 1'b0;
    handover_taken = 1'b0;
    for (index = 0; index < NUM_WAIT; index = index + 1) begin
      if (waitq.valid_reg[index] && waitq.line_reg[index] == mop_line) wait_taken = 1'b1;
    end
    for (index = 0; index < NUM_MSHR; index = index + 1) begin
      if (dut.mshr_state_reg[index] != MshrFree && dut.mshr_line_reg[index] == take_line) take_taken = 1'b1;
      if (dut.mshr_state_reg[index] != MshrFree && dut.mshr_line_reg[index] == handover_line) begin
        handover_taken = 1'b1;
      end
    end
    for (index = 0; index < NUM_FQ; index = index + 1) begin
      if (dut.u_fq.fq_busy_reg[index] && dut.u_fq.fq_line_reg[index] == take_line) take_taken = 1'b1;
      if (dut.u_fq.fq_busy_reg[index] && dut.u_fq.fq_line_reg[index] == handover_line) handover_taken = 1'b1;
    end
    if (rst_n) begin
      if (alloc_wait_valid) assert (!wait_taken);
      if (alloc_read_valid || alloc_line_valid || write_thru_valid) assert (wait_taken == line_wait);
      if (take_valid) assert (!take_taken);
      if (handover_valid) assert (!handover_taken && free_valid);
      if (take_valid && handover_valid) assert (take_line != handover_line);
      if (handover_valid) assert (!lb_busy_reg[handover_lb]);
      if (handover_valid && (takes_lb || take_valid)) assert (handover_lb != alloc_lb);
    end
  end

  // Every cycle, a waiting miss shares its line with no other waiting miss,
  // MSHR or fill-queue entry, and a held entry gets no MSHR
  reg wait_shared;
  integer other;
  always @(*) begin
    wait_shared = 1'b0;
    for (index = 0; index < NUM_WAIT; index = index + 1) begin
      if (waitq.valid_reg[index]) begin
        for (other = 0; other < NUM_WAIT; other = other + 1) begin
          if (other != index && waitq.valid_reg[other] && waitq.line_reg[other] == waitq.line_reg[index]) begin
            wait_shared = 1'b1;
          end
        end
        for (other = 0; other < NUM_MSHR; other = other + 1) begin
          if (dut.mshr_state_reg[other] != MshrFree && dut.mshr_line_reg[other] == waitq.line_reg[index]) begin
            wait_shared = 1'b1;
          end
        end
        for (other = 0; other < NUM_FQ; other = other + 1) begin
          if (dut.u_fq.fq_busy_reg[other] && dut.u_fq.fq_line_reg[other] == waitq.line_reg[index]) begin
            wait_shared = 1'b1;
          end
        end
      end
    end
    if (rst_n) begin
      assert (!wait_shared);
      assert ((waitq.take_sel & waitq.locked) == '0);
      if (!stage_done) assert ((waitq.handover_hit & waitq.locked) == '0);
      if (stage_go) assert ((waitq.stage_hit & (waitq.locked | waitq.record_hold_reg)) == '0);
    end
  end

  // Staged hand-overs: the claimed entry is taken by nothing else, the
  // reserved fill-queue entry is free until the staged MSHR moves into it,
  // and the move and hand-over happen at its last beat
  always @(*) begin
    if (rst_n) begin
      if (waitq.stage_valid_reg) begin
        assert (waitq.claim_reg != '0 && (waitq.claim_reg & (waitq.claim_reg - 1'b1)) == '0);
        assert ((waitq.claim_reg & ~waitq.valid_reg) == '0);
        assert (dut.u_fq.reserved_reg == (1 << dut.u_fq.reserved_idx_reg));
        assert (!dut.u_fq.fq_busy_reg[dut.u_fq.reserved_idx_reg]);
      end else begin
        assert (waitq.claim_reg == '0 && dut.u_fq.reserved_reg == '0);
      end
      if (take_valid) assert ((waitq.take_sel & waitq.claim_reg) == '0);
      if (handover_valid && !stage_done) assert ((waitq.handover_hit & waitq.claim_reg) == '0);
      if (stage_go) assert ((waitq.stage_hit & (waitq.take_sel | waitq.handover_hit)) == '0);
      if (stage_done) assert (handover_valid && dut.move_valid && dut.move_mshr == mem_r_mshr);
    end
  end

  // Exactly one retirement per fill. FILL_DONE finds exactly one entry, only
  // a busy closed entry retires, a busy entry leaves only by retiring, and
  // a line buffer is retired once after its FILL_DONE and not reused before.
  wire [NUM_FQ-1:0] fill_done_hit = dut.u_fq.fq_fill_done_hit;
  wire [NUM_FQ-1:0] retire_vec = dut.u_fq.fq_retire_vec;
  wire [NUM_FQ-1:0] busy_vec = dut.u_fq.fq_busy_reg;
  wire [NUM_FQ-1:0] closed_vec = dut.u_fq.fq_closed_vec;
  reg [NUM_FQ-1:0] kept_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      kept_reg <= '0;
    end else begin
      kept_reg <= busy_vec & ~retire_vec;
    end
  end

  always @(*) begin
    if (rst_n && fill_done_valid) begin
      assert (fill_done_hit != '0 && (fill_done_hit & (fill_done_hit - 1'b1)) == '0);
    end
    if (rst_n) begin
      assert ((retire_vec & ~(busy_vec & closed_vec)) == '0);
      assert ((kept_reg & ~busy_vec) == '0);
      assert ((retire_lbs & ~(lb_busy_reg & lb_closed_reg)) == '0);
      if (takes_lb || take_valid) assert (!lb_busy_reg[alloc_lb]);
    end
  end

  // Reachability
  always @(*) begin
    if (rst_n) begin
      cover (retire_event && allocating);
      cover (handover_valid);
      if (NUM_FQ >= 3) begin
        cover (stage_done);
        cover (stage_go && stage_done);
      end
      cover (take_valid && handover_valid);
      cover (adopt_valid && alloc_read_valid);
      cover (adopt_valid && alloc_line_valid);
      cover (mark_valid);
      cover (handover_valid && handover_record_valid);
      cover (mshr_count_reg == NUM_MSHR && busy_vec == '1);
      cover (retire_vec != '0 && !dut.u_fq.fq_installed_reg[0] && dut.u_fq.fq_wt_started_reg[0]);
    end
  end

endmodule
