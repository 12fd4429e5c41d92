`include "bll_defs.vh"

// Trace of read steps in slice 0 for the isolation test, written to
// bll_probe.trace while the test keeps a nonzero phase in bll_probe.phase.
module bll_tagpipe_probe_sva #(
    parameter integer PARTID_W = 5
) (
    input wire clk,
    input wire rst_n,
    input wire [2:0] slice_id,

    // upstream port
    input wire s_axi_arvalid,
    input wire s_axi_arready,
    input wire [`BLL_AXI_ID_W-1:0] s_axi_arid,
    input wire [`BLL_USER_PARTID_W-1:0] ar_user_partid,
    input wire s_axi_rvalid,
    input wire s_axi_rready,
    input wire s_axi_rlast,

    // ingress
    input wire ar_accept,
    input wire [`BLL_ROB_IDX_W-1:0] ar_index,
    input wire [PARTID_W-1:0] ar_partid,
    input wire ig_req_valid,
    input wire ig_req_ready,
    input wire ig_req_write,
    input wire [`BLL_HANDLE_W-1:0] ig_req_handle,
    input wire beat_fire,
    input wire [`BLL_ROB_IDX_W-1:0] active_index,
    input wire [`BLL_ROB_IDX_W-1:0] r_index,

    // tagpipe T0 and T4
    input wire t0_valid,
    input wire t0_write,
    input wire [`BLL_HANDLE_W-1:0] t0_handle,
    input wire t0_grant,
    input wire t0_eligible,
    input wire t0_pipe_busy,
    input wire t0_queue_busy,
    input wire t0_lock_busy,
    input wire t0_young_valid,
    input wire t0_young_write,
    input wire [`BLL_HANDLE_W-1:0] t0_young_handle,
    input wire t0_young_grant,
    input wire t0_young_eligible,
    input wire t0_young_set_busy,
    input wire t0_fill_valid,
    input wire t0_fill_grant,
    input wire tp_rsp_valid,
    input wire tp_rsp_write,
    input wire [`BLL_HANDLE_W-1:0] tp_rsp_handle,
    input wire [`BLL_RSP_W-1:0] tp_rsp_code,

    // data unit
    input wire dop_valid,
    input wire [`BLL_DOP_W-1:0] dop_op,
    input wire [`BLL_HANDLE_W-1:0] dop_handle,
    input wire dt_rd_valid,
    input wire [`BLL_HANDLE_W-1:0] dt_rd_handle,
    input wire fq_rd_valid,
    input wire fq_rd_ready,
    input wire [`BLL_HANDLE_W-1:0] fq_rd_handle,

    // miss side
    input wire mop_valid,
    input wire [`BLL_MOP_W-1:0] mop_op,
    input wire [`BLL_HANDLE_W-1:0] mop_handle,
    input wire [PARTID_W-1:0] mop_partid,
    input wire [`BLL_LB_IDX_W-1:0] mop_lb,
    input wire [`BLL_MSHR_IDX_W-1:0] alloc_mshr,
    input wire [`BLL_LB_IDX_W-1:0] alloc_lb,
    input wire mr_take,
    input wire [`BLL_MSHR_IDX_W-1:0] mr_mshr,
    input wire m_axi_arvalid,
    input wire m_axi_arready,
    input wire [`BLL_MEM_ID_W-1:0] m_axi_arid,
    input wire mem_r_valid,
    input wire [`BLL_MSHR_IDX_W-1:0] mem_r_mshr,
    input wire mem_r_last,
    input wire mshr_free,
    input wire mshr_free_waited,
    input wire [`BLL_MSHR_IDX_W-1:0] mshr_free_index,
    input wire fq_req_valid,
    input wire fq_req_ready,
    input wire [`BLL_LB_IDX_W-1:0] fq_req_lb
);

  localparam integer PollCycles = 64;

  integer trace_file;
  integer phase_file;
  integer phase;
  integer scanned;
  integer cycle;

  // Cycle count
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  // Phase poll. File reads need blocking assignments.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      trace_file = 0;
      phase = 0;
    end else if (slice_id == 3'd0 && (cycle % PollCycles) == 0) begin
      phase_file = $fopen("bll_probe.phase", "r");
      if (phase_file != 0) begin
        scanned = $fscanf(phase_file, "%d", phase);
        if (scanned != 1) begin
          phase = 0;
        end
        $fclose(phase_file);
      end else begin
        phase = 0;
      end
      if (phase != 0 && trace_file == 0) begin
        trace_file = $fopen("bll_probe.trace", "w");
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // Events
  wire enabled = rst_n && (phase != 0) && (trace_file != 0);

  always @(posedge clk) begin
    if (enabled) begin
      if (s_axi_arvalid && s_axi_arready) begin
        $fwrite(trace_file, "%0d %0d A %0d %0d\n", phase, cycle, s_axi_arid, ar_user_partid);
      end
      if (ar_accept) begin
        $fwrite(trace_file, "%0d %0d K %0d %0d\n", phase, cycle, ar_index, ar_partid);
      end
      if (ig_req_valid && ig_req_ready && !ig_req_write) begin
        $fwrite(trace_file, "%0d %0d I %0d\n", phase, cycle, ig_req_handle);
      end
      if (t0_valid && !t0_write) begin
        if (t0_grant) begin
          $fwrite(trace_file, "%0d %0d G %0d\n", phase, cycle, t0_handle);
        end else if (t0_pipe_busy || t0_queue_busy || t0_lock_busy) begin
          $fwrite(trace_file, "%0d %0d W %0d set %0d\n", phase, cycle, t0_handle, t0_fill_valid);
        end else if (t0_eligible) begin
          $fwrite(trace_file, "%0d %0d W %0d arb %0d\n", phase, cycle, t0_handle, t0_fill_grant);
        end else begin
          $fwrite(trace_file, "%0d %0d W %0d bank 0\n", phase, cycle, t0_handle);
        end
      end
      if (t0_young_valid && !t0_young_write) begin
        if (t0_young_grant) begin
          $fwrite(trace_file, "%0d %0d G %0d\n", phase, cycle, t0_young_handle);
        end else if (t0_young_set_busy) begin
          $fwrite(trace_file, "%0d %0d W %0d set %0d\n", phase, cycle, t0_young_handle,
                  t0_fill_valid);
        end else if (t0_young_eligible) begin
          $fwrite(trace_file, "%0d %0d W %0d arb %0d\n", phase, cycle, t0_young_handle,
                  t0_fill_grant);
        end else begin
          $fwrite(trace_file, "%0d %0d W %0d bank 0\n", phase, cycle, t0_young_handle);
        end
      end
      if (tp_rsp_valid && !tp_rsp_write) begin
        $fwrite(trace_file, "%0d %0d T %0d %0d\n", phase, cycle, tp_rsp_handle, tp_rsp_code);
      end
      if (dop_valid && dop_op == `BLL_DOP_READ) begin
        $fwrite(trace_file, "%0d %0d D %0d\n", phase, cycle, dop_handle);
      end
      if (dt_rd_valid) begin
        $fwrite(trace_file, "%0d %0d B %0d\n", phase, cycle, dt_rd_handle);
      end
      if (fq_rd_valid && fq_rd_ready) begin
        $fwrite(trace_file, "%0d %0d Q %0d\n", phase, cycle, fq_rd_handle);
      end
      if (beat_fire) begin
        $fwrite(trace_file, "%0d %0d F %0d\n", phase, cycle, active_index);
      end
      if (s_axi_rvalid && s_axi_rready) begin
        $fwrite(trace_file, "%0d %0d R %0d %0d\n", phase, cycle, r_index, s_axi_rlast);
      end
      if (mop_valid && mop_op == `BLL_MOP_ALLOC_READ) begin
        $fwrite(trace_file, "%0d %0d M %0d %0d %0d %0d\n", phase, cycle, mop_handle, alloc_mshr,
                alloc_lb, mop_partid);
      end
      if (mop_valid && mop_op == `BLL_MOP_FILL_DONE) begin
        $fwrite(trace_file, "%0d %0d Z %0d\n", phase, cycle, mop_lb);
      end
      if (mr_take) begin
        $fwrite(trace_file, "%0d %0d E %0d\n", phase, cycle, mr_mshr);
      end
      if (m_axi_arvalid && m_axi_arready) begin
        $fwrite(trace_file, "%0d %0d H %0d\n", phase, cycle, m_axi_arid);
      end
      if (mem_r_valid) begin
        $fwrite(trace_file, "%0d %0d V %0d %0d\n", phase, cycle, mem_r_mshr, mem_r_last);
      end
      if (mshr_free) begin
        $fwrite(trace_file, "%0d %0d X %0d %0d\n", phase, cycle, mshr_free_index, mshr_free_waited);
      end
      if (fq_req_valid && fq_req_ready) begin
        $fwrite(trace_file, "%0d %0d L %0d\n", phase, cycle, fq_req_lb);
      end
      if (t0_fill_valid && t0_fill_grant) begin
        $fwrite(trace_file, "%0d %0d P 0\n", phase, cycle);
      end
      $fflush(trace_file);
    end
  end

endmodule

bind bll_slice bll_tagpipe_probe_sva #(
    .PARTID_W(PARTID_W)
) u_bll_tagpipe_probe (
    .clk(clk),
    .rst_n(rst_n),
    .slice_id(slice_id),
    .s_axi_arvalid(s_axi_arvalid),
    .s_axi_arready(s_axi_arready),
    .s_axi_arid(s_axi_arid),
    .ar_user_partid(s_axi_aruser[`BLL_USER_PARTID_LSB+:`BLL_USER_PARTID_W]),
    .s_axi_rvalid(s_axi_rvalid),
    .s_axi_rready(s_axi_rready),
    .s_axi_rlast(s_axi_rlast),
    .ar_accept(u_ingress.u_read.ar_accept),
    .ar_index(u_ingress.u_read.free_index),
    .ar_partid(u_ingress.u_read.head_partid),
    .ig_req_valid(ig_req_valid),
    .ig_req_ready(ig_req_ready),
    .ig_req_write(ig_req_write),
    .ig_req_handle(ig_req_handle),
    .beat_fire(u_ingress.u_read.beat_fire),
    .active_index(u_ingress.u_read.active_index),
    .r_index(u_ingress.u_read.release_entry),
    .t0_valid(u_tagpipe.u_admit.ig_hold_valid),
    .t0_write(u_tagpipe.u_admit.ig_write),
    .t0_handle(u_tagpipe.u_admit.ig_hold[`BLL_LINE_BITS+`BLL_LINE_BYTES+:`BLL_HANDLE_W]),
    .t0_grant(u_tagpipe.u_admit.ig_old_grant),
    .t0_eligible(u_tagpipe.u_admit.eligible[4]),
    .t0_pipe_busy(u_tagpipe.u_admit.pipe_busy[4] || u_tagpipe.u_admit.reserved[4]),
    .t0_queue_busy(u_tagpipe.u_admit.queue_busy[4]),
    .t0_lock_busy(u_tagpipe.u_admit.lock_busy[4]),
    .t0_young_valid(u_tagpipe.u_admit.ig_young_valid),
    .t0_young_write(u_tagpipe.u_admit.ig_young_write),
    .t0_young_handle(u_tagpipe.u_admit.ig_young[`BLL_LINE_BITS+`BLL_LINE_BYTES+:`BLL_HANDLE_W]),
    .t0_young_grant(u_tagpipe.u_admit.ig_young_grant),
    .t0_young_eligible(u_tagpipe.u_admit.eligible[6]),
    .t0_young_set_busy(u_tagpipe.u_admit.pipe_busy[6] || u_tagpipe.u_admit.queue_busy[6] ||
                       u_tagpipe.u_admit.lock_busy[6] || u_tagpipe.u_admit.reserved[6]),
    .t0_fill_valid(u_tagpipe.u_admit.fill_hold_valid),
    .t0_fill_grant(u_tagpipe.u_admit.grant_value[1]),
    .tp_rsp_valid(tp_rsp_valid),
    .tp_rsp_write(tp_rsp_write),
    .tp_rsp_handle(tp_rsp_handle),
    .tp_rsp_code(tp_rsp_code),
    .dop_valid(dop_valid),
    .dop_op(dop_op),
    .dop_handle(dop_handle),
    .dt_rd_valid(dt_rd_valid),
    .dt_rd_handle(dt_rd_handle),
    .fq_rd_valid(fq_rd_valid),
    .fq_rd_ready(fq_rd_ready),
    .fq_rd_handle(fq_rd_handle),
    .mop_valid(mop_valid),
    .mop_op(mop_op),
    .mop_handle(mop_handle),
    .mop_partid(mop_partid),
    .mop_lb(mop_lb),
    .alloc_mshr(u_mshr.u_table.alloc_mshr),
    .alloc_lb(u_mshr.u_table.alloc_lb),
    .mr_take(mr_take),
    .mr_mshr(mr_mshr),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_arid(m_axi_arid),
    .mem_r_valid(mem_r_valid),
    .mem_r_mshr(mem_r_mshr),
    .mem_r_last(mem_r_last),
    .mshr_free(u_mshr.u_table.move_valid),
    .mshr_free_waited(u_mshr.u_table.move_from_data),
    .mshr_free_index(u_mshr.u_table.move_mshr),
    .fq_req_valid(fq_req_valid),
    .fq_req_ready(fq_req_ready),
    .fq_req_lb(fq_req_lb)
);
