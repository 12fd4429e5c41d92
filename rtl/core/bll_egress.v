`include "bll_defs.vh"

// Memory master of a slice. Line reads and line writes are picked round-robin
// over the PARTIDs that have work and a token, and writes that must not wait
// go first without tokens. A read goes out from a holding register, which a
// staged read loads in the cycle of the last R beat of its MSHR's line. A write
// grant is registered, and its record arrives two cycles later and goes to AW
// at once or waits in a small queue. Each write takes the lowest free write
// ID when it is placed on AW and gives it back with its B, which is mapped
// back to the record. Its rows are read from the writeback buffer into a small
// beat queue from the record on, so a write that waited for an ID has its
// first W beat ready when AWVALID rises. R and B are always taken.
module bll_egress #(
    parameter integer DATA_W      = 256,
    parameter integer PARTID_W    = 5,
    parameter integer NUM_PARTIDS = 1 << PARTID_W,
    parameter integer BEATS       = `BLL_LINE_BITS / DATA_W,
    parameter integer BEAT_W      = (BEATS > 2) ? 2 : 1,
    parameter integer WORDS_BEAT  = DATA_W / 64
) (
    input wire clk,
    input wire rst_n,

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

    // memory reads from the MSHR unit
    input  wire [    NUM_PARTIDS-1:0] mr_pending,
    output wire                       mr_take,
    output wire [       PARTID_W-1:0] mr_take_partid,
    input  wire [`BLL_MSHR_IDX_W-1:0] mr_mshr,
    input  wire [    `BLL_LINE_W-1:0] mr_line,

    // hand-over staged at the R beat before a line's last
    output wire                       port_r_stage,
    output wire [`BLL_MSHR_IDX_W-1:0] port_r_mshr,
    output wire [    NUM_PARTIDS-1:0] mr_stage_ok,
    input  wire                       mr_stage,
    input  wire [    `BLL_LINE_W-1:0] mr_stage_line,
    input  wire [       PARTID_W-1:0] mr_stage_partid,

    // memory writes from the MSHR unit
    input  wire [    NUM_PARTIDS-1:0] mw_pending,
    input  wire [    NUM_PARTIDS-1:0] mw_urgent,
    output wire                       mw_take,
    output wire [       PARTID_W-1:0] mw_take_partid,
    input  wire [`BLL_WREC_IDX_W-1:0] mw_wrec,
    input  wire [ `BLL_WBB_IDX_W-1:0] mw_wbb,
    input  wire [    `BLL_LINE_W-1:0] mw_line,
    input  wire [`BLL_LINE_BYTES-1:0] mw_mask,
    output wire                       mw_id_free,

    // W data from the writeback buffer
    output wire                      wbb_rd_valid,
    output wire [`BLL_WBB_IDX_W-1:0] wbb_rd_idx,
    output wire [        BEAT_W-1:0] wbb_rd_beat,
    input  wire [        DATA_W-1:0] wbb_rd_data,
    input  wire [    WORDS_BEAT-1:0] wbb_rd_poison,
    output wire                      wbb_release_valid,
    output wire [`BLL_WBB_IDX_W-1:0] wbb_release_idx,

    // memory responses to the MSHR unit
    output wire                       mem_r_valid,
    output wire [`BLL_MSHR_IDX_W-1:0] mem_r_mshr,
    output wire [         BEAT_W-1:0] mem_r_beat,
    output wire [         DATA_W-1:0] mem_r_data,
    output wire [     WORDS_BEAT-1:0] mem_r_poison,
    output wire                       mem_r_err,
    output wire                       mem_r_last,
    output wire                       mem_b_valid,
    output wire [`BLL_WREC_IDX_W-1:0] mem_b_wrec,
    output wire                       mem_b_err,

    // active FILL_BW and WB_BW of every PARTID
    input wire [NUM_PARTIDS*32-1:0] act_fill_bw,
    input wire [NUM_PARTIDS*32-1:0] act_wb_bw,

    // counter events
    output wire                ev_writeback_valid,
    output wire [PARTID_W-1:0] ev_writeback_partid,
    output wire                ev_unregulated_valid,
    output wire [PARTID_W-1:0] ev_unregulated_partid
);

  localparam integer STRB_W = DATA_W / 8;
  localparam integer ADDR_PAD_W = `BLL_ADDR_W - `BLL_LINE_W;
  localparam integer USER_PAD_W = `BLL_AXI_USER_W - PARTID_W;
  localparam integer LAST_BEAT_VALUE = BEATS - 1;
  localparam [BEAT_W-1:0] LAST_BEAT = LAST_BEAT_VALUE[BEAT_W-1:0];
  localparam integer STAGE_BEAT_VALUE = BEATS - 2;
  localparam [BEAT_W-1:0] STAGE_BEAT = STAGE_BEAT_VALUE[BEAT_W-1:0];
  localparam [7:0] BURST_LEN = LAST_BEAT_VALUE[7:0];
  localparam integer SIZE_VALUE = $clog2(STRB_W);
  localparam [2:0] BURST_SIZE = SIZE_VALUE[2:0];
  localparam [1:0] BURST_INCR = 2'b01;
  localparam [3:0] CACHE_ATTR = 4'b0011;
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam integer NUM_IDS = 1 << `BLL_MEM_ID_W;
  localparam integer ID_W = `BLL_MEM_ID_W;
  localparam [NUM_IDS-1:0] ONE_ID = {{(NUM_IDS - 1) {1'b0}}, 1'b1};

  // A write waits in the AW queue from its record to its AW handshake, and
  // as a job from its record until its last row is read. Grants stop while
  // either queue could be full once the writes already granted arrive.
  localparam integer AW_DEPTH = 4;
  localparam integer AW_COUNT_W = $clog2(AW_DEPTH + 1);
  localparam integer AW_W = `BLL_WREC_IDX_W + `BLL_LINE_W + PARTID_W + 1;
  localparam integer JOB_DEPTH = 6;
  localparam integer JOB_COUNT_W = $clog2(JOB_DEPTH + 1);
  localparam integer JOB_W = `BLL_WBB_IDX_W + `BLL_LINE_BYTES;

  // W beats between the writeback buffer and the W channel. Three entries
  // cover the read in flight, so rows stream at one a cycle.
  localparam integer BEAT_DEPTH = 3;
  localparam integer BEAT_COUNT_W = $clog2(BEAT_DEPTH + 1);
  localparam integer W_BEAT_W = DATA_W + STRB_W + WORDS_BEAT + 1 + `BLL_WBB_IDX_W;

  // Token buckets. A stage and a take of one PARTID can meet in a cycle, so
  // a read bucket takes two charges and a stage needs two tokens.
  wire [NUM_PARTIDS-1:0] read_tokens;
  wire [NUM_PARTIDS-1:0] read_tokens_two;
  wire [NUM_PARTIDS-1:0] write_tokens;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_PARTIDS-1:0] write_tokens_two;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NUM_PARTIDS-1:0] read_charge;
  wire [NUM_PARTIDS-1:0] stage_charge;
  wire [NUM_PARTIDS-1:0] write_charge;

  genvar part;
  generate
    for (part = 0; part < NUM_PARTIDS; part = part + 1) begin : g_bucket
      bll_egress_bucket u_read_bucket (
          .clk(clk),
          .rst_n(rst_n),
          .bw_config(act_fill_bw[part*32+:32]),
          .charge(read_charge[part] || stage_charge[part]),
          .charge_more(read_charge[part] && stage_charge[part]),
          .ready(read_tokens[part]),
          .ready_two(read_tokens_two[part])
      );

      bll_egress_bucket u_write_bucket (
          .clk(clk),
          .rst_n(rst_n),
          .bw_config(act_wb_bw[part*32+:32]),
          .charge(write_charge[part]),
          .charge_more(1'b0),
          .ready(write_tokens[part]),
          .ready_two(write_tokens_two[part])
      );
    end
  endgenerate

  // Read arbitration
  reg [BEAT_W-1:0] rid_beat_reg[0:NUM_IDS-1];
  reg ar_valid_reg;
  reg [`BLL_MEM_ID_W-1:0] ar_id_reg;
  reg [`BLL_LINE_W-1:0] ar_line_reg;
  reg [PARTID_W-1:0] ar_partid_reg;

  // Staged read. It is loaded when the MSHR unit stages a hand-over at the R
  // beat before a line's last, and goes to the AR register with that line's
  // last beat, or first thing once the AR register is free.
  reg stage_valid_reg;
  reg stage_due_reg;
  reg [`BLL_MEM_ID_W-1:0] stage_id_reg;
  reg [`BLL_LINE_W-1:0] stage_line_reg;
  reg [PARTID_W-1:0] stage_partid_reg;

  wire r_handshake = m_axi_rvalid && m_axi_rready;
  wire stage_last = r_handshake && m_axi_rlast && (m_axi_rid == stage_id_reg);
  wire stage_due = stage_valid_reg && (stage_due_reg || stage_last);
  wire ar_free = !ar_valid_reg || m_axi_arready;
  wire stage_fire = stage_due && ar_free;

  assign port_r_stage = r_handshake && !m_axi_rlast && (rid_beat_reg[m_axi_rid] == STAGE_BEAT);
  assign port_r_mshr = m_axi_rid;
  assign mr_stage_ok = read_tokens_two & {NUM_PARTIDS{!stage_valid_reg}};
  assign stage_charge = {{(NUM_PARTIDS - 1) {1'b0}}, mr_stage} << mr_stage_partid;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= 1'b0;
      stage_due_reg   <= 1'b0;
    end else begin
      if (mr_stage) begin
        stage_valid_reg <= 1'b1;
      end else if (stage_fire) begin
        stage_valid_reg <= 1'b0;
      end
      stage_due_reg <= stage_due && !ar_free;
    end
  end

  always @(posedge clk) begin
    if (mr_stage) begin
      stage_id_reg <= port_r_mshr;
      stage_line_reg <= mr_stage_line;
      stage_partid_reg <= mr_stage_partid;
    end
  end

  wire [NUM_PARTIDS-1:0] read_request = mr_pending & read_tokens;
  wire [NUM_PARTIDS-1:0] read_grant;
  wire [PARTID_W-1:0] read_grant_index;
  wire read_take = ar_free && !stage_due && (read_request != {NUM_PARTIDS{1'b0}});

  bll_rr_arb #(
      .N(NUM_PARTIDS)
  ) u_read_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(read_request),
      .advance(read_take),
      .grant(read_grant),
      .grant_index(read_grant_index)
  );

  assign mr_take = read_take;
  assign mr_take_partid = read_grant_index;
  assign read_charge = read_grant & {NUM_PARTIDS{read_take}};

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_reg <= 1'b0;
    end else if (read_take || stage_fire) begin
      ar_valid_reg <= 1'b1;
    end else if (m_axi_arready) begin
      ar_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (read_take) begin
      ar_id_reg <= mr_mshr;
      ar_line_reg <= mr_line;
      ar_partid_reg <= read_grant_index;
    end else if (stage_fire) begin
      ar_id_reg <= stage_id_reg;
      ar_line_reg <= stage_line_reg;
      ar_partid_reg <= stage_partid_reg;
    end
  end

  assign m_axi_arvalid = ar_valid_reg;
  assign m_axi_arid = ar_id_reg;
  assign m_axi_araddr = {ar_line_reg, {ADDR_PAD_W{1'b0}}};
  assign m_axi_arlen = BURST_LEN;
  assign m_axi_arsize = BURST_SIZE;
  assign m_axi_arburst = BURST_INCR;
  assign m_axi_arlock = 1'b0;
  assign m_axi_arcache = CACHE_ATTR;
  assign m_axi_arprot = 3'b000;
  assign m_axi_arqos = 4'b0000;
  assign m_axi_aruser = {{USER_PAD_W{1'b0}}, ar_partid_reg};

  // Write arbitration. Urgent writes go first and take no token.
  // The grant is registered and becomes the take in the next cycle, and the
  // record arrives from the MSHR unit's registers a cycle after that. The
  // PARTID in the take register is left out of the arbitration because its
  // taken record still shows as pending.
  reg take_valid_reg;
  reg take_urgent_reg;
  reg [PARTID_W-1:0] take_partid_reg;
  reg record_valid_reg;
  reg record_urgent_reg;
  reg [PARTID_W-1:0] record_partid_reg;

  wire [JOB_COUNT_W-1:0] job_count;
  wire [AW_COUNT_W-1:0] aw_count;
  wire [NUM_PARTIDS-1:0] held = {{(NUM_PARTIDS - 1) {1'b0}}, take_valid_reg} << take_partid_reg;
  wire [NUM_PARTIDS-1:0] open_pending = mw_pending & ~held;
  wire [NUM_PARTIDS-1:0] urgent_request = open_pending & mw_urgent;
  // Urgent-only mode also counts the PARTID held out this cycle, so a
  // regulated write never slips in between two exempt writes of one PARTID.
  wire any_urgent = ((mw_pending & mw_urgent) != {NUM_PARTIDS{1'b0}});
  wire [NUM_PARTIDS-1:0] write_request = any_urgent ? urgent_request : (open_pending & write_tokens);
  wire [NUM_PARTIDS-1:0] write_grant;
  wire [PARTID_W-1:0] write_grant_index;

  // Writes between the grant and their last row read, all from registers
  wire [2:0] write_in_flight = {2'd0, take_valid_reg} + {2'd0, record_valid_reg};
  wire aw_room = ({{(32 - AW_COUNT_W) {1'b0}}, aw_count} + {29'd0, write_in_flight}) < AW_DEPTH;
  wire job_room = ({{(32 - JOB_COUNT_W) {1'b0}}, job_count} + {29'd0, write_in_flight}) < JOB_DEPTH;
  wire write_take = aw_room && job_room && (write_request != {NUM_PARTIDS{1'b0}});

  bll_rr_arb #(
      .N(NUM_PARTIDS)
  ) u_write_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(write_request),
      .advance(write_take),
      .grant(write_grant),
      .grant_index(write_grant_index)
  );

  assign write_charge = write_grant & {NUM_PARTIDS{write_take && !any_urgent}};

  always @(posedge clk) begin
    if (!rst_n) begin
      take_valid_reg   <= 1'b0;
      record_valid_reg <= 1'b0;
    end else begin
      take_valid_reg   <= write_take;
      record_valid_reg <= take_valid_reg;
    end
  end

  always @(posedge clk) begin
    take_partid_reg   <= write_grant_index;
    take_urgent_reg   <= any_urgent;
    record_partid_reg <= take_partid_reg;
    record_urgent_reg <= take_urgent_reg;
  end

  assign mw_take = take_valid_reg;
  assign mw_take_partid = take_partid_reg;

  // Write IDs
  // AWID is a lowest-free pick of the registered free vector or the hold
  // register, and a B only sets its free bit at the edge, so the B lookup
  // adds nothing to the AW path.
  reg [NUM_IDS-1:0] id_free_reg;
  reg id_any_reg;
  reg aw_hold_reg;
  reg [ID_W-1:0] aw_hold_id_reg;
  reg [`BLL_WREC_IDX_W-1:0] id_wrec_reg[0:NUM_IDS-1];

  wire [NUM_IDS-1:0] id_lowest = id_free_reg & (~id_free_reg + ONE_ID);
  wire id_any = id_any_reg;
  reg [ID_W-1:0] id_pick;

  always @(*) begin : b_id_pick
    integer index;

    id_pick = {ID_W{1'b0}};
    for (index = 0; index < NUM_IDS; index = index + 1) begin
      id_pick = id_pick | ({ID_W{id_lowest[index]}} & index[ID_W-1:0]);
    end
  end

  // AW requests in take order. A record that finds the queue empty goes
  // out in the cycle it arrives, and waits in the queue only if AWREADY is
  // low or no write ID is free. This takes back one of the two cycles of the
  // registered grant.
  wire queue_valid;
  wire [AW_W-1:0] queue_data;
  wire [AW_W-1:0] record_data = {mw_wrec, mw_line, record_partid_reg, record_urgent_reg};
  wire aw_waiting = queue_valid || record_valid_reg;
  wire aw_id_ok = aw_hold_reg || id_any;
  wire aw_valid = aw_waiting && aw_id_ok;
  wire [AW_W-1:0] aw_data = queue_valid ? queue_data : record_data;
  wire aw_urgent;
  wire [`BLL_WREC_IDX_W-1:0] aw_wrec;
  wire [`BLL_LINE_W-1:0] aw_line;
  wire [PARTID_W-1:0] aw_partid;
  wire aw_handshake = aw_valid && m_axi_awready;
  wire record_queued = record_valid_reg && (queue_valid || !aw_handshake);

  // aw_room keeps the AW queue from overflowing, checked by the assertions
  /* verilator lint_off UNUSEDSIGNAL */
  wire aw_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  bll_fifo #(
      .DEPTH(AW_DEPTH),
      .WIDTH(AW_W)
  ) u_aw_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(record_queued),
      .s_ready(aw_ready),
      .s_data(record_data),
      .m_valid(queue_valid),
      .m_ready(m_axi_awready && aw_id_ok),
      .m_data(queue_data),
      .count(aw_count)
  );

  assign {aw_wrec, aw_line, aw_partid, aw_urgent} = aw_data;

  // ID taken when the write is placed on AW
  // A write that is not taken at once keeps its ID in the hold register, so
  // a B that frees a lower ID meanwhile does not change AWID under AWVALID.
  wire aw_place = aw_waiting && !aw_hold_reg && id_any;
  wire [ID_W-1:0] aw_id = aw_hold_reg ? aw_hold_id_reg : id_pick;
  wire [NUM_IDS-1:0] id_placed = id_lowest & {NUM_IDS{aw_place}};
  wire [NUM_IDS-1:0] id_returned = (ONE_ID << m_axi_bid) & {NUM_IDS{m_axi_bvalid && m_axi_bready}};
  wire [NUM_IDS-1:0] id_free_next = (id_free_reg & ~id_placed) | id_returned;

  always @(posedge clk) begin
    if (!rst_n) begin
      id_free_reg <= {NUM_IDS{1'b1}};
      id_any_reg <= 1'b1;
      aw_hold_reg <= 1'b0;
    end else begin
      id_free_reg <= id_free_next;
      id_any_reg <= |id_free_next;
      aw_hold_reg <= aw_valid && !m_axi_awready;
    end
  end

  assign mw_id_free = id_any_reg;

  always @(posedge clk) begin : b_id_records
    integer index;

    if (aw_place) begin
      aw_hold_id_reg <= id_pick;
    end
    for (index = 0; index < NUM_IDS; index = index + 1) begin
      if (id_placed[index]) begin
        id_wrec_reg[index] <= aw_wrec;
      end
    end
  end

  assign m_axi_awvalid = aw_valid;
  assign m_axi_awid = aw_id;
  assign m_axi_awaddr = {aw_line, {ADDR_PAD_W{1'b0}}};
  assign m_axi_awlen = BURST_LEN;
  assign m_axi_awsize = BURST_SIZE;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = CACHE_ATTR;
  assign m_axi_awprot = 3'b000;
  assign m_axi_awqos = 4'b0000;
  assign m_axi_awuser = {{USER_PAD_W{1'b0}}, aw_partid};

  // Writeback and unregulated counters
  reg writeback_valid_reg;
  reg unregulated_valid_reg;
  reg [PARTID_W-1:0] writeback_partid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      writeback_valid_reg   <= 1'b0;
      unregulated_valid_reg <= 1'b0;
    end else begin
      writeback_valid_reg   <= aw_handshake;
      unregulated_valid_reg <= aw_handshake && aw_urgent;
    end
  end

  always @(posedge clk) begin
    if (aw_handshake) begin
      writeback_partid_reg <= aw_partid;
    end
  end

  assign ev_writeback_valid = writeback_valid_reg;
  assign ev_writeback_partid = writeback_partid_reg;
  assign ev_unregulated_valid = unregulated_valid_reg;
  assign ev_unregulated_partid = writeback_partid_reg;

  // Write jobs in take order, from the record on
  wire job_valid;
  wire job_pop;
  wire [JOB_W-1:0] job_data;
  wire [`BLL_WBB_IDX_W-1:0] job_wbb;
  wire [`BLL_LINE_BYTES-1:0] job_mask;

  // job_room and beat_room keep these queues from overflowing, checked by the
  // assertions
  /* verilator lint_off UNUSEDSIGNAL */
  wire job_ready;
  wire beat_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  bll_fifo #(
      .DEPTH(JOB_DEPTH),
      .WIDTH(JOB_W)
  ) u_job_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(record_valid_reg),
      .s_ready(job_ready),
      .s_data({mw_wbb, mw_mask}),
      .m_valid(job_valid),
      .m_ready(job_pop),
      .m_data(job_data),
      .count(job_count)
  );

  assign {job_wbb, job_mask} = job_data;

  // Row reads, one a cycle while the beat queue has room
  reg [BEAT_W-1:0] row_reg;
  reg fetch_valid_reg;
  reg [`BLL_WBB_IDX_W-1:0] fetch_wbb_reg;
  reg [STRB_W-1:0] fetch_strb_reg;
  reg fetch_last_reg;

  wire [BEAT_COUNT_W-1:0] beat_count;
  wire beat_room = ({{(32 - BEAT_COUNT_W) {1'b0}}, beat_count} + {31'd0, fetch_valid_reg}) <
      BEAT_DEPTH;
  wire fetch = job_valid && beat_room;
  wire fetch_last = (row_reg == LAST_BEAT);

  assign job_pop = fetch && fetch_last;
  assign wbb_rd_valid = fetch;
  assign wbb_rd_idx = job_wbb;
  assign wbb_rd_beat = row_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      row_reg <= {BEAT_W{1'b0}};
      fetch_valid_reg <= 1'b0;
    end else begin
      fetch_valid_reg <= fetch;
      if (fetch) begin
        row_reg <= fetch_last ? {BEAT_W{1'b0}} : row_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (fetch) begin
      fetch_wbb_reg  <= job_wbb;
      fetch_strb_reg <= job_mask[row_reg*STRB_W+:STRB_W];
      fetch_last_reg <= fetch_last;
    end
  end

  // W beats
  // A beat may go once its write has been placed on AW. Writes placed and
  // not yet through their last beat are counted, and with none the head beat
  // belongs to the write being placed in this cycle, if any.
  wire w_valid;
  wire [W_BEAT_W-1:0] w_data;
  wire [`BLL_WBB_IDX_W-1:0] w_wbb;
  reg [3:0] w_placed_reg;
  wire w_open = (w_placed_reg != 4'd0) || aw_place;
  wire w_handshake = w_valid && w_open && m_axi_wready;

  always @(posedge clk) begin
    if (!rst_n) begin
      w_placed_reg <= 4'd0;
    end else begin
      w_placed_reg <= w_placed_reg + {3'd0, aw_place} - {3'd0, w_handshake && m_axi_wlast};
    end
  end

  bll_fifo #(
      .DEPTH(BEAT_DEPTH),
      .WIDTH(W_BEAT_W)
  ) u_beat_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(fetch_valid_reg),
      .s_ready(beat_ready),
      .s_data({wbb_rd_data, fetch_strb_reg, wbb_rd_poison, fetch_last_reg, fetch_wbb_reg}),
      .m_valid(w_valid),
      .m_ready(m_axi_wready && w_open),
      .m_data(w_data),
      .count(beat_count)
  );

  assign {m_axi_wdata, m_axi_wstrb, m_axi_wuser, m_axi_wlast, w_wbb} = w_data;
  assign m_axi_wvalid = w_valid && w_open;

  // Release the buffer entry after its last beat
  reg release_valid_reg;
  reg [`BLL_WBB_IDX_W-1:0] release_idx_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      release_valid_reg <= 1'b0;
    end else begin
      release_valid_reg <= w_handshake && m_axi_wlast;
    end
  end

  always @(posedge clk) begin
    if (w_handshake && m_axi_wlast) begin
      release_idx_reg <= w_wbb;
    end
  end

  assign wbb_release_valid = release_valid_reg;
  assign wbb_release_idx   = release_idx_reg;

  // Responses, beats numbered per read ID
  reg r_valid_reg;
  reg [`BLL_MSHR_IDX_W-1:0] r_mshr_reg;
  reg [BEAT_W-1:0] r_beat_reg;
  reg [DATA_W-1:0] r_data_reg;
  reg [WORDS_BEAT-1:0] r_poison_reg;
  reg r_err_reg;
  reg r_last_reg;
  reg b_valid_reg;
  reg [`BLL_WREC_IDX_W-1:0] b_wrec_reg;
  reg b_err_reg;
  integer id_index;

  // R and B are always taken, except in reset
  wire response_ready = rst_n;
  wire r_take = m_axi_rvalid && response_ready;
  wire b_take = m_axi_bvalid && response_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid_reg <= 1'b0;
      b_valid_reg <= 1'b0;
      for (id_index = 0; id_index < NUM_IDS; id_index = id_index + 1) begin
        rid_beat_reg[id_index] <= {BEAT_W{1'b0}};
      end
    end else begin
      r_valid_reg <= r_take;
      b_valid_reg <= b_take;
      if (r_take) begin
        rid_beat_reg[m_axi_rid] <= m_axi_rlast ? {BEAT_W{1'b0}} : rid_beat_reg[m_axi_rid] + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (r_take) begin
      r_mshr_reg <= m_axi_rid;
      r_beat_reg <= rid_beat_reg[m_axi_rid];
      r_data_reg <= m_axi_rdata;
      r_poison_reg <= m_axi_ruser;
      r_err_reg <= (m_axi_rresp != RESP_OKAY);
      r_last_reg <= m_axi_rlast;
    end
    if (b_take) begin
      b_wrec_reg <= id_wrec_reg[m_axi_bid];
      b_err_reg  <= (m_axi_bresp != RESP_OKAY);
    end
  end

  assign m_axi_rready = response_ready;
  assign m_axi_bready = response_ready;
  assign mem_r_valid = r_valid_reg;
  assign mem_r_mshr = r_mshr_reg;
  assign mem_r_beat = r_beat_reg;
  assign mem_r_data = r_data_reg;
  assign mem_r_poison = r_poison_reg;
  assign mem_r_err = r_err_reg;
  assign mem_r_last = r_last_reg;
  assign mem_b_valid = b_valid_reg;
  assign mem_b_wrec = b_wrec_reg;
  assign mem_b_err = b_err_reg;

endmodule
