`include "bll_defs.vh"

// One cache slice: ingress, tag pipeline, MSHRs and fill queue, data banks,
// memory egress, the occupancy ring stop and the slice's configuration stop.
module bll_slice #(
    parameter integer NUM_SLICES  = 8,
    parameter integer SET_W       = 11,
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
    input wire [2:0] slice_id,

    // upstream AXI4 slave
    input  wire [  `BLL_AXI_ID_W-1:0] s_axi_awid,
    input  wire [    `BLL_ADDR_W-1:0] s_axi_awaddr,
    input  wire [                7:0] s_axi_awlen,
    input  wire [                2:0] s_axi_awsize,
    input  wire [                1:0] s_axi_awburst,
    input  wire                       s_axi_awlock,
    input  wire [                3:0] s_axi_awcache,
    input  wire [                2:0] s_axi_awprot,
    input  wire [                3:0] s_axi_awqos,
    input  wire [`BLL_AXI_USER_W-1:0] s_axi_awuser,
    input  wire                       s_axi_awvalid,
    output wire                       s_axi_awready,
    input  wire [         DATA_W-1:0] s_axi_wdata,
    input  wire [       DATA_W/8-1:0] s_axi_wstrb,
    input  wire                       s_axi_wlast,
    input  wire                       s_axi_wvalid,
    output wire                       s_axi_wready,
    output wire [  `BLL_AXI_ID_W-1:0] s_axi_bid,
    output wire [                1:0] s_axi_bresp,
    output wire                       s_axi_bvalid,
    input  wire                       s_axi_bready,
    input  wire [  `BLL_AXI_ID_W-1:0] s_axi_arid,
    input  wire [    `BLL_ADDR_W-1:0] s_axi_araddr,
    input  wire [                7:0] s_axi_arlen,
    input  wire [                2:0] s_axi_arsize,
    input  wire [                1:0] s_axi_arburst,
    input  wire                       s_axi_arlock,
    input  wire [                3:0] s_axi_arcache,
    input  wire [                2:0] s_axi_arprot,
    input  wire [                3:0] s_axi_arqos,
    input  wire [`BLL_AXI_USER_W-1:0] s_axi_aruser,
    input  wire                       s_axi_arvalid,
    output wire                       s_axi_arready,
    output wire [  `BLL_AXI_ID_W-1:0] s_axi_rid,
    output wire [         DATA_W-1:0] s_axi_rdata,
    output wire [                1:0] s_axi_rresp,
    output wire                       s_axi_rlast,
    output wire                       s_axi_rvalid,
    input  wire                       s_axi_rready,

    // memory AXI4 master
    output wire [  `BLL_MEM_ID_W-1:0] m_axi_awid,
    output wire [    `BLL_ADDR_W-1:0] m_axi_awaddr,
    output wire [                7:0] m_axi_awlen,
    output wire [                2:0] m_axi_awsize,
    output wire [                1:0] m_axi_awburst,
    output wire                       m_axi_awlock,
    output wire [                3:0] m_axi_awcache,
    output wire [                2:0] m_axi_awprot,
    output wire [                3:0] m_axi_awqos,
    output wire [`BLL_AXI_USER_W-1:0] m_axi_awuser,
    output wire                       m_axi_awvalid,
    input  wire                       m_axi_awready,
    output wire [         DATA_W-1:0] m_axi_wdata,
    output wire [       DATA_W/8-1:0] m_axi_wstrb,
    output wire [     WORDS_BEAT-1:0] m_axi_wuser,
    output wire                       m_axi_wlast,
    output wire                       m_axi_wvalid,
    input  wire                       m_axi_wready,
    input  wire [  `BLL_MEM_ID_W-1:0] m_axi_bid,
    input  wire [                1:0] m_axi_bresp,
    input  wire                       m_axi_bvalid,
    output wire                       m_axi_bready,
    output wire [  `BLL_MEM_ID_W-1:0] m_axi_arid,
    output wire [    `BLL_ADDR_W-1:0] m_axi_araddr,
    output wire [                7:0] m_axi_arlen,
    output wire [                2:0] m_axi_arsize,
    output wire [                1:0] m_axi_arburst,
    output wire                       m_axi_arlock,
    output wire [                3:0] m_axi_arcache,
    output wire [                2:0] m_axi_arprot,
    output wire [                3:0] m_axi_arqos,
    output wire [`BLL_AXI_USER_W-1:0] m_axi_aruser,
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    input  wire [  `BLL_MEM_ID_W-1:0] m_axi_rid,
    input  wire [         DATA_W-1:0] m_axi_rdata,
    input  wire [                1:0] m_axi_rresp,
    input  wire [     WORDS_BEAT-1:0] m_axi_ruser,
    input  wire                       m_axi_rlast,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready,

    // configuration bus
    input  wire [(1<<PARTID_W)*`BLL_ROW_W-1:0] cfg_shadow,
    input  wire [                     8*6-1:0] cfg_shadow_bind,
    input  wire                                cfg_apply,
    input  wire                                cfg_epoch,
    input  wire                                cfg_rd_valid,
    input  wire [                         2:0] cfg_rd_slice,
    input  wire [         `BLL_APB_ADDR_W-1:0] cfg_rd_addr,
    output wire                                cfg_rd_ack,
    output wire [                        31:0] cfg_rd_data,

    // maintenance broadcast
    input  wire                          mt_go,
    input  wire                          mt_busy,
    input  wire [                   1:0] mt_op,
    input  wire [                   1:0] mt_scope,
    input  wire [`BLL_USER_PARTID_W-1:0] mt_partid,
    input  wire [        `BLL_WAY_W-1:0] mt_way,
    input  wire [       `BLL_LINE_W-1:0] mt_lo_line,
    input  wire [       `BLL_LINE_W-1:0] mt_hi_line,
    input  wire [                  23:0] scrub_interval,
    output wire                          mt_done,
    output wire                          mt_reclaim,

    // occupancy ring
    input  wire                ring_in_valid,
    input  wire [         2:0] ring_in_origin,
    input  wire [PARTID_W-1:0] ring_in_partid,
    input  wire [        15:0] ring_in_count,
    input  wire [        15:0] ring_in_base,
    output wire                ring_out_valid,
    output wire [         2:0] ring_out_origin,
    output wire [PARTID_W-1:0] ring_out_partid,
    output wire [        15:0] ring_out_count,
    output wire [        15:0] ring_out_base,
    // monitor read-out bus
    input  wire                umon_rd_valid,
    input  wire [         2:0] umon_rd_monitor,
    input  wire [         4:0] umon_rd_entry,
    output wire [        31:0] umon_rd_data,

    // status and error entries
    output wire                   init_done,
    output wire                   partid_err,
    output wire                   err_lost,
    output wire                   err_valid,
    input  wire                   err_ready,
    output wire [ `BLL_ERR_W-1:0] err_type,
    output wire [`BLL_LINE_W-1:0] err_line,
    output wire [   PARTID_W-1:0] err_partid,
    output wire [ `BLL_WAY_W-1:0] err_way,
    output wire [            7:0] err_syndrome
);

  wire                             act_apply;
  wire                             act_epoch;
  wire [       NUM_PARTIDS*19-1:0] act_ceiling;
  wire [       NUM_PARTIDS*32-1:0] act_fill_bw;
  wire [       NUM_PARTIDS*19-1:0] act_guarantee;
  wire [        NUM_PARTIDS*7-1:0] act_mshr_cap;
  wire [        NUM_PARTIDS*7-1:0] act_mshr_reserve;
  wire [        NUM_PARTIDS*8-1:0] act_read_cap;
  wire [       NUM_PARTIDS*16-1:0] act_stash_quota;
  wire [                  8*6-1:0] act_umon_bind;
  wire [       NUM_PARTIDS*32-1:0] act_wb_bw;
  wire [        NUM_PARTIDS*8-1:0] act_weight;
  wire [        NUM_PARTIDS*6-1:0] act_write_cap;
  wire                             cam_lb_closed;
  wire                             cam_lb_hit;
  wire [        `BLL_LB_IDX_W-1:0] cam_lb_idx;
  wire [          `BLL_LINE_W-1:0] cam_line;
  wire                             cam_tgt_full;
  wire                             cam_valid;
  wire                             cam_wrec_full;
  wire                             cam_wrec_hit;
  wire [       `BLL_WBB_IDX_W-1:0] cam_wrec_wbb;
  wire                             dop_clean;
  wire [        `BLL_HANDLE_W-1:0] dop_handle;
  wire [        `BLL_LB_IDX_W-1:0] dop_lb;
  wire [          `BLL_LINE_W-1:0] dop_line;
  wire [      `BLL_LINE_BYTES-1:0] dop_mask;
  wire [           `BLL_DOP_W-1:0] dop_op;
  wire [             PARTID_W-1:0] dop_partid;
  wire [                SET_W-1:0] dop_set;
  wire                             dop_valid;
  wire                             dop_victim_dirty;
  wire [          `BLL_LINE_W-1:0] dop_victim_line;
  wire [             PARTID_W-1:0] dop_victim_partid;
  wire [           `BLL_WAY_W-1:0] dop_way;
  wire [       `BLL_WBB_IDX_W-1:0] dop_wbb;
  wire [       `BLL_LINE_BITS-1:0] dop_wdata;
  wire [           `BLL_BANKS-1:0] dt_bank_afull;
  wire [          `BLL_LINE_W-1:0] dt_err_line;
  wire [             PARTID_W-1:0] dt_err_partid;
  wire [                      7:0] dt_err_syndrome;
  wire [           `BLL_ERR_W-1:0] dt_err_type;
  wire                             dt_err_valid;
  wire [           `BLL_WAY_W-1:0] dt_err_way;
  wire [        `BLL_LB_IDX_W-1:0] dt_fill_done_lb;
  wire                             dt_fill_done_valid;
  wire [        `BLL_HANDLE_W-1:0] dt_iop_handle;
  wire [          `BLL_LINE_W-1:0] dt_iop_line;
  wire [           `BLL_IOP_W-1:0] dt_iop_op;
  wire                             dt_iop_ready;
  wire                             dt_iop_valid;
  wire [           `BLL_WAY_W-1:0] dt_iop_way;
  wire                             dt_iop_write;
  wire [               BEAT_W-1:0] dt_rd_beat;
  wire [               DATA_W-1:0] dt_rd_data;
  wire                             dt_rd_err;
  wire [        `BLL_HANDLE_W-1:0] dt_rd_handle;
  wire                             dt_rd_valid;
  wire                             dt_rmw_bad;
  wire [                SET_W-1:0] dt_rmw_set;
  wire                             dt_rmw_valid;
  wire [           `BLL_WAY_W-1:0] dt_rmw_way;
  wire                             dt_wdone_err;
  wire [        `BLL_HANDLE_W-1:0] dt_wdone_handle;
  wire                             dt_wdone_valid;
  wire [`BLL_NUM_CNT*PARTID_W-1:0] ev_partid;
  wire [         `BLL_NUM_CNT-1:0] ev_valid;
  wire [             PARTID_W-1:0] ev_writeback_partid;
  wire                             ev_writeback_valid;
  wire [             PARTID_W-1:0] ev_unregulated_partid;
  wire                             ev_unregulated_valid;
  wire [               BEAT_W-1:0] fq_rd_beat;
  wire [               DATA_W-1:0] fq_rd_data;
  wire                             fq_rd_err;
  wire [        `BLL_HANDLE_W-1:0] fq_rd_handle;
  wire                             fq_rd_ready;
  wire                             fq_rd_valid;
  wire                             fq_req_dirty;
  wire                             fq_req_err;
  wire                             fq_req_full;
  wire [        `BLL_LB_IDX_W-1:0] fq_req_lb;
  wire [          `BLL_LINE_W-1:0] fq_req_line;
  wire [             PARTID_W-1:0] fq_req_partid;
  wire                             fq_req_ready;
  wire                             fq_req_stash;
  wire                             fq_req_valid;
  wire [       `BLL_WBB_IDX_W-1:0] fq_req_wbb;
  wire [        `BLL_HANDLE_W-1:0] ig_req_handle;
  wire [          `BLL_LINE_W-1:0] ig_req_line;
  wire [      `BLL_LINE_BYTES-1:0] ig_req_mask;
  wire [             PARTID_W-1:0] ig_req_partid;
  wire                             ig_req_ready;
  wire [           `BLL_SEQ_W-1:0] ig_req_seq;
  wire [        `BLL_IDSLOT_W-1:0] ig_req_slot;
  wire                             ig_req_stash;
  wire                             ig_req_valid;
  wire [       `BLL_LINE_BITS-1:0] ig_req_wdata;
  wire [                BEATS-1:0] ig_req_rows;
  wire                             ig_req_write;
  wire [               BEAT_W-1:0] lb_rd_beat;
  wire [               DATA_W-1:0] lb_rd_data;
  wire [        `BLL_LB_IDX_W-1:0] lb_rd_lb;
  wire                             lb_rd_valid;
  wire                             mem_b_err;
  wire                             mem_b_valid;
  wire [      `BLL_WREC_IDX_W-1:0] mem_b_wrec;
  wire [               BEAT_W-1:0] mem_r_beat;
  wire [               DATA_W-1:0] mem_r_data;
  wire                             mem_r_err;
  wire                             mem_r_last;
  wire [      `BLL_MSHR_IDX_W-1:0] mem_r_mshr;
  wire [           WORDS_BEAT-1:0] mem_r_poison;
  wire                             mem_r_valid;
  wire                             mop_copy;
  wire [       `BLL_WBB_IDX_W-1:0] mop_copy_wbb;
  wire [        `BLL_HANDLE_W-1:0] mop_handle;
  wire [                BEATS-1:0] mop_rows;
  wire                             mop_installed;
  wire                             mop_stash;
  wire [        `BLL_LB_IDX_W-1:0] mop_lb;
  wire [          `BLL_LINE_W-1:0] mop_line;
  wire [      `BLL_LINE_BYTES-1:0] mop_mask;
  wire [           `BLL_MOP_W-1:0] mop_op;
  wire [             PARTID_W-1:0] mop_partid;
  wire                             mop_valid;
  wire                             mop_victim_dirty;
  wire [          `BLL_LINE_W-1:0] mop_victim_line;
  wire [             PARTID_W-1:0] mop_victim_partid;
  wire [           `BLL_WAY_W-1:0] mop_way;
  wire [       `BLL_WBB_IDX_W-1:0] mop_wbb;
  wire [       `BLL_LINE_BITS-1:0] mop_wdata;
  wire [          `BLL_LINE_W-1:0] mr_line;
  wire [      `BLL_MSHR_IDX_W-1:0] mr_mshr;
  wire [          NUM_PARTIDS-1:0] mr_pending;
  wire                             mr_take;
  wire [             PARTID_W-1:0] mr_take_partid;
  wire                             port_r_stage;
  wire [      `BLL_MSHR_IDX_W-1:0] port_r_mshr;
  wire [          NUM_PARTIDS-1:0] mr_stage_ok;
  wire                             mr_stage;
  wire [          `BLL_LINE_W-1:0] mr_stage_line;
  wire [             PARTID_W-1:0] mr_stage_partid;
  wire [          `BLL_LINE_W-1:0] ms_err_line;
  wire [             PARTID_W-1:0] ms_err_partid;
  wire [                      7:0] ms_err_syndrome;
  wire [           `BLL_ERR_W-1:0] ms_err_type;
  wire                             ms_err_valid;
  wire [           `BLL_WAY_W-1:0] ms_err_way;
  wire [          NUM_PARTIDS-1:0] mshr_alloc_ok;
  wire [          NUM_PARTIDS-1:0] mshr_wait_ok;
  wire [          NUM_PARTIDS-1:0] mshr_wait_ok_t4;
  wire                             mshr_refuse_valid;
  wire                             mshr_refuse_record;
  wire [        NUM_PARTIDS*3-1:0] mshr_alloc_avail;
  wire                             mshr_fq_ok;
  wire                             mshr_fq_force;
  wire                             mshr_line_event;
  wire [       `BLL_WBB_IDX_W-1:0] mshr_wbb_free;
  wire                             mshr_wbb_ok;
  wire [          `BLL_LINE_W-1:0] mt_iop_line;
  wire [           `BLL_IOP_W-1:0] mt_iop_op;
  wire                             mt_iop_ready;
  wire                             mt_iop_valid;
  wire [           `BLL_WAY_W-1:0] mt_iop_way;
  wire [             PARTID_W-1:0] mt_iop_partid;
  wire                             mt_rsp_valid;
  wire                             mt_rsp_acted;
  wire                             mt_rsp_more;
  wire [           `BLL_WAY_W-1:0] mt_rsp_next_way;
  wire                             mt_rsp_retry;
  wire                             mt_cmd_busy;
  wire [                      1:0] mt_cmd_op;
  wire [                      1:0] mt_cmd_scope;
  wire [   `BLL_USER_PARTID_W-1:0] mt_cmd_partid;
  wire [           `BLL_WAY_W-1:0] mt_cmd_way;
  wire [          `BLL_LINE_W-1:0] mt_cmd_lo_line;
  wire [          `BLL_LINE_W-1:0] mt_cmd_hi_line;
  wire [        NUM_PARTIDS*5-1:0] stash_room;
  wire [       NUM_PARTIDS*16-1:0] stash_occ;
  wire                             stash_inc_valid;
  wire [             PARTID_W-1:0] stash_inc_partid;
  wire                             stash_dec_valid;
  wire [             PARTID_W-1:0] stash_dec_partid;
  wire                             mt_snap;
  wire                             mt_snap_all;
  wire [             PARTID_W-1:0] mt_snap_partid;
  wire                             mt_drained;
  wire [          NUM_PARTIDS-1:0] q_above_ceiling;
  wire [          `BLL_LINE_W-1:0] mw_line;
  wire [      `BLL_LINE_BYTES-1:0] mw_mask;
  wire                             mw_id_free;
  wire [          NUM_PARTIDS-1:0] mw_pending;
  wire                             mw_take;
  wire [             PARTID_W-1:0] mw_take_partid;
  wire [          NUM_PARTIDS-1:0] mw_urgent;
  wire [       `BLL_WBB_IDX_W-1:0] mw_wbb;
  wire [      `BLL_WREC_IDX_W-1:0] mw_wrec;
  wire [             PARTID_W-1:0] occ_dec_partid;
  wire                             occ_dec_valid;
  wire [             PARTID_W-1:0] occ_inc_partid;
  wire                             occ_inc_valid;
  wire [       NUM_PARTIDS*16-1:0] occupancy;
  wire [       NUM_PARTIDS*19-1:0] view;
  wire [          NUM_PARTIDS-1:0] q_alloc_blocked;
  wire [          NUM_PARTIDS-1:0] q_at_ceiling;
  wire [          NUM_PARTIDS-1:0] q_evict_blocked;
  wire [          NUM_PARTIDS-1:0] q_over_ceiling;
  wire [          NUM_PARTIDS-1:0] q_over_guarantee;
  wire [        3*`BLL_LINE_W-1:0] src_err_line;
  wire [           3*PARTID_W-1:0] src_err_partid;
  wire [                  3*8-1:0] src_err_syndrome;
  wire [         3*`BLL_ERR_W-1:0] src_err_type;
  wire [                      2:0] src_err_valid;
  wire [         3*`BLL_WAY_W-1:0] src_err_way;
  wire [          `BLL_LINE_W-1:0] tp_err_line;
  wire [          `BLL_LINE_W-1:0] tp_ev_line;
  wire                             tp_init_done;
  wire                             umon_init_done;
  wire [                     31:0] umon_snapshot;
  wire [             PARTID_W-1:0] tp_err_partid;
  wire [                      7:0] tp_err_syndrome;
  wire [           `BLL_ERR_W-1:0] tp_err_type;
  wire                             tp_err_valid;
  wire [           `BLL_WAY_W-1:0] tp_err_way;
  wire [`BLL_NUM_CNT*PARTID_W-1:0] tp_ev_partid;
  wire [         `BLL_NUM_CNT-1:0] tp_ev_valid;
  wire [           `BLL_RSP_W-1:0] tp_rsp_code;
  wire [        `BLL_HANDLE_W-1:0] tp_rsp_handle;
  wire                             tp_rsp_valid;
  wire                             tp_rsp_write;
  wire [               BEAT_W-1:0] wbb_rd_beat;
  wire [               DATA_W-1:0] wbb_rd_data;
  wire [       `BLL_WBB_IDX_W-1:0] wbb_rd_idx;
  wire [           WORDS_BEAT-1:0] wbb_rd_poison;
  wire                             wbb_rd_valid;
  wire [       `BLL_WBB_IDX_W-1:0] wbb_release_idx;
  wire                             wbb_release_valid;
  wire [               BEAT_W-1:0] wbb_wr_beat;
  wire [               DATA_W-1:0] wbb_wr_data;
  wire [       `BLL_WBB_IDX_W-1:0] wbb_wr_idx;
  wire                             wbb_wr_last;
  wire [           WORDS_BEAT-1:0] wbb_wr_poison;
  wire                             wbb_wr_valid;


  // counter events, the egress owns the writeback and unregulated counts
  genvar cnt;
  generate
    for (cnt = 0; cnt < `BLL_NUM_CNT; cnt = cnt + 1) begin : g_event
      if (cnt == `BLL_CNT_WRITEBACK) begin : g_writeback
        assign ev_valid[cnt] = ev_writeback_valid;
        assign ev_partid[cnt*PARTID_W+:PARTID_W] = ev_writeback_partid;
      end else if (cnt == `BLL_CNT_UNREGULATED) begin : g_unregulated
        assign ev_valid[cnt] = ev_unregulated_valid;
        assign ev_partid[cnt*PARTID_W+:PARTID_W] = ev_unregulated_partid;
      end else begin : g_tagpipe
        assign ev_valid[cnt] = tp_ev_valid[cnt];
        assign ev_partid[cnt*PARTID_W+:PARTID_W] = tp_ev_partid[cnt*PARTID_W+:PARTID_W];
      end
    end
  endgenerate

  // The controller weight has no reader in the slice, and the tagpipe's
  // writeback and unregulated counter slots are driven by the egress
  wire unused_config = &{
    1'b0,
    act_weight,
    tp_ev_valid[`BLL_CNT_WRITEBACK],
    tp_ev_partid[`BLL_CNT_WRITEBACK*PARTID_W+:PARTID_W],
    tp_ev_valid[`BLL_CNT_UNREGULATED],
    tp_ev_partid[`BLL_CNT_UNREGULATED*PARTID_W+:PARTID_W]
  };

  // Port activity, for SLICE_STATUS.IDLE
  reg [8:0] up_reads_reg;
  reg [8:0] up_writes_reg;
  reg [8:0] mem_reads_reg;
  reg [8:0] mem_writes_reg;
  reg [6:0] quiet_reg;
  wire up_read_start = s_axi_arvalid && s_axi_arready;
  wire up_read_end = s_axi_rvalid && s_axi_rready && s_axi_rlast;
  wire up_write_start = s_axi_awvalid && s_axi_awready;
  wire up_write_end = s_axi_bvalid && s_axi_bready;
  wire mem_read_start = m_axi_arvalid && m_axi_arready;
  wire mem_read_end = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  wire mem_write_start = m_axi_awvalid && m_axi_awready;
  wire mem_write_end = m_axi_bvalid && m_axi_bready;
  wire port_requests = s_axi_arvalid || s_axi_awvalid || s_axi_wvalid || s_axi_rvalid ||
      s_axi_bvalid || m_axi_arvalid || m_axi_awvalid || m_axi_wvalid || m_axi_rvalid ||
      m_axi_bvalid || (mr_pending != {NUM_PARTIDS{1'b0}}) ||
      (mw_pending != {NUM_PARTIDS{1'b0}});
  wire port_outstanding = (up_reads_reg != 9'd0) || (up_writes_reg != 9'd0) ||
      (mem_reads_reg != 9'd0) || (mem_writes_reg != 9'd0);
  wire slice_idle = (quiet_reg == 7'd64);

  // A forced reclaim or a maintenance walk over clean lines uses no port but
  // still changes OCCUPANCY, so the quiet count also waits for both to end.
  always @(posedge clk) begin
    if (!rst_n) begin
      up_reads_reg   <= 9'd0;
      up_writes_reg  <= 9'd0;
      mem_reads_reg  <= 9'd0;
      mem_writes_reg <= 9'd0;
      quiet_reg      <= 7'd0;
    end else begin
      up_reads_reg   <= up_reads_reg + {8'd0, up_read_start} - {8'd0, up_read_end};
      up_writes_reg  <= up_writes_reg + {8'd0, up_write_start} - {8'd0, up_write_end};
      mem_reads_reg  <= mem_reads_reg + {8'd0, mem_read_start} - {8'd0, mem_read_end};
      mem_writes_reg <= mem_writes_reg + {8'd0, mem_write_start} - {8'd0, mem_write_end};
      if (port_requests || port_outstanding || mt_reclaim || mt_cmd_busy || !init_done) begin
        quiet_reg <= 7'd0;
      end else if (!slice_idle) begin
        quiet_reg <= quiet_reg + 7'd1;
      end
    end
  end

  // error sources
  assign src_err_valid    = {ms_err_valid, dt_err_valid, tp_err_valid};
  assign src_err_type     = {ms_err_type, dt_err_type, tp_err_type};
  assign src_err_line     = {ms_err_line, dt_err_line, tp_err_line};
  assign src_err_partid   = {ms_err_partid, dt_err_partid, tp_err_partid};
  assign src_err_way      = {ms_err_way, dt_err_way, tp_err_way};
  assign src_err_syndrome = {ms_err_syndrome, dt_err_syndrome, tp_err_syndrome};

  bll_occring #(
      .NUM_SLICES(NUM_SLICES),
      .PARTID_W  (PARTID_W)
  ) u_occring (
      .clk(clk),
      .rst_n(rst_n),
      .slice_id(slice_id),
      .occ_inc_valid(occ_inc_valid),
      .occ_inc_partid(occ_inc_partid),
      .occ_dec_valid(occ_dec_valid),
      .occ_dec_partid(occ_dec_partid),
      .cfg_apply(cfg_apply),
      .act_guarantee(act_guarantee),
      .act_ceiling(act_ceiling),
      .ring_in_valid(ring_in_valid),
      .ring_in_origin(ring_in_origin),
      .ring_in_partid(ring_in_partid),
      .ring_in_count(ring_in_count),
      .ring_in_base(ring_in_base),
      .ring_out_valid(ring_out_valid),
      .ring_out_origin(ring_out_origin),
      .ring_out_partid(ring_out_partid),
      .ring_out_count(ring_out_count),
      .ring_out_base(ring_out_base),
      .q_at_ceiling(q_at_ceiling),
      .q_over_ceiling(q_over_ceiling),
      .q_over_guarantee(q_over_guarantee),
      .q_alloc_blocked(q_alloc_blocked),
      .q_evict_blocked(q_evict_blocked),
      .q_above_ceiling(q_above_ceiling),
      .occupancy(occupancy),
      .view(view)
  );

  // The maintenance broadcast arrives at half the cycle and its scope reaches the T4
  // decision, so we register it here. The register block shows BUSY from the
  // cycle after mt_go to match.
  reg                          mt_go_reg;
  reg                          mt_busy_reg;
  reg [                   1:0] mt_op_reg;
  reg [                   1:0] mt_scope_reg;
  reg [`BLL_USER_PARTID_W-1:0] mt_partid_reg;
  reg [        `BLL_WAY_W-1:0] mt_way_reg;
  reg [       `BLL_LINE_W-1:0] mt_lo_line_reg;
  reg [       `BLL_LINE_W-1:0] mt_hi_line_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mt_go_reg   <= 1'b0;
      mt_busy_reg <= 1'b0;
    end else begin
      mt_go_reg   <= mt_go;
      mt_busy_reg <= mt_busy;
    end
  end

  always @(posedge clk) begin
    mt_op_reg      <= mt_op;
    mt_scope_reg   <= mt_scope;
    mt_partid_reg  <= mt_partid;
    mt_way_reg     <= mt_way;
    mt_lo_line_reg <= mt_lo_line;
    mt_hi_line_reg <= mt_hi_line;
  end

  bll_maint #(
      .SET_W(SET_W),
      .PARTID_W(PARTID_W)
  ) u_maint (
      .clk(clk),
      .rst_n(rst_n),
      .mt_go(mt_go_reg),
      .mt_busy(mt_busy_reg),
      .mt_op(mt_op_reg),
      .mt_scope(mt_scope_reg),
      .mt_partid(mt_partid_reg),
      .mt_way(mt_way_reg),
      .mt_lo_line(mt_lo_line_reg),
      .mt_hi_line(mt_hi_line_reg),
      .scrub_interval(scrub_interval),
      .mt_done(mt_done),
      .mt_reclaim(mt_reclaim),
      .mt_iop_valid(mt_iop_valid),
      .mt_iop_ready(mt_iop_ready),
      .mt_iop_op(mt_iop_op),
      .mt_iop_line(mt_iop_line),
      .mt_iop_way(mt_iop_way),
      .mt_iop_partid(mt_iop_partid),
      .mt_rsp_valid(mt_rsp_valid),
      .mt_rsp_acted(mt_rsp_acted),
      .mt_rsp_more(mt_rsp_more),
      .mt_rsp_next_way(mt_rsp_next_way),
      .mt_rsp_retry(mt_rsp_retry),
      .mt_cmd_busy(mt_cmd_busy),
      .mt_cmd_op(mt_cmd_op),
      .mt_cmd_scope(mt_cmd_scope),
      .mt_cmd_partid(mt_cmd_partid),
      .mt_cmd_way(mt_cmd_way),
      .mt_cmd_lo_line(mt_cmd_lo_line),
      .mt_cmd_hi_line(mt_cmd_hi_line),
      .mt_snap(mt_snap),
      .mt_snap_all(mt_snap_all),
      .mt_snap_partid(mt_snap_partid),
      .mt_drained(mt_drained),
      .mshr_wbb_ok(mshr_wbb_ok),
      .act_apply(act_apply),
      .q_above_ceiling(q_above_ceiling)
  );

  bll_ingress #(
      .DATA_W  (DATA_W),
      .PARTID_W(PARTID_W)
  ) u_ingress (
      .clk(clk),
      .rst_n(rst_n),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awlock(s_axi_awlock),
      .s_axi_awcache(s_axi_awcache),
      .s_axi_awprot(s_axi_awprot),
      .s_axi_awqos(s_axi_awqos),
      .s_axi_awuser(s_axi_awuser),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wlast(s_axi_wlast),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_arid(s_axi_arid),
      .s_axi_araddr(s_axi_araddr),
      .s_axi_arlen(s_axi_arlen),
      .s_axi_arsize(s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arlock(s_axi_arlock),
      .s_axi_arcache(s_axi_arcache),
      .s_axi_arprot(s_axi_arprot),
      .s_axi_arqos(s_axi_arqos),
      .s_axi_aruser(s_axi_aruser),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .init_done(init_done),
      .cfg_read_cap(act_read_cap),
      .cfg_write_cap(act_write_cap),
      .partid_err(partid_err),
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
      .tp_rsp_valid(tp_rsp_valid),
      .tp_rsp_write(tp_rsp_write),
      .tp_rsp_handle(tp_rsp_handle),
      .tp_rsp_code(tp_rsp_code),
      .dt_rd_valid(dt_rd_valid),
      .dt_rd_handle(dt_rd_handle),
      .dt_rd_beat(dt_rd_beat),
      .dt_rd_data(dt_rd_data),
      .dt_rd_err(dt_rd_err),
      .dt_wdone_valid(dt_wdone_valid),
      .dt_wdone_handle(dt_wdone_handle),
      .dt_wdone_err(dt_wdone_err),
      .fq_rd_valid(fq_rd_valid),
      .fq_rd_ready(fq_rd_ready),
      .fq_rd_handle(fq_rd_handle),
      .fq_rd_beat(fq_rd_beat),
      .fq_rd_data(fq_rd_data),
      .fq_rd_err(fq_rd_err),
      .mshr_alloc_ok(mshr_alloc_ok),
      .mshr_wait_ok(mshr_wait_ok),
      .mshr_alloc_avail(mshr_alloc_avail),
      .mshr_fq_ok(mshr_fq_ok),
      .mshr_wbb_ok(mshr_wbb_ok),
      .mshr_line_event(mshr_line_event)
  );

  bll_stash #(
      .PARTID_W(PARTID_W)
  ) u_stash (
      .clk(clk),
      .rst_n(rst_n),
      .stash_inc_valid(stash_inc_valid),
      .stash_inc_partid(stash_inc_partid),
      .stash_dec_valid(stash_dec_valid),
      .stash_dec_partid(stash_dec_partid),
      .act_stash_quota(act_stash_quota),
      .stash_room(stash_room),
      .stash_occ(stash_occ)
  );

  bll_tagpipe #(
      .SET_W(SET_W),
      .PARTID_W(PARTID_W),
      .ROWS_W(BEATS)
  ) u_tagpipe (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(tp_init_done),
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
      .tp_rsp_valid(tp_rsp_valid),
      .tp_rsp_write(tp_rsp_write),
      .tp_rsp_handle(tp_rsp_handle),
      .tp_rsp_code(tp_rsp_code),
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
      .mt_rsp_valid(mt_rsp_valid),
      .mt_rsp_acted(mt_rsp_acted),
      .mt_rsp_more(mt_rsp_more),
      .mt_rsp_next_way(mt_rsp_next_way),
      .mt_rsp_retry(mt_rsp_retry),
      .mt_cmd_busy(mt_cmd_busy),
      .mt_cmd_op(mt_cmd_op),
      .mt_cmd_scope(mt_cmd_scope),
      .mt_cmd_partid(mt_cmd_partid),
      .mt_cmd_way(mt_cmd_way),
      .mt_cmd_lo_line(mt_cmd_lo_line),
      .mt_cmd_hi_line(mt_cmd_hi_line),
      .dt_rmw_valid(dt_rmw_valid),
      .dt_rmw_set(dt_rmw_set),
      .dt_rmw_way(dt_rmw_way),
      .dt_rmw_bad(dt_rmw_bad),
      .cam_valid(cam_valid),
      .cam_line(cam_line),
      .cam_lb_hit(cam_lb_hit),
      .cam_lb_idx(cam_lb_idx),
      .cam_lb_closed(cam_lb_closed),
      .cam_tgt_full(cam_tgt_full),
      .cam_wrec_hit(cam_wrec_hit),
      .cam_wrec_full(cam_wrec_full),
      .cam_wrec_wbb(cam_wrec_wbb),
      .mshr_alloc_ok(mshr_alloc_ok),
      .mshr_wait_ok(mshr_wait_ok_t4),
      .mshr_fq_ok(mshr_fq_ok),
      .mshr_fq_force(mshr_fq_force),
      .mshr_wbb_ok(mshr_wbb_ok),
      .mshr_wbb_free(mshr_wbb_free),
      .mshr_refuse_valid(mshr_refuse_valid),
      .mshr_refuse_record(mshr_refuse_record),
      .mop_valid(mop_valid),
      .mop_op(mop_op),
      .mop_stash(mop_stash),
      .mop_line(mop_line),
      .mop_partid(mop_partid),
      .mop_lb(mop_lb),
      .mop_handle(mop_handle),
      .mop_rows(mop_rows),
      .mop_mask(mop_mask),
      .mop_wdata(mop_wdata),
      .mop_copy(mop_copy),
      .mop_copy_wbb(mop_copy_wbb),
      .mop_installed(mop_installed),
      .mop_way(mop_way),
      .mop_wbb(mop_wbb),
      .mop_victim_dirty(mop_victim_dirty),
      .mop_victim_line(mop_victim_line),
      .mop_victim_partid(mop_victim_partid),
      .dt_bank_afull(dt_bank_afull),
      .dop_valid(dop_valid),
      .dop_op(dop_op),
      .dop_set(dop_set),
      .dop_way(dop_way),
      .dop_line(dop_line),
      .dop_partid(dop_partid),
      .dop_handle(dop_handle),
      .dop_mask(dop_mask),
      .dop_wdata(dop_wdata),
      .dop_clean(dop_clean),
      .dop_lb(dop_lb),
      .dop_wbb(dop_wbb),
      .dop_victim_dirty(dop_victim_dirty),
      .dop_victim_line(dop_victim_line),
      .dop_victim_partid(dop_victim_partid),
      .q_at_ceiling(q_at_ceiling),
      .q_over_ceiling(q_over_ceiling),
      .q_over_guarantee(q_over_guarantee),
      .q_alloc_blocked(q_alloc_blocked),
      .q_evict_blocked(q_evict_blocked),
      .stash_room(stash_room),
      .stash_inc_valid(stash_inc_valid),
      .stash_inc_partid(stash_inc_partid),
      .stash_dec_valid(stash_dec_valid),
      .stash_dec_partid(stash_dec_partid),
      .occ_inc_valid(occ_inc_valid),
      .occ_inc_partid(occ_inc_partid),
      .occ_dec_valid(occ_dec_valid),
      .occ_dec_partid(occ_dec_partid),
      .ev_valid(tp_ev_valid),
      .ev_partid(tp_ev_partid),
      .ev_line(tp_ev_line),
      .err_valid(tp_err_valid),
      .err_type(tp_err_type),
      .err_line(tp_err_line),
      .err_partid(tp_err_partid),
      .err_way(tp_err_way),
      .err_syndrome(tp_err_syndrome)
  );

  bll_mshr #(
      .DATA_W  (DATA_W),
      .PARTID_W(PARTID_W),
      .NUM_WREC(NUM_WREC)
  ) u_mshr (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_mshr_reserve(act_mshr_reserve),
      .cfg_mshr_cap(act_mshr_cap),
      .cfg_apply(act_apply),
      .cam_valid(cam_valid),
      .cam_line(cam_line),
      .cam_lb_hit(cam_lb_hit),
      .cam_lb_idx(cam_lb_idx),
      .cam_lb_closed(cam_lb_closed),
      .cam_tgt_full(cam_tgt_full),
      .cam_wrec_hit(cam_wrec_hit),
      .cam_wrec_full(cam_wrec_full),
      .cam_wrec_wbb(cam_wrec_wbb),
      .mshr_alloc_ok(mshr_alloc_ok),
      .mshr_wait_ok(mshr_wait_ok),
      .mshr_wait_ok_t4(mshr_wait_ok_t4),
      .mshr_alloc_avail(mshr_alloc_avail),
      .mshr_fq_ok(mshr_fq_ok),
      .mshr_fq_force(mshr_fq_force),
      .mshr_wbb_ok(mshr_wbb_ok),
      .mshr_wbb_free(mshr_wbb_free),
      .mshr_line_event(mshr_line_event),
      .mop_valid(mop_valid),
      .mop_op(mop_op),
      .mop_line(mop_line),
      .mop_partid(mop_partid),
      .mop_lb(mop_lb),
      .mop_handle(mop_handle),
      .mop_rows(mop_rows),
      .mop_mask(mop_mask),
      .mop_wdata(mop_wdata),
      .mop_copy(mop_copy),
      .mop_copy_wbb(mop_copy_wbb),
      .mop_installed(mop_installed),
      .mop_stash(mop_stash),
      .mop_way(mop_way),
      .mop_wbb(mop_wbb),
      .mop_victim_dirty(mop_victim_dirty),
      .mop_victim_line(mop_victim_line),
      .mop_victim_partid(mop_victim_partid),
      .mshr_refuse_valid(mshr_refuse_valid),
      .mshr_refuse_record(mshr_refuse_record),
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
      .fq_rd_valid(fq_rd_valid),
      .fq_rd_ready(fq_rd_ready),
      .fq_rd_handle(fq_rd_handle),
      .fq_rd_beat(fq_rd_beat),
      .fq_rd_data(fq_rd_data),
      .fq_rd_err(fq_rd_err),
      .lb_rd_valid(lb_rd_valid),
      .lb_rd_lb(lb_rd_lb),
      .lb_rd_beat(lb_rd_beat),
      .lb_rd_data(lb_rd_data),
      .dt_fill_done_valid(dt_fill_done_valid),
      .dt_fill_done_lb(dt_fill_done_lb),
      .wbb_wr_valid(wbb_wr_valid),
      .wbb_wr_idx(wbb_wr_idx),
      .wbb_wr_beat(wbb_wr_beat),
      .wbb_wr_data(wbb_wr_data),
      .wbb_wr_poison(wbb_wr_poison),
      .wbb_wr_last(wbb_wr_last),
      .mr_pending(mr_pending),
      .mr_take(mr_take),
      .mr_take_partid(mr_take_partid),
      .mr_mshr(mr_mshr),
      .mr_line(mr_line),
      .port_r_stage(port_r_stage),
      .port_r_mshr(port_r_mshr),
      .mr_stage_ok(mr_stage_ok),
      .mr_stage(mr_stage),
      .mr_stage_line(mr_stage_line),
      .mr_stage_partid(mr_stage_partid),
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
      .mem_r_valid(mem_r_valid),
      .mem_r_mshr(mem_r_mshr),
      .mem_r_beat(mem_r_beat),
      .mem_r_data(mem_r_data),
      .mem_r_poison(mem_r_poison),
      .mem_r_err(mem_r_err),
      .mem_r_last(mem_r_last),
      .mem_b_valid(mem_b_valid),
      .mem_b_wrec(mem_b_wrec),
      .mem_b_err(mem_b_err),
      .err_valid(ms_err_valid),
      .err_type(ms_err_type),
      .err_line(ms_err_line),
      .err_partid(ms_err_partid),
      .err_way(ms_err_way),
      .err_syndrome(ms_err_syndrome),
      .mt_snap(mt_snap),
      .mt_snap_all(mt_snap_all),
      .mt_snap_partid(mt_snap_partid),
      .mt_drained(mt_drained)
  );

  bll_data #(
      .SET_W(SET_W),
      .DATA_W(DATA_W),
      .PARTID_W(PARTID_W)
  ) u_data (
      .clk(clk),
      .rst_n(rst_n),
      .dt_bank_afull(dt_bank_afull),
      .dop_valid(dop_valid),
      .dop_op(dop_op),
      .dop_set(dop_set),
      .dop_way(dop_way),
      .dop_line(dop_line),
      .dop_partid(dop_partid),
      .dop_handle(dop_handle),
      .dop_mask(dop_mask),
      .dop_wdata(dop_wdata),
      .dop_clean(dop_clean),
      .dop_lb(dop_lb),
      .dop_wbb(dop_wbb),
      .dop_victim_dirty(dop_victim_dirty),
      .dop_victim_line(dop_victim_line),
      .dop_victim_partid(dop_victim_partid),
      .dt_rd_valid(dt_rd_valid),
      .dt_rd_handle(dt_rd_handle),
      .dt_rd_beat(dt_rd_beat),
      .dt_rd_data(dt_rd_data),
      .dt_rd_err(dt_rd_err),
      .dt_wdone_valid(dt_wdone_valid),
      .dt_wdone_handle(dt_wdone_handle),
      .dt_wdone_err(dt_wdone_err),
      .dt_rmw_valid(dt_rmw_valid),
      .dt_rmw_set(dt_rmw_set),
      .dt_rmw_way(dt_rmw_way),
      .dt_rmw_bad(dt_rmw_bad),
      .dt_iop_valid(dt_iop_valid),
      .dt_iop_ready(dt_iop_ready),
      .dt_iop_op(dt_iop_op),
      .dt_iop_line(dt_iop_line),
      .dt_iop_way(dt_iop_way),
      .dt_iop_handle(dt_iop_handle),
      .dt_iop_write(dt_iop_write),
      .lb_rd_valid(lb_rd_valid),
      .lb_rd_lb(lb_rd_lb),
      .lb_rd_beat(lb_rd_beat),
      .lb_rd_data(lb_rd_data),
      .dt_fill_done_valid(dt_fill_done_valid),
      .dt_fill_done_lb(dt_fill_done_lb),
      .wbb_wr_valid(wbb_wr_valid),
      .wbb_wr_idx(wbb_wr_idx),
      .wbb_wr_beat(wbb_wr_beat),
      .wbb_wr_data(wbb_wr_data),
      .wbb_wr_poison(wbb_wr_poison),
      .wbb_wr_last(wbb_wr_last),
      .err_valid(dt_err_valid),
      .err_type(dt_err_type),
      .err_line(dt_err_line),
      .err_partid(dt_err_partid),
      .err_way(dt_err_way),
      .err_syndrome(dt_err_syndrome)
  );

  bll_egress #(
      .DATA_W  (DATA_W),
      .PARTID_W(PARTID_W)
  ) u_egress (
      .clk(clk),
      .rst_n(rst_n),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awqos(m_axi_awqos),
      .m_axi_awuser(m_axi_awuser),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wuser(m_axi_wuser),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arqos(m_axi_arqos),
      .m_axi_aruser(m_axi_aruser),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_ruser(m_axi_ruser),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .mr_pending(mr_pending),
      .mr_take(mr_take),
      .mr_take_partid(mr_take_partid),
      .mr_mshr(mr_mshr),
      .mr_line(mr_line),
      .port_r_stage(port_r_stage),
      .port_r_mshr(port_r_mshr),
      .mr_stage_ok(mr_stage_ok),
      .mr_stage(mr_stage),
      .mr_stage_line(mr_stage_line),
      .mr_stage_partid(mr_stage_partid),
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
      .mem_r_valid(mem_r_valid),
      .mem_r_mshr(mem_r_mshr),
      .mem_r_beat(mem_r_beat),
      .mem_r_data(mem_r_data),
      .mem_r_poison(mem_r_poison),
      .mem_r_err(mem_r_err),
      .mem_r_last(mem_r_last),
      .mem_b_valid(mem_b_valid),
      .mem_b_wrec(mem_b_wrec),
      .mem_b_err(mem_b_err),
      .act_fill_bw(act_fill_bw),
      .act_wb_bw(act_wb_bw),
      .ev_writeback_valid(ev_writeback_valid),
      .ev_writeback_partid(ev_writeback_partid),
      .ev_unregulated_valid(ev_unregulated_valid),
      .ev_unregulated_partid(ev_unregulated_partid)
  );

  // the slice opens its ports once the tag and monitor walks have both ended
  assign init_done = tp_init_done && umon_init_done;

  bll_umon #(
      .SET_W(SET_W),
      .PARTID_W(PARTID_W)
  ) u_umon (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(umon_init_done),
      .ev_valid(tp_ev_valid),
      .ev_partid(tp_ev_partid),
      .ev_line(tp_ev_line),
      .act_umon_bind(act_umon_bind),
      .act_epoch(act_epoch),
      .win_rd_monitor(cfg_rd_addr[9:7]),
      .win_rd_entry(cfg_rd_addr[6:2]),
      .win_rd_data(umon_snapshot),
      .umon_rd_valid(umon_rd_valid),
      .umon_rd_monitor(umon_rd_monitor),
      .umon_rd_entry(umon_rd_entry),
      .umon_rd_data(umon_rd_data)
  );

  bll_cfgstop #(
      .NUM_SLICES(NUM_SLICES),
      .SET_W(SET_W),
      .PARTID_W(PARTID_W)
  ) u_cfgstop (
      .clk(clk),
      .rst_n(rst_n),
      .slice_id(slice_id),
      .cfg_shadow(cfg_shadow),
      .cfg_shadow_bind(cfg_shadow_bind),
      .cfg_apply(cfg_apply),
      .cfg_epoch(cfg_epoch),
      .cfg_rd_valid(cfg_rd_valid),
      .cfg_rd_slice(cfg_rd_slice),
      .cfg_rd_addr(cfg_rd_addr),
      .cfg_rd_ack(cfg_rd_ack),
      .cfg_rd_data(cfg_rd_data),
      .act_apply(act_apply),
      .act_epoch(act_epoch),
      .act_guarantee(act_guarantee),
      .act_ceiling(act_ceiling),
      .act_mshr_reserve(act_mshr_reserve),
      .act_mshr_cap(act_mshr_cap),
      .act_fill_bw(act_fill_bw),
      .act_wb_bw(act_wb_bw),
      .act_stash_quota(act_stash_quota),
      .act_weight(act_weight),
      .act_read_cap(act_read_cap),
      .act_write_cap(act_write_cap),
      .act_umon_bind(act_umon_bind),
      .init_done(init_done),
      .slice_idle(slice_idle),
      .slice_reclaim(mt_reclaim),
      .ev_valid(ev_valid),
      .ev_partid(ev_partid),
      .occupancy(occupancy),
      .view(view),
      .stash_occ(stash_occ),
      .umon_snapshot(umon_snapshot),
      .src_err_valid(src_err_valid),
      .src_err_type(src_err_type),
      .src_err_line(src_err_line),
      .src_err_partid(src_err_partid),
      .src_err_way(src_err_way),
      .src_err_syndrome(src_err_syndrome),
      .err_lost(err_lost),
      .err_valid(err_valid),
      .err_ready(err_ready),
      .err_type(err_type),
      .err_line(err_line),
      .err_partid(err_partid),
      .err_way(err_way),
      .err_syndrome(err_syndrome)
  );

endmodule
