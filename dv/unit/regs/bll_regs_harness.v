`include "bll_defs.vh"

// Register block with one configuration stop and one ring stop per slice, for the unit tests.
// The controller port answers every access with 0 and no error, and every
// monitor snapshot reads 0. The test plays the controller's side of the update port.
module bll_regs_harness #(
    parameter integer NUM_SLICES = 8,
    parameter integer SET_W      = 11,
    parameter integer DATA_W     = 256,
    parameter integer PARTID_W   = 5,
    parameter integer HAS_PCTL   = 1
) (
    input wire clk,
    input wire rst_n,

    // APB4 slave
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [`BLL_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [               31:0] s_apb_pwdata,
    input  wire [                3:0] s_apb_pstrb,
    input  wire [                2:0] s_apb_pprot,
    output wire [               31:0] s_apb_prdata,
    output wire                       s_apb_pready,
    output wire                       s_apb_pslverr,

    // core-cluster sideband
    input wire                          s_inst_valid,
    input wire [`BLL_USER_PARTID_W-1:0] s_inst_partid,
    input wire [ `BLL_INST_COUNT_W-1:0] s_inst_count,

    output wire irq,

    // slice status
    input wire [NUM_SLICES-1:0] init_done,
    input wire [NUM_SLICES-1:0] slice_idle,
    input wire [NUM_SLICES-1:0] slice_mt_done,
    input wire [NUM_SLICES-1:0] slice_mt_reclaim,

    // maintenance broadcast
    output wire                          mt_go,
    output wire                          mt_busy,
    output wire [                   1:0] mt_op,
    output wire [                   1:0] mt_scope,
    output wire [`BLL_USER_PARTID_W-1:0] mt_partid,
    output wire [        `BLL_WAY_W-1:0] mt_way,
    output wire [       `BLL_LINE_W-1:0] mt_lo_line,
    output wire [       `BLL_LINE_W-1:0] mt_hi_line,
    output wire [                  23:0] scrub_interval,
    input wire [NUM_SLICES-1:0] slice_partid_err,

    // counter events, slice i at [i*W +: W]
    input wire [                      NUM_SLICES-1:0] occ_inc_valid,
    input wire [             NUM_SLICES*PARTID_W-1:0] occ_inc_partid,
    input wire [                      NUM_SLICES-1:0] occ_dec_valid,
    input wire [             NUM_SLICES*PARTID_W-1:0] occ_dec_partid,
    input wire [         NUM_SLICES*`BLL_NUM_CNT-1:0] ev_valid,
    input wire [NUM_SLICES*`BLL_NUM_CNT*PARTID_W-1:0] ev_partid,

    // error sources, three per slice
    input wire [            NUM_SLICES*3-1:0] src_err_valid,
    input wire [ NUM_SLICES*3*`BLL_ERR_W-1:0] src_err_type,
    input wire [NUM_SLICES*3*`BLL_LINE_W-1:0] src_err_line,
    input wire [   NUM_SLICES*3*PARTID_W-1:0] src_err_partid,
    input wire [ NUM_SLICES*3*`BLL_WAY_W-1:0] src_err_way,
    input wire [          NUM_SLICES*3*8-1:0] src_err_syndrome,

    // active configuration of every stop, slice i at [i*W +: W]
    output wire [                 NUM_SLICES-1:0] act_apply,
    output wire [NUM_SLICES*(1<<PARTID_W)*19-1:0] act_guarantee,
    output wire [NUM_SLICES*(1<<PARTID_W)*19-1:0] act_ceiling,
    output wire [ NUM_SLICES*(1<<PARTID_W)*7-1:0] act_mshr_reserve,
    output wire [ NUM_SLICES*(1<<PARTID_W)*7-1:0] act_mshr_cap,
    output wire [NUM_SLICES*(1<<PARTID_W)*32-1:0] act_fill_bw,
    output wire [NUM_SLICES*(1<<PARTID_W)*32-1:0] act_wb_bw,
    output wire [NUM_SLICES*(1<<PARTID_W)*16-1:0] act_stash_quota,
    output wire [ NUM_SLICES*(1<<PARTID_W)*8-1:0] act_weight,
    output wire [ NUM_SLICES*(1<<PARTID_W)*8-1:0] act_read_cap,
    output wire [ NUM_SLICES*(1<<PARTID_W)*6-1:0] act_write_cap,
    output wire [              NUM_SLICES*48-1:0] act_umon_bind,
    output wire [NUM_SLICES*(1<<PARTID_W)*16-1:0] occupancy,
    output wire [                 NUM_SLICES-1:0] err_lost,
    output wire                                   cfg_apply,

    // controller side of the update port
    input  wire                       upd_req,
    output wire                       upd_grant,
    input  wire                       upd_wr_valid,
    input  wire [`BLL_APB_ADDR_W-1:0] upd_wr_addr,
    input  wire [               31:0] upd_wr_data,
    input  wire                       upd_go,
    output wire                       commit_pending,
    output wire                       commit_rejected,
    input  wire                       pctl_enable,

    // build parameters, for the tests to pick their variant
    output wire [31:0] param_num_slices,
    output wire [31:0] param_set_w,
    output wire [31:0] param_data_w,
    output wire [31:0] param_partid_w,
    output wire [31:0] param_has_pctl
);

  localparam integer NUM_PARTIDS = 1 << PARTID_W;

  wire [NUM_PARTIDS*`BLL_ROW_W-1:0] cfg_shadow;
  wire [                   8*6-1:0] cfg_shadow_bind;
  wire                              cfg_rd_valid;
  wire [                       2:0] cfg_rd_slice;
  wire [       `BLL_APB_ADDR_W-1:0] cfg_rd_addr;
  wire [            NUM_SLICES-1:0] cfg_rd_ack;
  wire [         NUM_SLICES*32-1:0] cfg_rd_data;

  wire [            NUM_SLICES-1:0] err_valid;
  wire [            NUM_SLICES-1:0] err_ready;
  wire [ NUM_SLICES*`BLL_ERR_W-1:0] err_type;
  wire [NUM_SLICES*`BLL_LINE_W-1:0] err_line;
  wire [   NUM_SLICES*PARTID_W-1:0] err_partid;
  wire [ NUM_SLICES*`BLL_WAY_W-1:0] err_way;
  wire [          NUM_SLICES*8-1:0] err_syndrome;

  assign param_num_slices = NUM_SLICES;
  assign param_set_w      = SET_W;
  assign param_data_w     = DATA_W;
  assign param_partid_w   = PARTID_W;
  assign param_has_pctl   = HAS_PCTL;

  wire cfg_epoch;

  bll_regs #(
      .NUM_SLICES(NUM_SLICES),
      .SET_W     (SET_W),
      .DATA_W    (DATA_W),
      .PARTID_W  (PARTID_W),
      .HAS_PCTL  (HAS_PCTL)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_apb_psel      (s_apb_psel),
      .s_apb_penable   (s_apb_penable),
      .s_apb_pwrite    (s_apb_pwrite),
      .s_apb_paddr     (s_apb_paddr),
      .s_apb_pwdata    (s_apb_pwdata),
      .s_apb_pstrb     (s_apb_pstrb),
      .s_apb_pprot     (s_apb_pprot),
      .s_apb_prdata    (s_apb_prdata),
      .s_apb_pready    (s_apb_pready),
      .s_apb_pslverr   (s_apb_pslverr),
      .s_inst_valid    (s_inst_valid),
      .s_inst_partid   (s_inst_partid),
      .s_inst_count    (s_inst_count),
      .irq             (irq),
      .cfg_shadow      (cfg_shadow),
      .cfg_shadow_bind (cfg_shadow_bind),
      .cfg_apply       (cfg_apply),
      .cfg_epoch       (cfg_epoch),
      .cfg_rd_valid    (cfg_rd_valid),
      .cfg_rd_slice    (cfg_rd_slice),
      .cfg_rd_addr     (cfg_rd_addr),
      .cfg_rd_ack      (cfg_rd_ack),
      .cfg_rd_data     (cfg_rd_data),
      .mt_go           (mt_go),
      .mt_busy         (mt_busy),
      .mt_op           (mt_op),
      .mt_scope        (mt_scope),
      .mt_partid       (mt_partid),
      .mt_way          (mt_way),
      .mt_lo_line      (mt_lo_line),
      .mt_hi_line      (mt_hi_line),
      .scrub_interval  (scrub_interval),
      .slice_mt_done   (slice_mt_done),
      .slice_mt_reclaim(slice_mt_reclaim),
      .slice_init_done (init_done),
      .slice_partid_err(slice_partid_err),
      .err_lost        (err_lost),
      .err_valid       (err_valid),
      .err_ready       (err_ready),
      .err_type        (err_type),
      .err_line        (err_line),
      .err_partid      (err_partid),
      .err_way         (err_way),
      .err_syndrome    (err_syndrome),
      .pctl_reg_valid  (),
      .pctl_reg_write  (),
      .pctl_reg_addr   (),
      .pctl_reg_wdata  (),
      .pctl_reg_strb   (),
      .pctl_reg_rdata  (32'd0),
      .pctl_reg_err    (1'b0),
      .epoch_pulse     (),
      .inst_count      (),
      .part_weight     (),
      .umon_bind_active(),
      .upd_req         (upd_req),
      .upd_grant       (upd_grant),
      .upd_wr_valid    (upd_wr_valid),
      .upd_wr_addr     (upd_wr_addr),
      .upd_wr_data     (upd_wr_data),
      .upd_go          (upd_go),
      .commit_pending  (commit_pending),
      .commit_rejected (commit_rejected),
      .pctl_enable     (pctl_enable),
      .pctl_done       (1'b0)
  );

  wire [         NUM_SLICES-1:0] ring_valid;
  wire [       NUM_SLICES*3-1:0] ring_origin;
  wire [NUM_SLICES*PARTID_W-1:0] ring_partid;
  wire [      NUM_SLICES*16-1:0] ring_count;
  wire [      NUM_SLICES*16-1:0] ring_base;

  genvar slice;
  generate
    for (slice = 0; slice < NUM_SLICES; slice = slice + 1) begin : g_stop
      localparam [2:0] SliceId = slice;
      localparam integer Previous = (slice + NUM_SLICES - 1) % NUM_SLICES;
      wire [NUM_PARTIDS*19-1:0] view;
      wire [   NUM_PARTIDS-1:0] q_at_ceiling;
      wire [   NUM_PARTIDS-1:0] q_over_ceiling;
      wire [   NUM_PARTIDS-1:0] q_over_guarantee;
      wire [   NUM_PARTIDS-1:0] q_alloc_blocked;
      wire [   NUM_PARTIDS-1:0] q_evict_blocked;

      bll_occring #(
          .NUM_SLICES(NUM_SLICES),
          .PARTID_W  (PARTID_W)
      ) u_occring (
          .clk             (clk),
          .rst_n           (rst_n),
          .slice_id        (SliceId),
          .occ_inc_valid   (occ_inc_valid[slice]),
          .occ_inc_partid  (occ_inc_partid[slice*PARTID_W+:PARTID_W]),
          .occ_dec_valid   (occ_dec_valid[slice]),
          .occ_dec_partid  (occ_dec_partid[slice*PARTID_W+:PARTID_W]),
          .cfg_apply       (cfg_apply),
          .act_guarantee   (act_guarantee[slice*NUM_PARTIDS*19+:NUM_PARTIDS*19]),
          .act_ceiling     (act_ceiling[slice*NUM_PARTIDS*19+:NUM_PARTIDS*19]),
          .ring_in_valid   (ring_valid[Previous]),
          .ring_in_origin  (ring_origin[Previous*3+:3]),
          .ring_in_partid  (ring_partid[Previous*PARTID_W+:PARTID_W]),
          .ring_in_count   (ring_count[Previous*16+:16]),
          .ring_in_base    (ring_base[Previous*16+:16]),
          .ring_out_valid  (ring_valid[slice]),
          .ring_out_origin (ring_origin[slice*3+:3]),
          .ring_out_partid (ring_partid[slice*PARTID_W+:PARTID_W]),
          .ring_out_count  (ring_count[slice*16+:16]),
          .ring_out_base   (ring_base[slice*16+:16]),
          .q_at_ceiling    (q_at_ceiling),
          .q_over_ceiling  (q_over_ceiling),
          .q_over_guarantee(q_over_guarantee),
          .q_alloc_blocked (q_alloc_blocked),
          .q_evict_blocked (q_evict_blocked),
          .occupancy       (occupancy[slice*NUM_PARTIDS*16+:NUM_PARTIDS*16]),
          .view            (view)
      );

      bll_cfgstop #(
          .NUM_SLICES(NUM_SLICES),
          .SET_W     (SET_W),
          .PARTID_W  (PARTID_W)
      ) u_cfgstop (
          .clk             (clk),
          .rst_n           (rst_n),
          .slice_id        (SliceId),
          .cfg_shadow      (cfg_shadow),
          .cfg_shadow_bind (cfg_shadow_bind),
          .cfg_apply       (cfg_apply),
          .cfg_epoch       (cfg_epoch),
          .cfg_rd_valid    (cfg_rd_valid),
          .cfg_rd_slice    (cfg_rd_slice),
          .cfg_rd_addr     (cfg_rd_addr),
          .cfg_rd_ack      (cfg_rd_ack[slice]),
          .cfg_rd_data     (cfg_rd_data[slice*32+:32]),
          .act_apply       (act_apply[slice]),
          .act_epoch       (),
          .umon_snapshot   (32'd0),
          .act_guarantee   (act_guarantee[slice*NUM_PARTIDS*19+:NUM_PARTIDS*19]),
          .act_ceiling     (act_ceiling[slice*NUM_PARTIDS*19+:NUM_PARTIDS*19]),
          .act_mshr_reserve(act_mshr_reserve[slice*NUM_PARTIDS*7+:NUM_PARTIDS*7]),
          .act_mshr_cap    (act_mshr_cap[slice*NUM_PARTIDS*7+:NUM_PARTIDS*7]),
          .act_fill_bw     (act_fill_bw[slice*NUM_PARTIDS*32+:NUM_PARTIDS*32]),
          .act_wb_bw       (act_wb_bw[slice*NUM_PARTIDS*32+:NUM_PARTIDS*32]),
          .act_stash_quota (act_stash_quota[slice*NUM_PARTIDS*16+:NUM_PARTIDS*16]),
          .act_weight      (act_weight[slice*NUM_PARTIDS*8+:NUM_PARTIDS*8]),
          .act_read_cap    (act_read_cap[slice*NUM_PARTIDS*8+:NUM_PARTIDS*8]),
          .act_write_cap   (act_write_cap[slice*NUM_PARTIDS*6+:NUM_PARTIDS*6]),
          .act_umon_bind   (act_umon_bind[slice*48+:48]),
          .init_done       (init_done[slice]),
          .slice_idle      (slice_idle[slice]),
          .slice_reclaim   (slice_mt_reclaim[slice]),
          .ev_valid        (ev_valid[slice*`BLL_NUM_CNT+:`BLL_NUM_CNT]),
          .ev_partid       (ev_partid[slice*`BLL_NUM_CNT*PARTID_W+:`BLL_NUM_CNT*PARTID_W]),
          .occupancy       (occupancy[slice*NUM_PARTIDS*16+:NUM_PARTIDS*16]),
          .view            (view),
          .stash_occ       ({NUM_PARTIDS * 16{1'b0}}),
          .src_err_valid   (src_err_valid[slice*3+:3]),
          .src_err_type    (src_err_type[slice*3*`BLL_ERR_W+:3*`BLL_ERR_W]),
          .src_err_line    (src_err_line[slice*3*`BLL_LINE_W+:3*`BLL_LINE_W]),
          .src_err_partid  (src_err_partid[slice*3*PARTID_W+:3*PARTID_W]),
          .src_err_way     (src_err_way[slice*3*`BLL_WAY_W+:3*`BLL_WAY_W]),
          .src_err_syndrome(src_err_syndrome[slice*3*8+:3*8]),
          .err_lost        (err_lost[slice]),
          .err_valid       (err_valid[slice]),
          .err_ready       (err_ready[slice]),
          .err_type        (err_type[slice*`BLL_ERR_W+:`BLL_ERR_W]),
          .err_line        (err_line[slice*`BLL_LINE_W+:`BLL_LINE_W]),
          .err_partid      (err_partid[slice*PARTID_W+:PARTID_W]),
          .err_way         (err_way[slice*`BLL_WAY_W+:`BLL_WAY_W]),
          .err_syndrome    (err_syndrome[slice*8+:8])
      );
    end
  endgenerate

endmodule
