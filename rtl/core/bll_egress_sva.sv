`include "bll_defs.vh"

// AXI and queue checks for bll_egress
module bll_egress_sva #(
    parameter integer DATA_W      = 256,
    parameter integer PARTID_W    = 5,
    parameter integer NUM_PARTIDS = 1 << PARTID_W,
    parameter integer BEATS       = `BLL_LINE_BITS / DATA_W,
    parameter integer BEAT_W      = (BEATS > 2) ? 2 : 1,
    parameter integer WORDS_BEAT  = DATA_W / 64
)
// The checker takes every port of the unit, and some are not checked
/* verilator lint_off UNUSEDSIGNAL */
(
    input wire                       clk,
    input wire                       rst_n,
    input wire [  `BLL_MEM_ID_W-1:0] m_axi_awid,
    input wire [    `BLL_ADDR_W-1:0] m_axi_awaddr,
    input wire [                7:0] m_axi_awlen,
    input wire [                2:0] m_axi_awsize,
    input wire [                1:0] m_axi_awburst,
    input wire                       m_axi_awlock,
    input wire [                3:0] m_axi_awcache,
    input wire [                2:0] m_axi_awprot,
    input wire [                3:0] m_axi_awqos,
    input wire [`BLL_AXI_USER_W-1:0] m_axi_awuser,
    input wire                       m_axi_awvalid,
    input wire                       m_axi_awready,
    input wire [         DATA_W-1:0] m_axi_wdata,
    input wire [       DATA_W/8-1:0] m_axi_wstrb,
    input wire [     WORDS_BEAT-1:0] m_axi_wuser,
    input wire                       m_axi_wlast,
    input wire                       m_axi_wvalid,
    input wire                       m_axi_wready,
    input wire [  `BLL_MEM_ID_W-1:0] m_axi_bid,
    input wire [                1:0] m_axi_bresp,
    input wire                       m_axi_bvalid,
    input wire                       m_axi_bready,
    input wire [  `BLL_MEM_ID_W-1:0] m_axi_arid,
    input wire [    `BLL_ADDR_W-1:0] m_axi_araddr,
    input wire [                7:0] m_axi_arlen,
    input wire [                2:0] m_axi_arsize,
    input wire [                1:0] m_axi_arburst,
    input wire                       m_axi_arlock,
    input wire [                3:0] m_axi_arcache,
    input wire [                2:0] m_axi_arprot,
    input wire [                3:0] m_axi_arqos,
    input wire [`BLL_AXI_USER_W-1:0] m_axi_aruser,
    input wire                       m_axi_arvalid,
    input wire                       m_axi_arready,
    input wire [  `BLL_MEM_ID_W-1:0] m_axi_rid,
    input wire [         DATA_W-1:0] m_axi_rdata,
    input wire [                1:0] m_axi_rresp,
    input wire [     WORDS_BEAT-1:0] m_axi_ruser,
    input wire                       m_axi_rlast,
    input wire                       m_axi_rvalid,
    input wire                       m_axi_rready,
    input wire [    NUM_PARTIDS-1:0] mr_pending,
    input wire                       mr_take,
    input wire [       PARTID_W-1:0] mr_take_partid,
    input wire [`BLL_MSHR_IDX_W-1:0] mr_mshr,
    input wire [    `BLL_LINE_W-1:0] mr_line,
    input wire                       port_r_stage,
    input wire [    NUM_PARTIDS-1:0] mr_stage_ok,
    input wire                       mr_stage,
    input wire [       PARTID_W-1:0] mr_stage_partid,
    input wire                       stage_valid_reg,
    input wire                       stage_fire,
    input wire [  `BLL_MEM_ID_W-1:0] stage_id_reg,
    input wire [    `BLL_LINE_W-1:0] stage_line_reg,
    input wire [       PARTID_W-1:0] stage_partid_reg,
    input wire [    NUM_PARTIDS-1:0] read_tokens_two,
    input wire [    NUM_PARTIDS-1:0] mw_pending,
    input wire [    NUM_PARTIDS-1:0] mw_urgent,
    input wire                       mw_take,
    input wire [       PARTID_W-1:0] mw_take_partid,
    input wire [`BLL_WREC_IDX_W-1:0] mw_wrec,
    input wire [ `BLL_WBB_IDX_W-1:0] mw_wbb,
    input wire [    `BLL_LINE_W-1:0] mw_line,
    input wire [`BLL_LINE_BYTES-1:0] mw_mask,
    input wire                       mw_id_free,
    input wire                       wbb_rd_valid,
    input wire [ `BLL_WBB_IDX_W-1:0] wbb_rd_idx,
    input wire [         BEAT_W-1:0] wbb_rd_beat,
    input wire [         DATA_W-1:0] wbb_rd_data,
    input wire [     WORDS_BEAT-1:0] wbb_rd_poison,
    input wire                       wbb_release_valid,
    input wire [ `BLL_WBB_IDX_W-1:0] wbb_release_idx,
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
    input wire                       ev_writeback_valid,
    input wire [       PARTID_W-1:0] ev_writeback_partid,
    input wire                       ev_unregulated_valid,
    input wire [       PARTID_W-1:0] ev_unregulated_partid,
    input wire [ NUM_PARTIDS*32-1:0] act_fill_bw,
    input wire [ NUM_PARTIDS*32-1:0] act_wb_bw,
    input wire [    NUM_PARTIDS-1:0] read_tokens,
    input wire [    NUM_PARTIDS-1:0] write_tokens,
    input wire [    NUM_PARTIDS-1:0] read_charge,
    input wire [    NUM_PARTIDS-1:0] write_charge,
    input wire                       write_take,
    input wire [       PARTID_W-1:0] write_grant_index,
    input wire                       any_urgent,
    input wire                       take_urgent_reg,
    input wire                       record_valid_reg,
    input wire                       aw_urgent,
    input wire                       aw_ready,
    input wire                       job_ready,
    input wire                       beat_ready,
    input wire                       fetch_valid_reg
);
  /* verilator lint_on UNUSEDSIGNAL */

  // Checks start after time zero. The simulator's random start state can
  // show a clock edge there with rst_n high, before any reset was applied.
  wire checking = rst_n && ($time != 0);

  localparam integer LAST_BEAT_VALUE = BEATS - 1;
  localparam [BEAT_W-1:0] LAST_BEAT = LAST_BEAT_VALUE[BEAT_W-1:0];
  localparam integer COUNT_W = 8;

  wire ar_handshake = m_axi_arvalid && m_axi_arready;
  wire aw_handshake = m_axi_awvalid && m_axi_awready;
  wire w_handshake = m_axi_wvalid && m_axi_wready;

  // A write on AW since an earlier cycle keeps its place, and otherwise a
  // write with AWVALID is placed in this cycle
  logic aw_continues_reg;
  wire aw_placed = m_axi_awvalid && !aw_continues_reg;

  // Payloads held until taken
  a_ar_held :
  assert property (@(posedge clk) disable iff (!checking)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arlock,
       m_axi_arcache, m_axi_arprot, m_axi_arqos, m_axi_aruser}
  ));

  a_aw_held :
  assert property (@(posedge clk) disable iff (!checking)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awlock,
       m_axi_awcache, m_axi_awprot, m_axi_awqos, m_axi_awuser}
  ));

  a_w_held :
  assert property (@(posedge clk) disable iff (!checking)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wuser, m_axi_wlast}
  ));

  a_responses_taken :
  assert property (@(posedge clk) disable iff (!checking) m_axi_rready && m_axi_bready);

  // Takes only of PARTIDs with work, urgent writes first
  a_read_take_pending :
  assert property (@(posedge clk) disable iff (!checking) mr_take |-> mr_pending[mr_take_partid]);

  a_write_take_pending :
  assert property (@(posedge clk) disable iff (!checking) mw_take |-> mw_pending[mw_take_partid]);

  // Write grants a cycle ahead of the take, never twice in a row for a PARTID
  a_grant_pending :
  assert property (@(posedge clk) disable iff (!checking)
      write_take |-> mw_pending[write_grant_index] &&
      !(mw_take && (mw_take_partid == write_grant_index)));

  a_take_from_grant :
  assert property (@(posedge clk) disable iff (!checking)
      write_take |=> mw_take && (mw_take_partid == $past(
      write_grant_index
  )));

  a_take_only_granted :
  assert property (@(posedge clk) disable iff (!checking) mw_take |-> $past(rst_n && write_take));

  a_urgent_set :
  assert property (@(posedge clk) disable iff (!checking)
      any_urgent == ((mw_pending & mw_urgent) != '0));

  a_urgent_first :
  assert property (@(posedge clk) disable iff (!checking)
      write_take && any_urgent |-> mw_urgent[write_grant_index]);

  // Regulated grants need a token, and only they are charged

  a_read_take_token :
  assert property (@(posedge clk) disable iff (!checking) mr_take |-> read_tokens[mr_take_partid]);

  a_write_take_token :
  assert property (@(posedge clk) disable iff (!checking)
      write_take && !any_urgent |-> write_tokens[write_grant_index]);

  a_read_charge :
  assert property (@(posedge clk) disable iff (!checking)
      read_charge == (mr_take ? NUM_PARTIDS'(1) << mr_take_partid : '0));

  a_write_charge :
  assert property (@(posedge clk) disable iff (!checking)
      write_charge == (write_take && !any_urgent ? NUM_PARTIDS'(1) << write_grant_index : '0));

  // Unlimited PARTIDs are never held for tokens
  genvar part;
  generate
    for (part = 0; part < NUM_PARTIDS; part = part + 1) begin : g_unlimited
      a_read_unlimited :
      assert property (@(posedge clk) disable iff (!checking)
          act_fill_bw[part*32+31] |-> read_tokens[part]);

      a_write_unlimited :
      assert property (@(posedge clk) disable iff (!checking)
          act_wb_bw[part*32+31] |-> write_tokens[part]);
    end
  endgenerate

  // Every urgent write counts once as unregulated, at its writeback event
  a_urgent_remembered :
  assert property (@(posedge clk) disable iff (!checking) write_take |=> take_urgent_reg == $past(
      any_urgent
  ));

  a_unregulated_event :
  assert property (@(posedge clk) disable iff (!checking)
      aw_handshake |=> ev_unregulated_valid == $past(
      aw_urgent
  ));

  a_unregulated_partid :
  assert property (@(posedge clk) disable iff (!checking)
      ev_unregulated_valid |-> ev_writeback_valid && ev_unregulated_partid == ev_writeback_partid);

  // One AR per take, carrying the taken request
  a_ar_from_take :
  assert property (@(posedge clk) disable iff (!checking)
      mr_take |=> m_axi_arvalid && m_axi_arid == $past(
      mr_mshr
  ) && m_axi_araddr == {$past(
      mr_line
  ), 6'b0} && m_axi_aruser == `BLL_AXI_USER_W'($past(
      mr_take_partid
  )));

  // The record follows the take by a cycle. A take shown in a reset cycle
  // comes from the state before the reset and leaves no record.
  a_record_from_take :
  assert property (@(posedge clk) disable iff (!checking) record_valid_reg == $past(
      rst_n && mw_take
  ));

  logic [COUNT_W-1:0] ar_owed_reg;
  logic [COUNT_W-1:0] aw_owed_reg;
  logic [COUNT_W-1:0] w_placed_reg;
  logic [COUNT_W-1:0] release_owed_reg;
  logic [ BEAT_W-1:0] w_beat_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_owed_reg <= '0;
      aw_owed_reg <= '0;
      w_placed_reg <= '0;
      release_owed_reg <= '0;
      w_beat_reg <= '0;
    end else begin
      ar_owed_reg <= ar_owed_reg + COUNT_W'(mr_take || stage_fire) - COUNT_W'(ar_handshake);
      aw_owed_reg <= aw_owed_reg + COUNT_W'(mw_take) - COUNT_W'(aw_handshake);
      w_placed_reg <= w_placed_reg + COUNT_W'(aw_placed) - COUNT_W'(w_handshake && m_axi_wlast);
      release_owed_reg <= release_owed_reg + COUNT_W'(w_handshake && m_axi_wlast) -
          COUNT_W'(wbb_release_valid);
      if (w_handshake) w_beat_reg <= m_axi_wlast ? '0 : w_beat_reg + 1'b1;
    end
  end

  // Staged reads. A stage needs two tokens and a free staging register, and
  // it never meets a take in the AR register.
  a_stage_ok :
  assert property (@(posedge clk) disable iff (!checking)
      mr_stage |-> mr_stage_ok[mr_stage_partid] && read_tokens_two[mr_stage_partid] && !stage_valid_reg);

  a_stage_apart :
  assert property (@(posedge clk) disable iff (!checking) !(mr_take && stage_fire));

  a_stage_on_beat :
  assert property (@(posedge clk) disable iff (!checking) mr_stage |-> port_r_stage);

  a_ar_from_stage :
  assert property (@(posedge clk) disable iff (!checking)
      stage_fire |=> m_axi_arvalid && m_axi_arid == $past(
      stage_id_reg
  ) && m_axi_araddr == {$past(
      stage_line_reg
  ), 6'b0} && m_axi_aruser == `BLL_AXI_USER_W'($past(
      stage_partid_reg
  )));

  // A read ID is outstanding from its AR handshake to its last R handshake,
  // and is never sent again before
  logic [(1 << `BLL_MEM_ID_W)-1:0] read_out_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_out_reg <= '0;
    end else begin
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) read_out_reg[m_axi_rid] <= 1'b0;
      if (ar_handshake) read_out_reg[m_axi_arid] <= 1'b1;
    end
  end

  a_arid_not_outstanding :
  assert property (@(posedge clk) disable iff (!checking) ar_handshake |-> !read_out_reg[m_axi_arid]);

  a_r_outstanding :
  assert property (@(posedge clk) disable iff (!checking)
      m_axi_rvalid |-> read_out_reg[m_axi_rid]);

  a_ar_one_per_take :
  assert property (@(posedge clk) disable iff (!checking)
      ar_owed_reg <= 1 && m_axi_arvalid == (ar_owed_reg == 1));

  // Write IDs as memory sees them. An ID is outstanding from its AW
  // handshake to its B handshake. A write on AW since an earlier cycle keeps
  // its ID, and a placed one takes the lowest ID that is not outstanding.
  localparam integer NUM_IDS = 1 << `BLL_MEM_ID_W;
  localparam integer RING = 16;

  logic [NUM_IDS-1:0] id_out_reg;
  logic [`BLL_WREC_IDX_W-1:0] id_record_reg[0:NUM_IDS-1];
  logic [`BLL_WREC_IDX_W-1:0] ring_reg[0:RING-1];
  logic [3:0] ring_write_reg;
  logic [3:0] ring_read_reg;
  logic [4:0] ring_count_reg;
  logic [`BLL_MEM_ID_W:0] id_lowest;

  localparam integer NUM_RECORDS = 1 << `BLL_WREC_IDX_W;

  logic [NUM_RECORDS-1:0] record_out_reg;

  wire b_handshake = m_axi_bvalid && m_axi_bready;
  wire [NUM_IDS-1:0] id_held = aw_continues_reg ? NUM_IDS'(1) << m_axi_awid : '0;
  wire id_open = aw_continues_reg || !(&id_out_reg);
  wire [`BLL_WREC_IDX_W-1:0] aw_record = (ring_count_reg == 0) ? mw_wrec : ring_reg[ring_read_reg];
  wire [`BLL_WREC_IDX_W-1:0] b_record = id_record_reg[m_axi_bid];

  always_comb begin
    id_lowest = '0;
    for (int index = NUM_IDS - 1; index >= 0; index--) begin
      if (!id_out_reg[index]) id_lowest = {1'b1, index[`BLL_MEM_ID_W-1:0]};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      id_out_reg <= '0;
      record_out_reg <= '0;
      aw_continues_reg <= 1'b0;
      ring_write_reg <= '0;
      ring_read_reg <= '0;
      ring_count_reg <= '0;
    end else begin
      aw_continues_reg <= m_axi_awvalid && !m_axi_awready;
      if (b_handshake) begin
        id_out_reg[m_axi_bid] <= 1'b0;
        record_out_reg[b_record] <= 1'b0;
      end
      if (aw_handshake) begin
        id_out_reg[m_axi_awid] <= 1'b1;
        id_record_reg[m_axi_awid] <= aw_record;
        record_out_reg[aw_record] <= 1'b1;
      end
      if (record_valid_reg) begin
        ring_reg[ring_write_reg] <= mw_wrec;
        ring_write_reg <= ring_write_reg + 1'b1;
      end
      if (aw_handshake) ring_read_reg <= ring_read_reg + 1'b1;
      ring_count_reg <= ring_count_reg + 5'(record_valid_reg) - 5'(aw_handshake);
    end
  end

  // A record with nothing queued ahead of it goes straight to AW when a
  // write ID is free
  a_aw_from_record :
  assert property (@(posedge clk) disable iff (!checking) record_valid_reg && $past(
      rst_n
  ) && aw_owed_reg == 1 && id_open |-> m_axi_awvalid &&
      m_axi_awaddr == {mw_line, 6'b0} && m_axi_awuser == `BLL_AXI_USER_W'($past(
      mw_take_partid
  )));

  a_aw_one_per_take :
  assert property (@(posedge clk) disable iff (!checking)
      m_axi_awvalid == (aw_owed_reg != '0 && id_open));

  a_awid_lowest_free :
  assert property (@(posedge clk) disable iff (!checking)
      m_axi_awvalid && !aw_continues_reg |-> id_lowest[`BLL_MEM_ID_W] &&
      m_axi_awid == id_lowest[`BLL_MEM_ID_W-1:0]);

  a_awid_not_outstanding :
  assert property (@(posedge clk) disable iff (!checking) aw_handshake |-> !id_out_reg[m_axi_awid]);

  a_b_outstanding :
  assert property (@(posedge clk) disable iff (!checking) b_handshake |-> id_out_reg[m_axi_bid]);

  // A record goes out on one ID at a time and is answered once, by the B of
  // that ID
  a_record_sent_once :
  assert property (@(posedge clk) disable iff (!checking) aw_handshake |-> !record_out_reg[aw_record]);

  a_record_answered_once :
  assert property (@(posedge clk) disable iff (!checking) b_handshake |-> record_out_reg[b_record]);

  a_id_free_flag :
  assert property (@(posedge clk) disable iff (!checking)
      mw_id_free == ((~id_out_reg & ~id_held) != '0));

  a_record_ring :
  assert property (@(posedge clk) disable iff (!checking)
      ring_count_reg <= 5'(RING) && (!aw_handshake || ring_count_reg != 0 || record_valid_reg));

  // W beats only after their AW handshake, in order, WLAST on the last
  // W beats of a write only from the cycle its AWVALID rises
  a_w_after_awvalid :
  assert property (@(posedge clk) disable iff (!checking)
      m_axi_wvalid |-> w_placed_reg != '0 || aw_placed);

  a_wlast_position :
  assert property (@(posedge clk) disable iff (!checking)
      m_axi_wvalid |-> m_axi_wlast == (w_beat_reg == LAST_BEAT));

  a_release_after_last :
  assert property (@(posedge clk) disable iff (!checking)
      w_handshake && m_axi_wlast |=> wbb_release_valid);

  a_release_owed :
  assert property (@(posedge clk) disable iff (!checking)
      wbb_release_valid |-> release_owed_reg != '0);

  a_writeback_event :
  assert property (@(posedge clk) disable iff (!checking)
      aw_handshake |=> ev_writeback_valid &&
      `BLL_AXI_USER_W'(ev_writeback_partid) == $past(
      m_axi_awuser
  ));

  a_writeback_per_aw :
  assert property (@(posedge clk) disable iff (!checking) ev_writeback_valid |-> $past(
      rst_n && aw_handshake
  ));

  // Internal queues never overflow
  a_aw_room :
  assert property (@(posedge clk) disable iff (!checking) record_valid_reg |-> aw_ready);

  a_job_room :
  assert property (@(posedge clk) disable iff (!checking) record_valid_reg |-> job_ready);

  a_beat_room :
  assert property (@(posedge clk) disable iff (!checking) fetch_valid_reg |-> beat_ready);

  // Responses pass through a cycle later
  a_r_forwarded :
  assert property (@(posedge clk) disable iff (!checking)
      m_axi_rvalid && m_axi_rready |=> mem_r_valid && mem_r_mshr == $past(
      m_axi_rid
  ) && mem_r_last == $past(
      m_axi_rlast
  ) && mem_r_err == ($past(
      m_axi_rresp
  ) != 2'b00));

  a_r_last_beat :
  assert property (@(posedge clk) disable iff (!checking)
      mem_r_valid && mem_r_last |-> mem_r_beat == LAST_BEAT);

  // B goes to the record that its ID carried
  a_b_forwarded :
  assert property (@(posedge clk) disable iff (!checking)
      b_handshake |=> mem_b_valid && mem_b_wrec == $past(
      b_record
  ) && mem_b_err == ($past(
      m_axi_bresp
  ) != 2'b00));

endmodule

bind bll_egress bll_egress_sva #(
    .DATA_W(DATA_W),
    .PARTID_W(PARTID_W),
    .NUM_PARTIDS(NUM_PARTIDS),
    .BEATS(BEATS),
    .BEAT_W(BEAT_W),
    .WORDS_BEAT(WORDS_BEAT)
) u_bll_egress_sva (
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
    .mr_stage_ok(mr_stage_ok),
    .mr_stage(mr_stage),
    .mr_stage_partid(mr_stage_partid),
    .stage_valid_reg(stage_valid_reg),
    .stage_fire(stage_fire),
    .stage_id_reg(stage_id_reg),
    .stage_line_reg(stage_line_reg),
    .stage_partid_reg(stage_partid_reg),
    .read_tokens_two(read_tokens_two),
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
    .ev_writeback_valid(ev_writeback_valid),
    .ev_writeback_partid(ev_writeback_partid),
    .ev_unregulated_valid(ev_unregulated_valid),
    .ev_unregulated_partid(ev_unregulated_partid),
    .act_fill_bw(act_fill_bw),
    .act_wb_bw(act_wb_bw),
    .read_tokens(read_tokens),
    .write_tokens(write_tokens),
    .read_charge(read_charge),
    .write_charge(write_charge),
    .write_take(write_take),
    .write_grant_index(write_grant_index),
    .any_urgent(any_urgent),
    .take_urgent_reg(take_urgent_reg),
    .record_valid_reg(record_valid_reg),
    .aw_urgent(aw_urgent),
    .aw_ready(aw_ready),
    .job_ready(job_ready),
    .beat_ready(beat_ready),
    .fetch_valid_reg(fetch_valid_reg)
);
