`include "bll_defs.vh"

// Upstream AXI port of a slice. The read and write sides take bursts into the
// ROB and the write buffer, and the issue side sends them to the tagpipe one a
// cycle, parks the ones that are refused and retries them in order per ID.
// R and B leave in AXI order per ID from the read and write sides.
module bll_ingress #(
    parameter integer DATA_W      = 256,
    parameter integer PARTID_W    = 5,
    parameter integer NUM_PARTIDS = 1 << PARTID_W,
    parameter integer BEATS       = `BLL_LINE_BITS / DATA_W,
    parameter integer BEAT_W      = (BEATS > 2) ? 2 : 1
) (
    input wire clk,
    input wire rst_n,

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

    // slice status and active configuration
    input  wire                     init_done,
    input  wire [NUM_PARTIDS*8-1:0] cfg_read_cap,
    input  wire [NUM_PARTIDS*6-1:0] cfg_write_cap,
    output wire                     partid_err,

    // requests to the tagpipe
    output wire                       ig_req_valid,
    input  wire                       ig_req_ready,
    output wire                       ig_req_write,
    output wire [    `BLL_LINE_W-1:0] ig_req_line,
    output wire [       PARTID_W-1:0] ig_req_partid,
    output wire                       ig_req_stash,
    output wire [  `BLL_IDSLOT_W-1:0] ig_req_slot,
    output wire [     `BLL_SEQ_W-1:0] ig_req_seq,
    output wire [  `BLL_HANDLE_W-1:0] ig_req_handle,
    output wire [`BLL_LINE_BYTES-1:0] ig_req_mask,
    output wire [ `BLL_LINE_BITS-1:0] ig_req_wdata,
    output wire [          BEATS-1:0] ig_req_rows,

    // T4 responses
    input wire                     tp_rsp_valid,
    input wire                     tp_rsp_write,
    input wire [`BLL_HANDLE_W-1:0] tp_rsp_handle,
    input wire [   `BLL_RSP_W-1:0] tp_rsp_code,

    // hit data from the data unit
    input wire                     dt_rd_valid,
    input wire [`BLL_HANDLE_W-1:0] dt_rd_handle,
    input wire [       BEAT_W-1:0] dt_rd_beat,
    input wire [       DATA_W-1:0] dt_rd_data,
    input wire                     dt_rd_err,

    // deferred write completions from the data unit
    input wire                     dt_wdone_valid,
    input wire [`BLL_HANDLE_W-1:0] dt_wdone_handle,
    input wire                     dt_wdone_err,

    // read targets served by the fill queue
    input  wire                     fq_rd_valid,
    output wire                     fq_rd_ready,
    input  wire [`BLL_HANDLE_W-1:0] fq_rd_handle,
    input  wire [       BEAT_W-1:0] fq_rd_beat,
    input  wire [       DATA_W-1:0] fq_rd_data,
    input  wire                     fq_rd_err,

    // resource levels for parked requests
    input wire [  NUM_PARTIDS-1:0] mshr_alloc_ok,
    input wire [  NUM_PARTIDS-1:0] mshr_wait_ok,
    input wire [NUM_PARTIDS*3-1:0] mshr_alloc_avail,
    input wire                     mshr_fq_ok,
    input wire                     mshr_wbb_ok,
    input wire                     mshr_line_event
);

  localparam integer RobW = `BLL_ROB_IDX_W;
  localparam integer WbufW = `BLL_WBUF_IDX_W;
  localparam integer NumRob = `BLL_NUM_ROB;
  localparam integer NumWbuf = `BLL_NUM_WBUF;

  // Attributes that the cache ignores. AxLOCK is served as a normal access,
  // and WLAST is implied by the burst length of the AW.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [24:0] ignored_attributes = {
    s_axi_awlock,
    s_axi_awcache,
    s_axi_awprot,
    s_axi_awqos,
    s_axi_arlock,
    s_axi_arcache,
    s_axi_arprot,
    s_axi_arqos,
    s_axi_wlast
  };
  wire [4:0] ignored_user = {s_axi_awuser[7:6], s_axi_aruser[7:5]};
  // A write handle is a write-buffer index, so its upper bits are zero.
  wire [`BLL_HANDLE_W-WbufW-1:0] wdone_handle_upper = dt_wdone_handle[`BLL_HANDLE_W-1:WbufW];
  /* verilator lint_on UNUSEDSIGNAL */

  wire rd_alloc_valid;
  wire [RobW-1:0] rd_alloc_index;
  wire [`BLL_IDSLOT_W-1:0] rd_alloc_slot;
  wire [PARTID_W-1:0] rd_alloc_partid;
  wire rd_alloc_issue;
  wire [NumRob*RobW-1:0] rd_entry_next;
  wire [NumRob-1:0] rd_entry_has_next;
  wire rd_release_valid;
  wire [RobW-1:0] rd_release_index;
  wire rd_fetch_valid;
  wire [RobW-1:0] rd_fetch_index;
  wire rd_fetch_new;
  wire rd_fresh_hold;
  wire [`BLL_LINE_W-1:0] rd_fetch_line;
  wire [BEATS-1:0] rd_fetch_rows;
  wire rd_throttle;
  wire rd_partid_error;
  wire wr_alloc_valid;
  wire [WbufW-1:0] wr_alloc_index;
  wire [`BLL_IDSLOT_W-1:0] wr_alloc_slot;
  wire [PARTID_W-1:0] wr_alloc_partid;
  wire wr_alloc_issue;
  wire wr_ready_valid;
  wire [WbufW-1:0] wr_ready_index;
  wire wr_ready_issue;
  wire [NumWbuf*WbufW-1:0] wr_entry_next;
  wire [NumWbuf-1:0] wr_entry_has_next;
  wire wr_release_valid;
  wire [WbufW-1:0] wr_release_index;
  wire wr_fetch_valid;
  wire [WbufW-1:0] wr_fetch_index;
  wire [`BLL_LINE_W-1:0] wr_fetch_line;
  wire [`BLL_LINE_BYTES-1:0] wr_fetch_mask;
  wire wr_fetch_stash;
  wire [`BLL_LINE_BITS-1:0] wr_fetch_wdata;
  wire wr_partid_error;

  bll_ingress_read #(
      .DATA_W     (DATA_W),
      .PARTID_W   (PARTID_W),
      .NUM_PARTIDS(NUM_PARTIDS),
      .BEATS      (BEATS),
      .BEAT_W     (BEAT_W)
  ) u_read (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .s_axi_arid    (s_axi_arid),
      .s_axi_araddr  (s_axi_araddr),
      .s_axi_arlen   (s_axi_arlen),
      .s_axi_arsize  (s_axi_arsize),
      .s_axi_arburst (s_axi_arburst),
      .ar_user_partid(s_axi_aruser[`BLL_USER_PARTID_LSB+:`BLL_USER_PARTID_W]),
      .s_axi_arvalid (s_axi_arvalid),
      .s_axi_arready (s_axi_arready),
      .s_axi_rid     (s_axi_rid),
      .s_axi_rdata   (s_axi_rdata),
      .s_axi_rresp   (s_axi_rresp),
      .s_axi_rlast   (s_axi_rlast),
      .s_axi_rvalid  (s_axi_rvalid),
      .s_axi_rready  (s_axi_rready),
      .cfg_read_cap  (cfg_read_cap),
      .partid_error  (rd_partid_error),
      .dt_rd_valid   (dt_rd_valid),
      .dt_rd_handle  (dt_rd_handle),
      .dt_rd_beat    (dt_rd_beat),
      .dt_rd_data    (dt_rd_data),
      .dt_rd_err     (dt_rd_err),
      .fq_rd_valid   (fq_rd_valid),
      .fq_rd_ready   (fq_rd_ready),
      .fq_rd_handle  (fq_rd_handle),
      .fq_rd_beat    (fq_rd_beat),
      .fq_rd_data    (fq_rd_data),
      .fq_rd_err     (fq_rd_err),
      .alloc_valid   (rd_alloc_valid),
      .alloc_index   (rd_alloc_index),
      .alloc_slot    (rd_alloc_slot),
      .alloc_partid  (rd_alloc_partid),
      .alloc_issue   (rd_alloc_issue),
      .entry_next    (rd_entry_next),
      .entry_has_next(rd_entry_has_next),
      .release_valid (rd_release_valid),
      .release_index (rd_release_index),
      .fetch_valid   (rd_fetch_valid),
      .fetch_index   (rd_fetch_index),
      .fetch_new     (rd_fetch_new),
      .fresh_hold    (rd_fresh_hold),
      .fetch_line    (rd_fetch_line),
      .fetch_rows    (rd_fetch_rows),
      .fill_throttle (rd_throttle)
  );

  bll_ingress_write #(
      .DATA_W     (DATA_W),
      .PARTID_W   (PARTID_W),
      .NUM_PARTIDS(NUM_PARTIDS),
      .BEATS      (BEATS),
      .BEAT_W     (BEAT_W)
  ) u_write (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (init_done),
      .s_axi_awid     (s_axi_awid),
      .s_axi_awaddr   (s_axi_awaddr),
      .s_axi_awlen    (s_axi_awlen),
      .s_axi_awsize   (s_axi_awsize),
      .s_axi_awburst  (s_axi_awburst),
      .aw_user_partid (s_axi_awuser[`BLL_USER_PARTID_LSB+:`BLL_USER_PARTID_W]),
      .aw_user_stash  (s_axi_awuser[`BLL_USER_STASH_BIT]),
      .s_axi_awvalid  (s_axi_awvalid),
      .s_axi_awready  (s_axi_awready),
      .s_axi_wdata    (s_axi_wdata),
      .s_axi_wstrb    (s_axi_wstrb),
      .s_axi_wvalid   (s_axi_wvalid),
      .s_axi_wready   (s_axi_wready),
      .s_axi_bid      (s_axi_bid),
      .s_axi_bresp    (s_axi_bresp),
      .s_axi_bvalid   (s_axi_bvalid),
      .s_axi_bready   (s_axi_bready),
      .cfg_write_cap  (cfg_write_cap),
      .partid_error   (wr_partid_error),
      .tp_rsp_valid   (tp_rsp_valid),
      .tp_rsp_write   (tp_rsp_write),
      .tp_rsp_handle  (tp_rsp_handle[WbufW-1:0]),
      .tp_rsp_code    (tp_rsp_code),
      .dt_wdone_valid (dt_wdone_valid),
      .dt_wdone_handle(dt_wdone_handle[WbufW-1:0]),
      .dt_wdone_err   (dt_wdone_err),
      .alloc_valid    (wr_alloc_valid),
      .alloc_index    (wr_alloc_index),
      .alloc_slot     (wr_alloc_slot),
      .alloc_partid   (wr_alloc_partid),
      .alloc_issue    (wr_alloc_issue),
      .ready_valid    (wr_ready_valid),
      .ready_index    (wr_ready_index),
      .ready_issue    (wr_ready_issue),
      .entry_next     (wr_entry_next),
      .entry_has_next (wr_entry_has_next),
      .release_valid  (wr_release_valid),
      .release_index  (wr_release_index),
      .fetch_valid    (wr_fetch_valid),
      .fetch_index    (wr_fetch_index),
      .fetch_line     (wr_fetch_line),
      .fetch_mask     (wr_fetch_mask),
      .fetch_stash    (wr_fetch_stash),
      .fetch_wdata    (wr_fetch_wdata)
  );

  bll_ingress_issue #(
      .PARTID_W   (PARTID_W),
      .NUM_PARTIDS(NUM_PARTIDS)
  ) u_issue (
      .clk              (clk),
      .rst_n            (rst_n),
      .rd_alloc_valid   (rd_alloc_valid),
      .rd_alloc_index   (rd_alloc_index),
      .rd_alloc_slot    (rd_alloc_slot),
      .rd_alloc_partid  (rd_alloc_partid),
      .rd_alloc_issue   (rd_alloc_issue),
      .rd_entry_next    (rd_entry_next),
      .rd_entry_has_next(rd_entry_has_next),
      .rd_release_valid (rd_release_valid),
      .rd_release_index (rd_release_index),
      .rd_fetch_valid   (rd_fetch_valid),
      .rd_fetch_index   (rd_fetch_index),
      .rd_fetch_new     (rd_fetch_new),
      .rd_fresh_hold    (rd_fresh_hold),
      .rd_throttle      (rd_throttle),
      .wr_alloc_valid   (wr_alloc_valid),
      .wr_alloc_index   (wr_alloc_index),
      .wr_alloc_slot    (wr_alloc_slot),
      .wr_alloc_partid  (wr_alloc_partid),
      .wr_alloc_issue   (wr_alloc_issue),
      .wr_ready_valid   (wr_ready_valid),
      .wr_ready_index   (wr_ready_index),
      .wr_ready_issue   (wr_ready_issue),
      .wr_entry_next    (wr_entry_next),
      .wr_entry_has_next(wr_entry_has_next),
      .wr_release_valid (wr_release_valid),
      .wr_release_index (wr_release_index),
      .wr_fetch_valid   (wr_fetch_valid),
      .wr_fetch_index   (wr_fetch_index),
      .ig_req_valid     (ig_req_valid),
      .ig_req_ready     (ig_req_ready),
      .ig_req_write     (ig_req_write),
      .ig_req_partid    (ig_req_partid),
      .ig_req_slot      (ig_req_slot),
      .ig_req_seq       (ig_req_seq),
      .ig_req_handle    (ig_req_handle),
      .tp_rsp_valid     (tp_rsp_valid),
      .tp_rsp_write     (tp_rsp_write),
      .tp_rsp_handle    (tp_rsp_handle),
      .tp_rsp_code      (tp_rsp_code),
      .mshr_alloc_ok    (mshr_alloc_ok),
      .mshr_wait_ok     (mshr_wait_ok),
      .mshr_alloc_avail (mshr_alloc_avail),
      .mshr_fq_ok       (mshr_fq_ok),
      .mshr_wbb_ok      (mshr_wbb_ok),
      .mshr_line_event  (mshr_line_event)
  );

  // Line, mask and data of the request come from the side that was fetched
  assign ig_req_line  = ig_req_write ? wr_fetch_line : rd_fetch_line;
  assign ig_req_mask  = ig_req_write ? wr_fetch_mask : {`BLL_LINE_BYTES{1'b0}};
  assign ig_req_stash = ig_req_write && wr_fetch_stash;
  assign ig_req_wdata = wr_fetch_wdata;
  assign ig_req_rows  = ig_req_write ? {BEATS{1'b0}} : rd_fetch_rows;

  // PARTID errors. An AR and an AW error in one cycle give two pulses.
  reg [3:0] partid_pending_reg;
  reg partid_err_reg;
  wire [4:0] partid_total = {1'b0, partid_pending_reg} + {4'd0, rd_partid_error} +
      {4'd0, wr_partid_error};
  wire partid_emit = (partid_total != 5'd0);
  wire [4:0] partid_left = partid_total - {4'd0, partid_emit};

  always @(posedge clk) begin
    if (!rst_n) begin
      partid_pending_reg <= 4'd0;
      partid_err_reg <= 1'b0;
    end else begin
      partid_pending_reg <= partid_left[4] ? 4'hf : partid_left[3:0];
      partid_err_reg <= partid_emit;
    end
  end

  assign partid_err = partid_err_reg;

endmodule
