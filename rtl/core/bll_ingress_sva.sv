`include "bll_defs.vh"

// Checks for bll_ingress: AXI and tagpipe handshakes, per-ID order of R and
// B, entry bounds and B timing
module bll_ingress_sva #(
    parameter integer DATA_W      = 256,
    parameter integer PARTID_W    = 5,
    parameter integer NUM_PARTIDS = 1 << PARTID_W,
    parameter integer BEATS       = `BLL_LINE_BITS / DATA_W,
    parameter integer BEAT_W      = (BEATS > 2) ? 2 : 1
) (
    input wire clk,
    input wire rst_n,
    input wire init_done,

    input wire [  `BLL_AXI_ID_W-1:0] s_axi_awid,
    input wire [    `BLL_ADDR_W-1:0] s_axi_awaddr,
    input wire [                7:0] s_axi_awlen,
    input wire [                2:0] s_axi_awsize,
    input wire [                1:0] s_axi_awburst,
    input wire [`BLL_AXI_USER_W-1:0] s_axi_awuser,
    input wire                       s_axi_awvalid,
    input wire                       s_axi_awready,
    input wire [         DATA_W-1:0] s_axi_wdata,
    input wire [       DATA_W/8-1:0] s_axi_wstrb,
    input wire                       s_axi_wlast,
    input wire                       s_axi_wvalid,
    input wire                       s_axi_wready,
    input wire [  `BLL_AXI_ID_W-1:0] s_axi_bid,
    input wire [                1:0] s_axi_bresp,
    input wire                       s_axi_bvalid,
    input wire                       s_axi_bready,
    input wire [  `BLL_AXI_ID_W-1:0] s_axi_arid,
    input wire [    `BLL_ADDR_W-1:0] s_axi_araddr,
    input wire [                7:0] s_axi_arlen,
    input wire [                2:0] s_axi_arsize,
    input wire [                1:0] s_axi_arburst,
    input wire [`BLL_AXI_USER_W-1:0] s_axi_aruser,
    input wire                       s_axi_arvalid,
    input wire                       s_axi_arready,
    input wire [  `BLL_AXI_ID_W-1:0] s_axi_rid,
    input wire [         DATA_W-1:0] s_axi_rdata,
    input wire [                1:0] s_axi_rresp,
    input wire                       s_axi_rlast,
    input wire                       s_axi_rvalid,
    input wire                       s_axi_rready,

    input wire                       ig_req_valid,
    input wire                       ig_req_ready,
    input wire                       ig_req_write,
    input wire [    `BLL_LINE_W-1:0] ig_req_line,
    input wire [       PARTID_W-1:0] ig_req_partid,
    input wire [  `BLL_IDSLOT_W-1:0] ig_req_slot,
    input wire [     `BLL_SEQ_W-1:0] ig_req_seq,
    input wire [  `BLL_HANDLE_W-1:0] ig_req_handle,
    input wire [`BLL_LINE_BYTES-1:0] ig_req_mask,
    input wire [ `BLL_LINE_BITS-1:0] ig_req_wdata,
    input wire                       ig_req_stash,
    input wire                       tp_rsp_valid,
    input wire                       tp_rsp_write,
    input wire [  `BLL_HANDLE_W-1:0] tp_rsp_handle,
    input wire [     `BLL_RSP_W-1:0] tp_rsp_code,
    input wire                       dt_rd_valid,
    input wire [  `BLL_HANDLE_W-1:0] dt_rd_handle,
    input wire                       dt_wdone_valid,
    input wire [  `BLL_HANDLE_W-1:0] dt_wdone_handle,
    input wire                       fq_rd_valid,
    input wire                       fq_rd_ready,
    input wire [  `BLL_HANDLE_W-1:0] fq_rd_handle,
    input wire [         BEAT_W-1:0] fq_rd_beat,
    input wire [         DATA_W-1:0] fq_rd_data,
    input wire                       fq_rd_err,

    // entry bookkeeping inside the unit
    input wire                       rd_alloc_valid,
    input wire [ `BLL_ROB_IDX_W-1:0] rd_alloc_index,
    input wire [  `BLL_IDSLOT_W-1:0] rd_alloc_slot,
    input wire                       rd_release_valid,
    input wire [ `BLL_ROB_IDX_W-1:0] rd_release_index,
    input wire [ `BLL_ROB_IDX_W-1:0] rd_r_entry,
    input wire [   `BLL_NUM_ROB-1:0] rd_valid,
    input wire [          BEATS-1:0] rd_needed       [0:`BLL_NUM_ROB-1],
    input wire                       wr_alloc_valid,
    input wire [`BLL_WBUF_IDX_W-1:0] wr_alloc_index,
    input wire [  `BLL_IDSLOT_W-1:0] wr_alloc_slot,
    input wire                       wr_ready_valid,
    input wire [`BLL_WBUF_IDX_W-1:0] wr_ready_index,
    input wire                       wr_ready_issue,
    input wire                       wr_release_valid,
    input wire [`BLL_WBUF_IDX_W-1:0] wr_release_index,
    input wire [`BLL_WBUF_IDX_W-1:0] wr_b_entry,
    input wire [  `BLL_NUM_WBUF-1:0] wr_valid
);

  // The simulator can see a clock edge at time zero, before the testbench
  // drives reset and with every input random. Nothing is checked there.
  wire armed = rst_n && ($time != 0);

  localparam integer NumRob = `BLL_NUM_ROB;
  localparam integer NumWbuf = `BLL_NUM_WBUF;
  localparam integer NumSlots = `BLL_NUM_IDSLOT;
  localparam integer WbufW = `BLL_WBUF_IDX_W;

  // Upstream handshakes
  a_aw_held :
  assert property (@(posedge clk) disable iff (!armed) s_axi_awvalid && !s_axi_awready |=>
      s_axi_awvalid && $stable(
      {s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst, s_axi_awuser}
  ));

  a_w_held :
  assert property (@(posedge clk) disable iff (!armed) s_axi_wvalid && !s_axi_wready |=>
      s_axi_wvalid && $stable(
      {s_axi_wdata, s_axi_wstrb, s_axi_wlast}
  ));

  a_ar_held :
  assert property (@(posedge clk) disable iff (!armed) s_axi_arvalid && !s_axi_arready |=>
      s_axi_arvalid && $stable(
      {s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst, s_axi_aruser}
  ));

  a_r_held :
  assert property (@(posedge clk) disable iff (!armed) s_axi_rvalid && !s_axi_rready |=>
      s_axi_rvalid && $stable(
      {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}
  ));

  a_b_held :
  assert property (@(posedge clk) disable iff (!armed) s_axi_bvalid && !s_axi_bready |=>
      s_axi_bvalid && $stable(
      {s_axi_bid, s_axi_bresp}
  ));

  a_rresp_legal :
  assert property (@(posedge clk) disable iff (!armed) s_axi_rvalid |-> !s_axi_rresp[0]);

  a_bresp_legal :
  assert property (@(posedge clk) disable iff (!armed) s_axi_bvalid |-> !s_axi_bresp[0]);

  // No transfer is taken in reset or before the init walk ends. The first
  // reset edge only clears the flops, so the checks start one edge later.
  a_no_ready_in_reset :
  assert property (@(posedge clk) ($time != 0) && !rst_n ##1 !rst_n |->
      !s_axi_arready && !s_axi_awready && !s_axi_wready);

  a_no_valid_in_reset :
  assert property (@(posedge clk) ($time != 0) && !rst_n ##1 !rst_n |->
      !s_axi_rvalid && !s_axi_bvalid && !ig_req_valid);

  a_no_ready_before_init :
  assert property (@(posedge clk) disable iff (!armed) !init_done |->
      !s_axi_arready && !s_axi_awready && !s_axi_wready);

  // Tagpipe and fill-queue handshakes
  a_req_held :
  assert property (@(posedge clk) disable iff (!armed) ig_req_valid && !ig_req_ready |=>
      ig_req_valid && $stable(
      {
        ig_req_write,
        ig_req_line,
        ig_req_partid,
        ig_req_slot,
        ig_req_seq,
        ig_req_handle,
        ig_req_mask,
        ig_req_stash
      }
  ));

  a_req_wdata_held :
  assert property (@(posedge clk) disable iff (!armed) ig_req_valid && !ig_req_ready && ig_req_write
      |=> $stable(
      ig_req_wdata
  ));

  a_req_read_mask :
  assert property (@(posedge clk) disable iff (!armed) ig_req_valid && !ig_req_write |->
      ig_req_mask == {`BLL_LINE_BYTES{1'b0}} && !ig_req_stash);

  a_req_entry_live :
  assert property (@(posedge clk) disable iff (!armed) ig_req_valid |->
      (ig_req_write ? wr_valid[ig_req_handle[WbufW-1:0]] : rd_valid[ig_req_handle]));

  a_req_partid_range :
  assert property (@(posedge clk) disable iff (!armed) ig_req_valid |->
      32'(ig_req_partid) < NUM_PARTIDS);

  a_fill_held :
  assert property (@(posedge clk) disable iff (!armed) fq_rd_valid && !fq_rd_ready |=>
      fq_rd_valid && $stable(
      {fq_rd_handle, fq_rd_beat, fq_rd_data, fq_rd_err}
  ));

  a_rsp_entry_live :
  assert property (@(posedge clk) disable iff (!armed) tp_rsp_valid |->
      (tp_rsp_write ? wr_valid[tp_rsp_handle[WbufW-1:0]] : rd_valid[tp_rsp_handle]));

  a_wdone_handle_range :
  assert property (@(posedge clk) disable iff (!armed) dt_wdone_valid |->
      32'(dt_wdone_handle) < NumWbuf);

  a_rsp_handle_range :
  assert property (@(posedge clk) disable iff (!armed) tp_rsp_valid && tp_rsp_write |->
      32'(tp_rsp_handle) < NumWbuf);

  a_hit_data_entry_live :
  assert property (@(posedge clk) disable iff (!armed) dt_rd_valid |-> rd_valid[dt_rd_handle]);

  // Entries
  reg [7:0] rd_count_reg;
  reg [5:0] wr_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_count_reg <= 8'd0;
      wr_count_reg <= 6'd0;
    end else begin
      rd_count_reg <= rd_count_reg + {7'd0, rd_alloc_valid} - {7'd0, rd_release_valid};
      wr_count_reg <= wr_count_reg + {5'd0, wr_alloc_valid} - {5'd0, wr_release_valid};
    end
  end

  a_rob_bound :
  assert property (@(posedge clk) disable iff (!armed) 32'(rd_count_reg) <= NumRob);

  a_wbuf_bound :
  assert property (@(posedge clk) disable iff (!armed) 32'(wr_count_reg) <= NumWbuf);

  a_rob_count :
  assert property (@(posedge clk) disable iff (!armed) 32'(rd_count_reg) <= $countones(rd_valid));

  a_wbuf_count :
  assert property (@(posedge clk) disable iff (!armed) 32'(wr_count_reg) == $countones(wr_valid));

  a_rob_alloc_free :
  assert property (@(posedge clk) disable iff (!armed) rd_alloc_valid |-> !rd_valid[rd_alloc_index]);

  a_wbuf_alloc_free :
  assert property (@(posedge clk) disable iff (!armed) wr_alloc_valid |-> !wr_valid[wr_alloc_index]);

  a_rob_release_live :
  assert property (@(posedge clk) disable iff (!armed) rd_release_valid |-> rd_valid[rd_release_index]);

  a_wbuf_release_live :
  assert property (@(posedge clk) disable iff (!armed) wr_release_valid |-> wr_valid[wr_release_index]);

  // Order per ID. Every entry takes a ticket of its slot at allocation, and
  // entries must leave their slot in ticket order.
  reg [7:0] rd_ticket_reg[0:NumRob-1];
  reg [4:0] rd_slot_reg[0:NumRob-1];
  reg [7:0] rd_issued_reg[0:NumSlots-1];
  reg [7:0] rd_retired_reg[0:NumSlots-1];
  reg [7:0] wr_ticket_reg[0:NumWbuf-1];
  reg [4:0] wr_slot_reg[0:NumWbuf-1];
  reg [7:0] wr_issued_reg[0:NumSlots-1];
  reg [7:0] wr_retired_reg[0:NumSlots-1];
  integer slot;

  always @(posedge clk) begin
    for (slot = 0; slot < NumSlots; slot = slot + 1) begin
      if (!rst_n) begin
        rd_issued_reg[slot]  <= 8'd0;
        rd_retired_reg[slot] <= 8'd0;
        wr_issued_reg[slot]  <= 8'd0;
        wr_retired_reg[slot] <= 8'd0;
      end else begin
        if (rd_alloc_valid && rd_alloc_slot == slot[4:0]) begin
          rd_issued_reg[slot] <= rd_issued_reg[slot] + 8'd1;
        end
        if (rd_release_valid && rd_slot_reg[rd_release_index] == slot[4:0]) begin
          rd_retired_reg[slot] <= rd_retired_reg[slot] + 8'd1;
        end
        if (wr_alloc_valid && wr_alloc_slot == slot[4:0]) begin
          wr_issued_reg[slot] <= wr_issued_reg[slot] + 8'd1;
        end
        if (wr_release_valid && wr_slot_reg[wr_release_index] == slot[4:0]) begin
          wr_retired_reg[slot] <= wr_retired_reg[slot] + 8'd1;
        end
      end
    end
    if (rst_n && rd_alloc_valid) begin
      rd_ticket_reg[rd_alloc_index] <= rd_issued_reg[rd_alloc_slot];
      rd_slot_reg[rd_alloc_index]   <= rd_alloc_slot;
    end
    if (rst_n && wr_alloc_valid) begin
      wr_ticket_reg[wr_alloc_index] <= wr_issued_reg[wr_alloc_slot];
      wr_slot_reg[wr_alloc_index]   <= wr_alloc_slot;
    end
  end

  wire rd_in_order = rd_ticket_reg[rd_release_index] ==
      rd_retired_reg[rd_slot_reg[rd_release_index]];
  wire wr_in_order = wr_ticket_reg[wr_release_index] ==
      wr_retired_reg[wr_slot_reg[wr_release_index]];

  a_r_order_per_id :
  assert property (@(posedge clk) disable iff (!armed) rd_release_valid |-> rd_in_order);

  a_b_order_per_id :
  assert property (@(posedge clk) disable iff (!armed) wr_release_valid |-> wr_in_order);

  // R bursts are not interleaved and keep one ID and one response
  reg r_open_reg;
  reg [`BLL_ROB_IDX_W-1:0] r_entry_reg;
  reg [`BLL_AXI_ID_W-1:0] r_id_reg;
  reg [1:0] r_resp_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      r_open_reg <= 1'b0;
    end else if (s_axi_rvalid && s_axi_rready) begin
      r_open_reg  <= !s_axi_rlast;
      r_entry_reg <= rd_r_entry;
      r_id_reg    <= s_axi_rid;
      r_resp_reg  <= s_axi_rresp;
    end
  end

  a_r_no_interleave :
  assert property (@(posedge clk) disable iff (!armed) s_axi_rvalid && r_open_reg |->
      rd_r_entry == r_entry_reg && s_axi_rid == r_id_reg && s_axi_rresp == r_resp_reg);

  a_r_entry_live :
  assert property (@(posedge clk) disable iff (!armed) s_axi_rvalid |-> rd_valid[rd_r_entry]);

  // The fill queue sends only rows that the burst reads
  a_fill_row_needed :
  assert property (@(posedge clk) disable iff (!armed) fq_rd_valid && fq_rd_ready |->
      rd_needed[fq_rd_handle[`BLL_ROB_IDX_W-1:0]][fq_rd_beat]);

  // B only after ACCEPT, dt_wdone or a local answer
  reg [NumWbuf-1:0] answered_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      answered_reg <= {NumWbuf{1'b0}};
    end else begin
      if (tp_rsp_valid && tp_rsp_write && tp_rsp_code == `BLL_RSP_ACCEPT) begin
        answered_reg[tp_rsp_handle[WbufW-1:0]] <= 1'b1;
      end
      if (dt_wdone_valid) begin
        answered_reg[dt_wdone_handle[WbufW-1:0]] <= 1'b1;
      end
      if (wr_ready_valid && !wr_ready_issue) begin
        answered_reg[wr_ready_index] <= 1'b1;
      end
      if (wr_alloc_valid) begin
        answered_reg[wr_alloc_index] <= 1'b0;
      end
    end
  end

  a_b_after_answer :
  assert property (@(posedge clk) disable iff (!armed) s_axi_bvalid |-> answered_reg[wr_b_entry]);

  a_b_entry_live :
  assert property (@(posedge clk) disable iff (!armed) s_axi_bvalid |-> wr_valid[wr_b_entry]);

endmodule

bind bll_ingress bll_ingress_sva #(
    .DATA_W     (DATA_W),
    .PARTID_W   (PARTID_W),
    .NUM_PARTIDS(NUM_PARTIDS),
    .BEATS      (BEATS),
    .BEAT_W     (BEAT_W)
) u_bll_ingress_sva (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .s_axi_awid(s_axi_awid),
    .s_axi_awaddr(s_axi_awaddr),
    .s_axi_awlen(s_axi_awlen),
    .s_axi_awsize(s_axi_awsize),
    .s_axi_awburst(s_axi_awburst),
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
    .s_axi_aruser(s_axi_aruser),
    .s_axi_arvalid(s_axi_arvalid),
    .s_axi_arready(s_axi_arready),
    .s_axi_rid(s_axi_rid),
    .s_axi_rdata(s_axi_rdata),
    .s_axi_rresp(s_axi_rresp),
    .s_axi_rlast(s_axi_rlast),
    .s_axi_rvalid(s_axi_rvalid),
    .s_axi_rready(s_axi_rready),
    .ig_req_valid(ig_req_valid),
    .ig_req_ready(ig_req_ready),
    .ig_req_write(ig_req_write),
    .ig_req_line(ig_req_line),
    .ig_req_partid(ig_req_partid),
    .ig_req_slot(ig_req_slot),
    .ig_req_seq(ig_req_seq),
    .ig_req_handle(ig_req_handle),
    .ig_req_mask(ig_req_mask),
    .ig_req_wdata(ig_req_wdata),
    .ig_req_stash(ig_req_stash),
    .tp_rsp_valid(tp_rsp_valid),
    .tp_rsp_write(tp_rsp_write),
    .tp_rsp_handle(tp_rsp_handle),
    .tp_rsp_code(tp_rsp_code),
    .dt_rd_valid(dt_rd_valid),
    .dt_rd_handle(dt_rd_handle),
    .dt_wdone_valid(dt_wdone_valid),
    .dt_wdone_handle(dt_wdone_handle),
    .fq_rd_valid(fq_rd_valid),
    .fq_rd_ready(fq_rd_ready),
    .fq_rd_handle(fq_rd_handle),
    .fq_rd_beat(fq_rd_beat),
    .fq_rd_data(fq_rd_data),
    .fq_rd_err(fq_rd_err),
    .rd_alloc_valid(rd_alloc_valid),
    .rd_alloc_index(rd_alloc_index),
    .rd_alloc_slot(rd_alloc_slot),
    .rd_release_valid(rd_release_valid),
    .rd_release_index(rd_release_index),
    .rd_r_entry(u_read.release_entry),
    .rd_valid(u_read.valid_reg),
    .rd_needed(u_read.needed_reg),
    .wr_alloc_valid(wr_alloc_valid),
    .wr_alloc_index(wr_alloc_index),
    .wr_alloc_slot(wr_alloc_slot),
    .wr_ready_valid(wr_ready_valid),
    .wr_ready_index(wr_ready_index),
    .wr_ready_issue(wr_ready_issue),
    .wr_release_valid(wr_release_valid),
    .wr_release_index(wr_release_index),
    .wr_b_entry(u_write.b_entry_reg),
    .wr_valid(u_write.valid_reg)
);
