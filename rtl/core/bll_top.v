`include "bll_defs.vh"

// Banihal-LLC top level: NUM_SLICES cache slices, the register block and,
// in srv, the partition controller.
// The variant is chosen by the parameters (srv 8/11/256/5/1/96, edge 4/10/128/4/0/64).
module bll_top #(
    parameter integer NUM_SLICES = `BLL_SRV_NUM_SLICES,
    parameter integer SET_W      = `BLL_SRV_SET_W,
    parameter integer DATA_W     = `BLL_SRV_DATA_W,
    parameter integer PARTID_W   = `BLL_SRV_PARTID_W,
    parameter integer HAS_PCTL   = `BLL_SRV_HAS_PCTL,
    parameter integer NUM_WREC   = `BLL_SRV_NUM_WREC,
    parameter integer WORDS_BEAT = DATA_W / 64
) (
    input wire clk,
    input wire rst_n,

    // upstream AXI4 slaves, one per slice
    input wire [NUM_SLICES*(`BLL_AXI_ID_W)-1:0] s_axi_awid,
    input wire [NUM_SLICES*(`BLL_ADDR_W)-1:0] s_axi_awaddr,
    input wire [NUM_SLICES*(8)-1:0] s_axi_awlen,
    input wire [NUM_SLICES*(3)-1:0] s_axi_awsize,
    input wire [NUM_SLICES*(2)-1:0] s_axi_awburst,
    input wire [NUM_SLICES*(1)-1:0] s_axi_awlock,
    input wire [NUM_SLICES*(4)-1:0] s_axi_awcache,
    input wire [NUM_SLICES*(3)-1:0] s_axi_awprot,
    input wire [NUM_SLICES*(4)-1:0] s_axi_awqos,
    input wire [NUM_SLICES*(`BLL_AXI_USER_W)-1:0] s_axi_awuser,
    input wire [NUM_SLICES*(1)-1:0] s_axi_awvalid,
    output wire [NUM_SLICES*(1)-1:0] s_axi_awready,
    input wire [NUM_SLICES*(DATA_W)-1:0] s_axi_wdata,
    input wire [NUM_SLICES*(DATA_W/8)-1:0] s_axi_wstrb,
    input wire [NUM_SLICES*(1)-1:0] s_axi_wlast,
    input wire [NUM_SLICES*(1)-1:0] s_axi_wvalid,
    output wire [NUM_SLICES*(1)-1:0] s_axi_wready,
    output wire [NUM_SLICES*(`BLL_AXI_ID_W)-1:0] s_axi_bid,
    output wire [NUM_SLICES*(2)-1:0] s_axi_bresp,
    output wire [NUM_SLICES*(1)-1:0] s_axi_bvalid,
    input wire [NUM_SLICES*(1)-1:0] s_axi_bready,
    input wire [NUM_SLICES*(`BLL_AXI_ID_W)-1:0] s_axi_arid,
    input wire [NUM_SLICES*(`BLL_ADDR_W)-1:0] s_axi_araddr,
    input wire [NUM_SLICES*(8)-1:0] s_axi_arlen,
    input wire [NUM_SLICES*(3)-1:0] s_axi_arsize,
    input wire [NUM_SLICES*(2)-1:0] s_axi_arburst,
    input wire [NUM_SLICES*(1)-1:0] s_axi_arlock,
    input wire [NUM_SLICES*(4)-1:0] s_axi_arcache,
    input wire [NUM_SLICES*(3)-1:0] s_axi_arprot,
    input wire [NUM_SLICES*(4)-1:0] s_axi_arqos,
    input wire [NUM_SLICES*(`BLL_AXI_USER_W)-1:0] s_axi_aruser,
    input wire [NUM_SLICES*(1)-1:0] s_axi_arvalid,
    output wire [NUM_SLICES*(1)-1:0] s_axi_arready,
    output wire [NUM_SLICES*(`BLL_AXI_ID_W)-1:0] s_axi_rid,
    output wire [NUM_SLICES*(DATA_W)-1:0] s_axi_rdata,
    output wire [NUM_SLICES*(2)-1:0] s_axi_rresp,
    output wire [NUM_SLICES*(1)-1:0] s_axi_rlast,
    output wire [NUM_SLICES*(1)-1:0] s_axi_rvalid,
    input wire [NUM_SLICES*(1)-1:0] s_axi_rready,

    // memory AXI4 masters, one per slice
    output wire [NUM_SLICES*(`BLL_MEM_ID_W)-1:0] m_axi_awid,
    output wire [NUM_SLICES*(`BLL_ADDR_W)-1:0] m_axi_awaddr,
    output wire [NUM_SLICES*(8)-1:0] m_axi_awlen,
    output wire [NUM_SLICES*(3)-1:0] m_axi_awsize,
    output wire [NUM_SLICES*(2)-1:0] m_axi_awburst,
    output wire [NUM_SLICES*(1)-1:0] m_axi_awlock,
    output wire [NUM_SLICES*(4)-1:0] m_axi_awcache,
    output wire [NUM_SLICES*(3)-1:0] m_axi_awprot,
    output wire [NUM_SLICES*(4)-1:0] m_axi_awqos,
    output wire [NUM_SLICES*(`BLL_AXI_USER_W)-1:0] m_axi_awuser,
    output wire [NUM_SLICES*(1)-1:0] m_axi_awvalid,
    input wire [NUM_SLICES*(1)-1:0] m_axi_awready,
    output wire [NUM_SLICES*(DATA_W)-1:0] m_axi_wdata,
    output wire [NUM_SLICES*(DATA_W/8)-1:0] m_axi_wstrb,
    output wire [NUM_SLICES*(WORDS_BEAT)-1:0] m_axi_wuser,
    output wire [NUM_SLICES*(1)-1:0] m_axi_wlast,
    output wire [NUM_SLICES*(1)-1:0] m_axi_wvalid,
    input wire [NUM_SLICES*(1)-1:0] m_axi_wready,
    input wire [NUM_SLICES*(`BLL_MEM_ID_W)-1:0] m_axi_bid,
    input wire [NUM_SLICES*(2)-1:0] m_axi_bresp,
    input wire [NUM_SLICES*(1)-1:0] m_axi_bvalid,
    output wire [NUM_SLICES*(1)-1:0] m_axi_bready,
    output wire [NUM_SLICES*(`BLL_MEM_ID_W)-1:0] m_axi_arid,
    output wire [NUM_SLICES*(`BLL_ADDR_W)-1:0] m_axi_araddr,
    output wire [NUM_SLICES*(8)-1:0] m_axi_arlen,
    output wire [NUM_SLICES*(3)-1:0] m_axi_arsize,
    output wire [NUM_SLICES*(2)-1:0] m_axi_arburst,
    output wire [NUM_SLICES*(1)-1:0] m_axi_arlock,
    output wire [NUM_SLICES*(4)-1:0] m_axi_arcache,
    output wire [NUM_SLICES*(3)-1:0] m_axi_arprot,
    output wire [NUM_SLICES*(4)-1:0] m_axi_arqos,
    output wire [NUM_SLICES*(`BLL_AXI_USER_W)-1:0] m_axi_aruser,
    output wire [NUM_SLICES*(1)-1:0] m_axi_arvalid,
    input wire [NUM_SLICES*(1)-1:0] m_axi_arready,
    input wire [NUM_SLICES*(`BLL_MEM_ID_W)-1:0] m_axi_rid,
    input wire [NUM_SLICES*(DATA_W)-1:0] m_axi_rdata,
    input wire [NUM_SLICES*(2)-1:0] m_axi_rresp,
    input wire [NUM_SLICES*(WORDS_BEAT)-1:0] m_axi_ruser,
    input wire [NUM_SLICES*(1)-1:0] m_axi_rlast,
    input wire [NUM_SLICES*(1)-1:0] m_axi_rvalid,
    output wire [NUM_SLICES*(1)-1:0] m_axi_rready,

    // registers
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

    output wire irq
);

  wire [(1<<PARTID_W)*`BLL_ROW_W-1:0] cfg_shadow;
  wire [                     8*6-1:0] cfg_shadow_bind;
  wire                                cfg_apply;
  wire                                cfg_epoch;
  wire                                umon_rd_valid;
  wire [                         2:0] umon_rd_monitor;
  wire [                         4:0] umon_rd_entry;
  wire [           NUM_SLICES*32-1:0] slice_umon_rd_data;
  wire                                cfg_rd_valid;
  wire [                         2:0] cfg_rd_slice;
  wire [         `BLL_APB_ADDR_W-1:0] cfg_rd_addr;
  wire [              NUM_SLICES-1:0] slice_cfg_rd_ack;
  wire [           NUM_SLICES*32-1:0] slice_cfg_rd_data;
  wire [              NUM_SLICES-1:0] slice_err_lost;
  wire [              NUM_SLICES-1:0] slice_init_done;
  wire [              NUM_SLICES-1:0] slice_partid_err;
  wire [          NUM_SLICES*(1)-1:0] slice_err_valid;
  wire [          NUM_SLICES*(1)-1:0] slice_err_ready;
  wire [ NUM_SLICES*(`BLL_ERR_W)-1:0] slice_err_type;
  wire [NUM_SLICES*(`BLL_LINE_W)-1:0] slice_err_line;
  wire [   NUM_SLICES*(PARTID_W)-1:0] slice_err_partid;
  wire [ NUM_SLICES*(`BLL_WAY_W)-1:0] slice_err_way;
  wire [          NUM_SLICES*(8)-1:0] slice_err_syndrome;
  wire [              NUM_SLICES-1:0] ring_valid;
  wire [            NUM_SLICES*3-1:0] ring_origin;
  wire [     NUM_SLICES*PARTID_W-1:0] ring_partid;
  wire [           NUM_SLICES*16-1:0] ring_count;
  wire [           NUM_SLICES*16-1:0] ring_base;
  wire                                mt_go;
  wire                                mt_busy;
  wire [                         1:0] mt_op;
  wire [                         1:0] mt_scope;
  wire [      `BLL_USER_PARTID_W-1:0] mt_partid;
  wire [              `BLL_WAY_W-1:0] mt_way;
  wire [             `BLL_LINE_W-1:0] mt_lo_line;
  wire [             `BLL_LINE_W-1:0] mt_hi_line;
  wire [                        23:0] scrub_interval;
  wire [              NUM_SLICES-1:0] slice_mt_done;
  wire [              NUM_SLICES-1:0] slice_mt_reclaim;

  // Controller side of the register block
  localparam integer NumPartids = 1 << PARTID_W;
  wire                       pctl_reg_valid;
  wire                       pctl_reg_write;
  wire [                7:0] pctl_reg_addr;
  wire [               31:0] pctl_reg_wdata;
  wire [                3:0] pctl_reg_strb;
  wire [               31:0] pctl_reg_rdata;
  wire                       pctl_reg_err;
  wire                       epoch_pulse;
  wire [  NumPartids*32-1:0] inst_count;
  wire [   NumPartids*8-1:0] part_weight;
  wire [               47:0] umon_bind_active;
  wire                       upd_req;
  wire                       upd_grant;
  wire                       upd_wr_valid;
  wire [`BLL_APB_ADDR_W-1:0] upd_wr_addr;
  wire [               31:0] upd_wr_data;
  wire                       upd_go;
  wire                       commit_pending;
  wire                       commit_rejected;
  wire                       pctl_enable;
  wire                       pctl_done;

  genvar slice;
  generate
    for (slice = 0; slice < NUM_SLICES; slice = slice + 1) begin : g_slice
      localparam [2:0] SliceId = slice;
      // slice s hears slice s-1, slice 0 hears the last one
      localparam integer Previous = (slice + NUM_SLICES - 1) % NUM_SLICES;
      bll_slice #(
          .NUM_SLICES(NUM_SLICES),
          .SET_W(SET_W),
          .DATA_W(DATA_W),
          .PARTID_W(PARTID_W),
          .NUM_WREC(NUM_WREC)
      ) u_slice (
          .clk(clk),
          .rst_n(rst_n),
          .slice_id(SliceId),
          .s_axi_awid(s_axi_awid[slice*(`BLL_AXI_ID_W)+:(`BLL_AXI_ID_W)]),
          .s_axi_awaddr(s_axi_awaddr[slice*(`BLL_ADDR_W)+:(`BLL_ADDR_W)]),
          .s_axi_awlen(s_axi_awlen[slice*(8)+:(8)]),
          .s_axi_awsize(s_axi_awsize[slice*(3)+:(3)]),
          .s_axi_awburst(s_axi_awburst[slice*(2)+:(2)]),
          .s_axi_awlock(s_axi_awlock[slice*(1)+:(1)]),
          .s_axi_awcache(s_axi_awcache[slice*(4)+:(4)]),
          .s_axi_awprot(s_axi_awprot[slice*(3)+:(3)]),
          .s_axi_awqos(s_axi_awqos[slice*(4)+:(4)]),
          .s_axi_awuser(s_axi_awuser[slice*(`BLL_AXI_USER_W)+:(`BLL_AXI_USER_W)]),
          .s_axi_awvalid(s_axi_awvalid[slice*(1)+:(1)]),
          .s_axi_awready(s_axi_awready[slice*(1)+:(1)]),
          .s_axi_wdata(s_axi_wdata[slice*(DATA_W)+:(DATA_W)]),
          .s_axi_wstrb(s_axi_wstrb[slice*(DATA_W/8)+:(DATA_W/8)]),
          .s_axi_wlast(s_axi_wlast[slice*(1)+:(1)]),
          .s_axi_wvalid(s_axi_wvalid[slice*(1)+:(1)]),
          .s_axi_wready(s_axi_wready[slice*(1)+:(1)]),
          .s_axi_bid(s_axi_bid[slice*(`BLL_AXI_ID_W)+:(`BLL_AXI_ID_W)]),
          .s_axi_bresp(s_axi_bresp[slice*(2)+:(2)]),
          .s_axi_bvalid(s_axi_bvalid[slice*(1)+:(1)]),
          .s_axi_bready(s_axi_bready[slice*(1)+:(1)]),
          .s_axi_arid(s_axi_arid[slice*(`BLL_AXI_ID_W)+:(`BLL_AXI_ID_W)]),
          .s_axi_araddr(s_axi_araddr[slice*(`BLL_ADDR_W)+:(`BLL_ADDR_W)]),
          .s_axi_arlen(s_axi_arlen[slice*(8)+:(8)]),
          .s_axi_arsize(s_axi_arsize[slice*(3)+:(3)]),
          .s_axi_arburst(s_axi_arburst[slice*(2)+:(2)]),
          .s_axi_arlock(s_axi_arlock[slice*(1)+:(1)]),
          .s_axi_arcache(s_axi_arcache[slice*(4)+:(4)]),
          .s_axi_arprot(s_axi_arprot[slice*(3)+:(3)]),
          .s_axi_arqos(s_axi_arqos[slice*(4)+:(4)]),
          .s_axi_aruser(s_axi_aruser[slice*(`BLL_AXI_USER_W)+:(`BLL_AXI_USER_W)]),
          .s_axi_arvalid(s_axi_arvalid[slice*(1)+:(1)]),
          .s_axi_arready(s_axi_arready[slice*(1)+:(1)]),
          .s_axi_rid(s_axi_rid[slice*(`BLL_AXI_ID_W)+:(`BLL_AXI_ID_W)]),
          .s_axi_rdata(s_axi_rdata[slice*(DATA_W)+:(DATA_W)]),
          .s_axi_rresp(s_axi_rresp[slice*(2)+:(2)]),
          .s_axi_rlast(s_axi_rlast[slice*(1)+:(1)]),
          .s_axi_rvalid(s_axi_rvalid[slice*(1)+:(1)]),
          .s_axi_rready(s_axi_rready[slice*(1)+:(1)]),
          .m_axi_awid(m_axi_awid[slice*(`BLL_MEM_ID_W)+:(`BLL_MEM_ID_W)]),
          .m_axi_awaddr(m_axi_awaddr[slice*(`BLL_ADDR_W)+:(`BLL_ADDR_W)]),
          .m_axi_awlen(m_axi_awlen[slice*(8)+:(8)]),
          .m_axi_awsize(m_axi_awsize[slice*(3)+:(3)]),
          .m_axi_awburst(m_axi_awburst[slice*(2)+:(2)]),
          .m_axi_awlock(m_axi_awlock[slice*(1)+:(1)]),
          .m_axi_awcache(m_axi_awcache[slice*(4)+:(4)]),
          .m_axi_awprot(m_axi_awprot[slice*(3)+:(3)]),
          .m_axi_awqos(m_axi_awqos[slice*(4)+:(4)]),
          .m_axi_awuser(m_axi_awuser[slice*(`BLL_AXI_USER_W)+:(`BLL_AXI_USER_W)]),
          .m_axi_awvalid(m_axi_awvalid[slice*(1)+:(1)]),
          .m_axi_awready(m_axi_awready[slice*(1)+:(1)]),
          .m_axi_wdata(m_axi_wdata[slice*(DATA_W)+:(DATA_W)]),
          .m_axi_wstrb(m_axi_wstrb[slice*(DATA_W/8)+:(DATA_W/8)]),
          .m_axi_wuser(m_axi_wuser[slice*(WORDS_BEAT)+:(WORDS_BEAT)]),
          .m_axi_wlast(m_axi_wlast[slice*(1)+:(1)]),
          .m_axi_wvalid(m_axi_wvalid[slice*(1)+:(1)]),
          .m_axi_wready(m_axi_wready[slice*(1)+:(1)]),
          .m_axi_bid(m_axi_bid[slice*(`BLL_MEM_ID_W)+:(`BLL_MEM_ID_W)]),
          .m_axi_bresp(m_axi_bresp[slice*(2)+:(2)]),
          .m_axi_bvalid(m_axi_bvalid[slice*(1)+:(1)]),
          .m_axi_bready(m_axi_bready[slice*(1)+:(1)]),
          .m_axi_arid(m_axi_arid[slice*(`BLL_MEM_ID_W)+:(`BLL_MEM_ID_W)]),
          .m_axi_araddr(m_axi_araddr[slice*(`BLL_ADDR_W)+:(`BLL_ADDR_W)]),
          .m_axi_arlen(m_axi_arlen[slice*(8)+:(8)]),
          .m_axi_arsize(m_axi_arsize[slice*(3)+:(3)]),
          .m_axi_arburst(m_axi_arburst[slice*(2)+:(2)]),
          .m_axi_arlock(m_axi_arlock[slice*(1)+:(1)]),
          .m_axi_arcache(m_axi_arcache[slice*(4)+:(4)]),
          .m_axi_arprot(m_axi_arprot[slice*(3)+:(3)]),
          .m_axi_arqos(m_axi_arqos[slice*(4)+:(4)]),
          .m_axi_aruser(m_axi_aruser[slice*(`BLL_AXI_USER_W)+:(`BLL_AXI_USER_W)]),
          .m_axi_arvalid(m_axi_arvalid[slice*(1)+:(1)]),
          .m_axi_arready(m_axi_arready[slice*(1)+:(1)]),
          .m_axi_rid(m_axi_rid[slice*(`BLL_MEM_ID_W)+:(`BLL_MEM_ID_W)]),
          .m_axi_rdata(m_axi_rdata[slice*(DATA_W)+:(DATA_W)]),
          .m_axi_rresp(m_axi_rresp[slice*(2)+:(2)]),
          .m_axi_ruser(m_axi_ruser[slice*(WORDS_BEAT)+:(WORDS_BEAT)]),
          .m_axi_rlast(m_axi_rlast[slice*(1)+:(1)]),
          .m_axi_rvalid(m_axi_rvalid[slice*(1)+:(1)]),
          .m_axi_rready(m_axi_rready[slice*(1)+:(1)]),
          .cfg_shadow(cfg_shadow),
          .cfg_shadow_bind(cfg_shadow_bind),
          .cfg_apply(cfg_apply),
          .cfg_epoch(cfg_epoch),
          .cfg_rd_valid(cfg_rd_valid),
          .cfg_rd_slice(cfg_rd_slice),
          .cfg_rd_addr(cfg_rd_addr),
          .cfg_rd_ack(slice_cfg_rd_ack[slice]),
          .cfg_rd_data(slice_cfg_rd_data[slice*32+:32]),
          .mt_go(mt_go),
          .mt_busy(mt_busy),
          .mt_op(mt_op),
          .mt_scope(mt_scope),
          .mt_partid(mt_partid),
          .mt_way(mt_way),
          .mt_lo_line(mt_lo_line),
          .mt_hi_line(mt_hi_line),
          .scrub_interval(scrub_interval),
          .mt_done(slice_mt_done[slice]),
          .mt_reclaim(slice_mt_reclaim[slice]),
          .ring_in_valid(ring_valid[Previous]),
          .ring_in_origin(ring_origin[Previous*3+:3]),
          .ring_in_partid(ring_partid[Previous*PARTID_W+:PARTID_W]),
          .ring_in_count(ring_count[Previous*16+:16]),
          .ring_in_base(ring_base[Previous*16+:16]),
          .ring_out_valid(ring_valid[slice]),
          .ring_out_origin(ring_origin[slice*3+:3]),
          .ring_out_partid(ring_partid[slice*PARTID_W+:PARTID_W]),
          .ring_out_count(ring_count[slice*16+:16]),
          .ring_out_base(ring_base[slice*16+:16]),
          .umon_rd_valid(umon_rd_valid),
          .umon_rd_monitor(umon_rd_monitor),
          .umon_rd_entry(umon_rd_entry),
          .umon_rd_data(slice_umon_rd_data[slice*32+:32]),
          .init_done(slice_init_done[slice]),
          .partid_err(slice_partid_err[slice]),
          .err_lost(slice_err_lost[slice]),
          .err_valid(slice_err_valid[slice]),
          .err_ready(slice_err_ready[slice]),
          .err_type(slice_err_type[slice*(`BLL_ERR_W)+:(`BLL_ERR_W)]),
          .err_line(slice_err_line[slice*(`BLL_LINE_W)+:(`BLL_LINE_W)]),
          .err_partid(slice_err_partid[slice*(PARTID_W)+:(PARTID_W)]),
          .err_way(slice_err_way[slice*(`BLL_WAY_W)+:(`BLL_WAY_W)]),
          .err_syndrome(slice_err_syndrome[slice*(8)+:(8)])
      );
    end
  endgenerate

  bll_regs #(
      .NUM_SLICES(NUM_SLICES),
      .SET_W(SET_W),
      .DATA_W(DATA_W),
      .PARTID_W(PARTID_W),
      .HAS_PCTL(HAS_PCTL)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .s_inst_valid(s_inst_valid),
      .s_inst_partid(s_inst_partid),
      .s_inst_count(s_inst_count),
      .irq(irq),
      .cfg_shadow(cfg_shadow),
      .cfg_shadow_bind(cfg_shadow_bind),
      .cfg_apply(cfg_apply),
      .cfg_epoch(cfg_epoch),
      .cfg_rd_valid(cfg_rd_valid),
      .cfg_rd_slice(cfg_rd_slice),
      .cfg_rd_addr(cfg_rd_addr),
      .cfg_rd_ack(slice_cfg_rd_ack),
      .cfg_rd_data(slice_cfg_rd_data),
      .mt_go(mt_go),
      .mt_busy(mt_busy),
      .mt_op(mt_op),
      .mt_scope(mt_scope),
      .mt_partid(mt_partid),
      .mt_way(mt_way),
      .mt_lo_line(mt_lo_line),
      .mt_hi_line(mt_hi_line),
      .scrub_interval(scrub_interval),
      .slice_mt_done(slice_mt_done),
      .slice_mt_reclaim(slice_mt_reclaim),
      .slice_init_done(slice_init_done),
      .slice_partid_err(slice_partid_err),
      .err_lost(slice_err_lost),
      .err_valid(slice_err_valid),
      .err_ready(slice_err_ready),
      .err_type(slice_err_type),
      .err_line(slice_err_line),
      .err_partid(slice_err_partid),
      .err_way(slice_err_way),
      .err_syndrome(slice_err_syndrome),
      .pctl_reg_valid(pctl_reg_valid),
      .pctl_reg_write(pctl_reg_write),
      .pctl_reg_addr(pctl_reg_addr),
      .pctl_reg_wdata(pctl_reg_wdata),
      .pctl_reg_strb(pctl_reg_strb),
      .pctl_reg_rdata(pctl_reg_rdata),
      .pctl_reg_err(pctl_reg_err),
      .epoch_pulse(epoch_pulse),
      .inst_count(inst_count),
      .part_weight(part_weight),
      .umon_bind_active(umon_bind_active),
      .upd_req(upd_req),
      .upd_grant(upd_grant),
      .upd_wr_valid(upd_wr_valid),
      .upd_wr_addr(upd_wr_addr),
      .upd_wr_data(upd_wr_data),
      .upd_go(upd_go),
      .commit_pending(commit_pending),
      .commit_rejected(commit_rejected),
      .pctl_enable(pctl_enable),
      .pctl_done(pctl_done)
  );

  // Partition controller, srv only
  generate
    if (HAS_PCTL != 0) begin : g_pctl
      bll_pctl #(
          .NUM_SLICES(NUM_SLICES),
          .PARTID_W  (PARTID_W)
      ) u_pctl (
          .clk(clk),
          .rst_n(rst_n),
          .pctl_reg_valid(pctl_reg_valid),
          .pctl_reg_write(pctl_reg_write),
          .pctl_reg_addr(pctl_reg_addr),
          .pctl_reg_wdata(pctl_reg_wdata),
          .pctl_reg_strb(pctl_reg_strb),
          .pctl_reg_rdata(pctl_reg_rdata),
          .pctl_reg_err(pctl_reg_err),
          .epoch_boundary(epoch_pulse),
          .inst_count(inst_count),
          .part_weight(part_weight),
          .umon_bind_active(umon_bind_active),
          .umon_rd_valid(umon_rd_valid),
          .umon_rd_monitor(umon_rd_monitor),
          .umon_rd_entry(umon_rd_entry),
          .umon_rd_data(slice_umon_rd_data),
          .upd_req(upd_req),
          .upd_grant(upd_grant),
          .upd_wr_valid(upd_wr_valid),
          .upd_wr_addr(upd_wr_addr),
          .upd_wr_data(upd_wr_data),
          .upd_go(upd_go),
          .commit_pending(commit_pending),
          .commit_rejected(commit_rejected),
          .cfg_apply(cfg_apply),
          .pctl_enable(pctl_enable),
          .pctl_done(pctl_done)
      );
    end else begin : g_no_pctl
      assign pctl_reg_rdata = 32'd0;
      assign pctl_reg_err = 1'b1;
      assign umon_rd_valid = 1'b0;
      assign umon_rd_monitor = 3'd0;
      assign umon_rd_entry = 5'd0;
      assign upd_req = 1'b0;
      assign upd_wr_valid = 1'b0;
      assign upd_wr_addr = {`BLL_APB_ADDR_W{1'b0}};
      assign upd_wr_data = 32'd0;
      assign upd_go = 1'b0;
      assign pctl_enable = 1'b0;
      assign pctl_done = 1'b0;
    end
  endgenerate

  // Without the controller these nets have no reader
  wire unused_pctl = &{
    1'b0,
    pctl_reg_valid,
    pctl_reg_write,
    pctl_reg_addr,
    pctl_reg_wdata,
    pctl_reg_strb,
    epoch_pulse,
    inst_count,
    part_weight,
    umon_bind_active,
    upd_grant,
    commit_pending,
    commit_rejected,
    slice_umon_rd_data
  };

endmodule
