`include "bll_defs.vh"
`include "bll_tagpipe_payload.vh"

// T0 of the tagpipe. A tag writer waits in its holder until its set is free
// in T1 to T4, in the write stage, in the bank's tag write queue and in the
// partial-write locks. A read waits only for tag writers of its set, for
// requests of its own line and for a tag writer of its set waiting at T0.
// The ingress holder has two entries, and the younger may go first when the
// older cannot. The eligible sources are granted in a fixed order with two
// aging rules between the ingress and the fills.
module bll_tagpipe_admit #(
    parameter integer SET_W    = 11,
    parameter integer PARTID_W = 5,
    parameter integer ROWS_W   = 2
) (
    input wire clk,
    input wire rst_n,
    input wire init_done,

    // ingress requests
    input  wire                       ig_req_valid,
    output wire                       ig_req_ready,
    input  wire                       ig_req_write,
    input  wire [    `BLL_LINE_W-1:0] ig_req_line,
    input  wire [       PARTID_W-1:0] ig_req_partid,
    input  wire                       ig_req_stash,
    input  wire [  `BLL_IDSLOT_W-1:0] ig_req_slot,
    input  wire [     `BLL_SEQ_W-1:0] ig_req_seq,
    input  wire [  `BLL_HANDLE_W-1:0] ig_req_handle,
    input  wire [`BLL_LINE_BYTES-1:0] ig_req_mask,
    input  wire [ `BLL_LINE_BITS-1:0] ig_req_wdata,
    input  wire [         ROWS_W-1:0] ig_req_rows,

    // fill passes from the fill queue
    input  wire                      fq_req_valid,
    output wire                      fq_req_ready,
    input  wire [ `BLL_LB_IDX_W-1:0] fq_req_lb,
    input  wire [   `BLL_LINE_W-1:0] fq_req_line,
    input  wire [      PARTID_W-1:0] fq_req_partid,
    input  wire [`BLL_WBB_IDX_W-1:0] fq_req_wbb,
    input  wire                      fq_req_dirty,
    input  wire                      fq_req_full,
    input  wire                      fq_req_err,
    input  wire                      fq_req_stash,

    // internal operations from the data unit
    input  wire                     dt_iop_valid,
    output wire                     dt_iop_ready,
    input  wire [   `BLL_IOP_W-1:0] dt_iop_op,
    input  wire [  `BLL_LINE_W-1:0] dt_iop_line,
    input  wire [   `BLL_WAY_W-1:0] dt_iop_way,
    input  wire [`BLL_HANDLE_W-1:0] dt_iop_handle,
    input  wire                     dt_iop_write,

    // internal operations from maintenance
    input  wire                   mt_iop_valid,
    output wire                   mt_iop_ready,
    input  wire [ `BLL_IOP_W-1:0] mt_iop_op,
    input  wire [`BLL_LINE_W-1:0] mt_iop_line,
    input  wire [ `BLL_WAY_W-1:0] mt_iop_way,
    input  wire [   PARTID_W-1:0] mt_iop_partid,

    // read-modify-write check results
    input wire                  dt_rmw_valid,
    input wire [     SET_W-1:0] dt_rmw_set,
    input wire [`BLL_WAY_W-1:0] dt_rmw_way,
    input wire                  dt_rmw_bad,

    // pipeline and write queue occupancy, with the tag writer bits
    input wire                                          t1_valid,
    input wire                                          t1_writer,
    input wire [                           `BLL_LINE_W-1:0] t1_line,
    input wire                                          t2_valid,
    input wire                                          t2_writer,
    input wire [                           `BLL_LINE_W-1:0] t2_line,
    input wire                                          t3_valid,
    input wire                                          t3_writer,
    input wire [                           `BLL_LINE_W-1:0] t3_line,
    input wire                                          t4_valid,
    input wire                                          t4_writer,
    input wire [                           `BLL_LINE_W-1:0] t4_line,
    input wire                                          wr_valid,
    input wire                                          wr_tag,
    input wire [                           `BLL_LINE_W-1:0] wr_line,
    input wire [      `BLL_BANKS*`BLL_TAG_WQ_DEPTH-1:0] slot_valid_all,
    input wire [      `BLL_BANKS*`BLL_TAG_WQ_DEPTH-1:0] slot_tag_all,
    input wire [`BLL_BANKS*`BLL_TAG_WQ_DEPTH*SET_W-1:0] slot_set_all,
    input wire [                      `BLL_BANKS*3-1:0] wq_count_all,
    input wire [                        `BLL_BANKS-1:0] wq_force,
    input wire [                        `BLL_BANKS-1:0] dt_bank_afull,
    input wire                                          fq_force,

    // partial-write lock taken or given back at T4
    input wire                     lock_alloc,
    input wire [   `BLL_WAY_W-1:0] lock_alloc_way,
    input wire [  `BLL_LINE_W-1:0] lock_alloc_line,
    input wire [     PARTID_W-1:0] lock_alloc_partid,
    input wire [`BLL_HANDLE_W-1:0] lock_alloc_handle,
    input wire [`BLL_IDSLOT_W-1:0] lock_alloc_slot,
    input wire [   `BLL_SEQ_W-1:0] lock_alloc_seq,
    input wire                     lock_release,

    // stash-clear operation asked for by a read hit at T4
    input wire                   sc_push_valid,
    input wire [`BLL_LINE_W-1:0] sc_push_line,
    input wire [ `BLL_WAY_W-1:0] sc_push_way,

    // grant to T1
    output wire                                    grant_valid,
    output wire [           `BLL_TP_PAYLOAD_W-1:0] grant_payload,
    output wire [`BLL_BANKS*`BLL_TAG_WQ_DEPTH-1:0] slot_needed
);

  localparam integer LINE_W = `BLL_LINE_W;
  localparam integer WAY_W = `BLL_WAY_W;
  localparam integer BANKS = `BLL_BANKS;
  localparam integer WQ_DEPTH = `BLL_TAG_WQ_DEPTH;
  localparam integer LOCKS = `BLL_NUM_LOCKS;
  localparam [3:0] WQ_LIMIT = WQ_DEPTH[3:0];
  localparam [4:0] LOCK_LIMIT = LOCKS[4:0];
  localparam integer P_LINE = `BLL_TP_LINE;
  localparam integer PAYLOAD_W = `BLL_TP_PAYLOAD_W;
  localparam integer SOURCES = `BLL_TP_SOURCES;
  localparam integer SRC_RMW = `BLL_TP_SRC_RMW;
  localparam integer SRC_FILL = `BLL_TP_SRC_FILL;
  localparam integer SRC_DT = `BLL_TP_SRC_DT;
  localparam integer SRC_MT = `BLL_TP_SRC_MT;
  localparam integer SRC_IG = `BLL_TP_SRC_IG;
  localparam integer SRC_SC = `BLL_TP_SRC_SC;
  localparam integer P_WRITE = `BLL_TP_WRITE;
  localparam integer P_SRC = `BLL_TP_SRC;
  localparam [2:0] CODE_IG = `BLL_TP_SRC_IG;
  localparam integer SC_DEPTH = 8;
  localparam integer SC_INDEX_W = 3;
  localparam [3:0] SC_LIMIT = SC_DEPTH[3:0];
  localparam integer CANDIDATES = SOURCES + 1;
  localparam integer IG_YOUNG = SOURCES;
  localparam [1:0] SHARE_WAIT = 2'd3;
  localparam [2:0] FILL_WAIT = 3'd4;

  localparam integer IG_HOLD_W = 1 + LINE_W + PARTID_W + `BLL_IDSLOT_W + `BLL_SEQ_W +
      `BLL_HANDLE_W + `BLL_LINE_BYTES + `BLL_LINE_BITS;
  localparam integer FILL_HOLD_W = `BLL_LB_IDX_W + LINE_W + PARTID_W + `BLL_WBB_IDX_W + 3;
  localparam integer DT_HOLD_W = `BLL_IOP_W + LINE_W + WAY_W + `BLL_HANDLE_W + 1;
  localparam integer MT_HOLD_W = `BLL_IOP_W + LINE_W + WAY_W;

  // T0 holders
  wire ig_hold_ready;
  wire ig_hold_valid;
  wire [IG_HOLD_W-1:0] ig_hold;
  wire ig_stash;
  wire [ROWS_W-1:0] ig_rows;
  wire ig_young_valid;
  wire [IG_HOLD_W-1:0] ig_young;
  wire ig_young_stash;
  wire [ROWS_W-1:0] ig_young_rows;
  wire ig_old_grant;
  wire ig_young_grant;
  wire fill_hold_ready;
  wire fill_hold_valid;
  wire [FILL_HOLD_W-1:0] fill_hold;
  wire fill_stash;
  wire dt_hold_ready;
  wire dt_hold_valid;
  wire [DT_HOLD_W-1:0] dt_hold;
  wire mt_hold_ready;
  wire mt_hold_valid;
  wire [MT_HOLD_W-1:0] mt_hold;
  wire [PARTID_W-1:0] mt_partid;
  wire sc_hold_valid;
  wire [LINE_W+WAY_W-1:0] sc_hold;
  wire [3:0] sc_count;
  wire [SOURCES-1:0] grant;

  assign ig_req_ready = ig_hold_ready && init_done;
  assign fq_req_ready = fill_hold_ready && init_done;
  assign dt_iop_ready = dt_hold_ready && init_done;
  assign mt_iop_ready = mt_hold_ready && init_done;

  bll_tagpipe_hold #(
      .WIDTH(ROWS_W + IG_HOLD_W + 1)
  ) u_ig_hold (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(ig_req_valid && init_done),
      .s_ready(ig_hold_ready),
      .s_data({
        ig_req_rows,
        ig_req_stash,
        ig_req_line,
        ig_req_partid,
        ig_req_write,
        ig_req_slot,
        ig_req_seq,
        ig_req_handle,
        ig_req_mask,
        ig_req_wdata
      }),
      .old_valid(ig_hold_valid),
      .old_data({ig_rows, ig_stash, ig_hold}),
      .old_take(ig_old_grant),
      .young_valid(ig_young_valid),
      .young_data({ig_young_rows, ig_young_stash, ig_young}),
      .young_take(ig_young_grant)
  );

  bll_skid #(
      .WIDTH(FILL_HOLD_W + 1)
  ) u_fill_hold (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(fq_req_valid && init_done),
      .s_ready(fill_hold_ready),
      .s_data({
        fq_req_stash,
        fq_req_lb,
        fq_req_line,
        fq_req_partid,
        fq_req_wbb,
        fq_req_dirty,
        fq_req_full,
        fq_req_err
      }),
      .m_valid(fill_hold_valid),
      .m_ready(grant[SRC_FILL]),
      .m_data({fill_stash, fill_hold})
  );

  bll_skid #(
      .WIDTH(DT_HOLD_W)
  ) u_dt_hold (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(dt_iop_valid && init_done),
      .s_ready(dt_hold_ready),
      .s_data({dt_iop_op, dt_iop_line, dt_iop_way, dt_iop_handle, dt_iop_write}),
      .m_valid(dt_hold_valid),
      .m_ready(grant[SRC_DT]),
      .m_data(dt_hold)
  );

  bll_skid #(
      .WIDTH(MT_HOLD_W + PARTID_W)
  ) u_mt_hold (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(mt_iop_valid && init_done),
      .s_ready(mt_hold_ready),
      .s_data({mt_iop_partid, mt_iop_op, mt_iop_line, mt_iop_way}),
      .m_valid(mt_hold_valid),
      .m_ready(grant[SRC_MT]),
      .m_data({mt_partid, mt_hold})
  );

  // Stash clears, in order. T0 keeps a place for every read in T1 to T4, so
  // a push always finds room.
  reg [SC_DEPTH-1:0] sc_valid_reg;
  reg [LINE_W-1:0] sc_line_reg[0:SC_DEPTH-1];
  reg [WAY_W-1:0] sc_way_reg[0:SC_DEPTH-1];
  reg [SC_INDEX_W-1:0] sc_head_reg;
  reg [SC_INDEX_W-1:0] sc_tail_reg;
  reg [3:0] sc_count_value;
  integer sc_entry;

  always @(*) begin
    sc_count_value = 4'd0;
    for (sc_entry = 0; sc_entry < SC_DEPTH; sc_entry = sc_entry + 1) begin
      sc_count_value = sc_count_value + {3'd0, sc_valid_reg[sc_entry]};
    end
  end

  assign sc_hold_valid = sc_valid_reg[sc_head_reg];
  assign sc_hold = {sc_line_reg[sc_head_reg], sc_way_reg[sc_head_reg]};
  assign sc_count = sc_count_value;
  wire sc_push_room = !sc_valid_reg[sc_tail_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      sc_valid_reg <= {SC_DEPTH{1'b0}};
      sc_head_reg  <= {SC_INDEX_W{1'b0}};
      sc_tail_reg  <= {SC_INDEX_W{1'b0}};
    end else begin
      if (grant[SRC_SC]) begin
        sc_valid_reg[sc_head_reg] <= 1'b0;
        sc_head_reg <= sc_head_reg + 1'b1;
      end
      if (sc_push_valid) begin
        sc_valid_reg[sc_tail_reg] <= 1'b1;
        sc_tail_reg <= sc_tail_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (sc_push_valid) begin
      sc_line_reg[sc_tail_reg] <= sc_push_line;
      sc_way_reg[sc_tail_reg]  <= sc_push_way;
    end
  end

  // Partial-write locks
  wire lock_ready_valid;
  wire [LINE_W-1:0] lock_ready_line;
  wire [WAY_W-1:0] lock_ready_way;
  wire [PARTID_W-1:0] lock_ready_partid;
  wire [`BLL_HANDLE_W-1:0] lock_ready_handle;
  wire [`BLL_IDSLOT_W-1:0] lock_ready_slot;
  wire [`BLL_SEQ_W-1:0] lock_ready_seq;
  wire lock_ready_bad;
  wire [LOCKS-1:0] lock_valid;
  wire [LOCKS*SET_W-1:0] lock_set;
  wire [3:0] lock_count;

  bll_tagpipe_locks #(
      .SET_W(SET_W),
      .PARTID_W(PARTID_W),
      .LOCKS(LOCKS)
  ) u_locks (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(lock_alloc),
      .alloc_way(lock_alloc_way),
      .alloc_line(lock_alloc_line),
      .alloc_partid(lock_alloc_partid),
      .alloc_handle(lock_alloc_handle),
      .alloc_slot(lock_alloc_slot),
      .alloc_seq(lock_alloc_seq),
      .rmw_valid(dt_rmw_valid),
      .rmw_set(dt_rmw_set),
      .rmw_bad(dt_rmw_bad),
      .ready_valid(lock_ready_valid),
      .ready_line(lock_ready_line),
      .ready_way(lock_ready_way),
      .ready_partid(lock_ready_partid),
      .ready_handle(lock_ready_handle),
      .ready_slot(lock_ready_slot),
      .ready_seq(lock_ready_seq),
      .ready_bad(lock_ready_bad),
      .take(grant[SRC_RMW]),
      .lock_valid(lock_valid),
      .lock_set(lock_set),
      .count(lock_count)
  );

  // A lock is found by its set alone, and the way of the result is not needed
  wire [WAY_W-1:0] unused_rmw_way = dt_rmw_way;

  // Candidate requests at T0
  localparam integer IG_WRITE_BIT = `BLL_LINE_BITS + `BLL_LINE_BYTES + `BLL_HANDLE_W + `BLL_SEQ_W +
      `BLL_IDSLOT_W;
  localparam integer IG_KEY_LSB = `BLL_LINE_BITS + `BLL_LINE_BYTES + `BLL_HANDLE_W + `BLL_SEQ_W;

  // A write with a partly written word needs a lock
  function partial_word;
    input [IG_HOLD_W-1:0] hold;
    integer word;
    begin
      partial_word = 1'b0;
      for (word = 0; word < `BLL_LINE_BYTES / 8; word = word + 1) begin
        if ((hold[`BLL_LINE_BITS+8*word+:8] != 8'h00) && (hold[`BLL_LINE_BITS+8*word+:8] != 8'hff)) begin
          partial_word = 1'b1;
        end
      end
    end
  endfunction

  wire ig_write = ig_hold[IG_WRITE_BIT];
  wire ig_partial = ig_write && partial_word(ig_hold);
  wire ig_full_line = &ig_hold[`BLL_LINE_BITS+:`BLL_LINE_BYTES];
  wire ig_young_write = ig_young[IG_WRITE_BIT];
  wire ig_young_partial = ig_young_write && partial_word(ig_young);
  wire ig_young_full_line = &ig_young[`BLL_LINE_BITS+:`BLL_LINE_BYTES];
  wire [CANDIDATES*PAYLOAD_W-1:0] candidate;
  wire [CANDIDATES-1:0] candidate_valid = {
    ig_young_valid,
    sc_hold_valid,
    ig_hold_valid,
    mt_hold_valid,
    dt_hold_valid,
    fill_hold_valid,
    lock_ready_valid
  };

  assign candidate[SRC_RMW*PAYLOAD_W+:PAYLOAD_W] = {
    {ROWS_W{1'b0}},
    1'b0,
    3'd0,
    lock_ready_line,
    lock_ready_partid,
    1'b1,
    lock_ready_slot,
    lock_ready_seq,
    lock_ready_handle,
    {`BLL_LINE_BYTES{1'b0}},
    {`BLL_LINE_BITS{1'b0}},
    2'b00,
    {`BLL_LB_IDX_W{1'b0}},
    {`BLL_WBB_IDX_W{1'b0}},
    3'b000,
    lock_ready_bad,
    {`BLL_IOP_W{1'b0}},
    lock_ready_way
  };
  assign candidate[SRC_FILL*PAYLOAD_W+:PAYLOAD_W] = {
    {ROWS_W{1'b0}},
    fill_stash,
    3'd1,
    fill_hold[FILL_HOLD_W-`BLL_LB_IDX_W-1-:LINE_W],
    fill_hold[`BLL_WBB_IDX_W+3+:PARTID_W],
    1'b0,
    {`BLL_IDSLOT_W{1'b0}},
    {`BLL_SEQ_W{1'b0}},
    {`BLL_HANDLE_W{1'b0}},
    {`BLL_LINE_BYTES{1'b0}},
    {`BLL_LINE_BITS{1'b0}},
    2'b00,
    fill_hold[FILL_HOLD_W-1-:`BLL_LB_IDX_W],
    fill_hold[3+:`BLL_WBB_IDX_W],
    fill_hold[2:0],
    1'b0,
    {`BLL_IOP_W{1'b0}},
    {WAY_W{1'b0}}
  };
  assign candidate[SRC_DT*PAYLOAD_W+:PAYLOAD_W] = {
    {ROWS_W{1'b0}},
    1'b0,
    3'd2,
    dt_hold[DT_HOLD_W-`BLL_IOP_W-1-:LINE_W],
    {PARTID_W{1'b0}},
    dt_hold[0],
    {`BLL_IDSLOT_W{1'b0}},
    {`BLL_SEQ_W{1'b0}},
    dt_hold[1+:`BLL_HANDLE_W],
    {`BLL_LINE_BYTES{1'b0}},
    {`BLL_LINE_BITS{1'b0}},
    2'b00,
    {`BLL_LB_IDX_W{1'b0}},
    {`BLL_WBB_IDX_W{1'b0}},
    4'b0000,
    dt_hold[DT_HOLD_W-1-:`BLL_IOP_W],
    dt_hold[1+`BLL_HANDLE_W+:WAY_W]
  };
  assign candidate[SRC_MT*PAYLOAD_W+:PAYLOAD_W] = {
    {ROWS_W{1'b0}},
    1'b0,
    3'd3,
    mt_hold[MT_HOLD_W-`BLL_IOP_W-1-:LINE_W],
    mt_partid,
    1'b0,
    {`BLL_IDSLOT_W{1'b0}},
    {`BLL_SEQ_W{1'b0}},
    {`BLL_HANDLE_W{1'b0}},
    {`BLL_LINE_BYTES{1'b0}},
    {`BLL_LINE_BITS{1'b0}},
    2'b00,
    {`BLL_LB_IDX_W{1'b0}},
    {`BLL_WBB_IDX_W{1'b0}},
    4'b0000,
    mt_hold[MT_HOLD_W-1-:`BLL_IOP_W],
    mt_hold[WAY_W-1:0]
  };
  assign candidate[SRC_IG*PAYLOAD_W+:PAYLOAD_W] = {
    ig_rows,
    ig_stash,
    3'd4,
    ig_hold,
    ig_full_line,
    ig_partial,
    {`BLL_LB_IDX_W{1'b0}},
    {`BLL_WBB_IDX_W{1'b0}},
    4'b0000,
    {`BLL_IOP_W{1'b0}},
    {WAY_W{1'b0}}
  };
  assign candidate[SRC_SC*PAYLOAD_W+:PAYLOAD_W] = {
    {ROWS_W{1'b0}},
    1'b0,
    3'd5,
    sc_hold[WAY_W+:LINE_W],
    {PARTID_W{1'b0}},
    1'b0,
    {`BLL_IDSLOT_W{1'b0}},
    {`BLL_SEQ_W{1'b0}},
    {`BLL_HANDLE_W{1'b0}},
    {`BLL_LINE_BYTES{1'b0}},
    {`BLL_LINE_BITS{1'b0}},
    2'b00,
    {`BLL_LB_IDX_W{1'b0}},
    {`BLL_WBB_IDX_W{1'b0}},
    4'b0000,
    {`BLL_IOP_W{1'b0}},
    sc_hold[WAY_W-1:0]
  };
  assign candidate[IG_YOUNG*PAYLOAD_W+:PAYLOAD_W] = {
    ig_young_rows,
    ig_young_stash,
    3'd4,
    ig_young,
    ig_young_full_line,
    ig_young_partial,
    {`BLL_LB_IDX_W{1'b0}},
    {`BLL_WBB_IDX_W{1'b0}},
    4'b0000,
    {`BLL_IOP_W{1'b0}},
    {WAY_W{1'b0}}
  };

  // Same-set interlock and bank credits
  wire [1:0] t1_bank = t1_line[1:0];
  wire [1:0] t2_bank = t2_line[1:0];
  wire [1:0] t3_bank = t3_line[1:0];
  wire [1:0] t4_bank = t4_line[1:0];
  wire [1:0] wr_bank = wr_line[1:0];
  reg [CANDIDATES-1:0] writer;
  reg [CANDIDATES-1:0] pipe_busy;
  reg [CANDIDATES-1:0] queue_busy;
  reg [CANDIDATES-1:0] lock_busy;
  reg [CANDIDATES-1:0] reserved;
  reg [CANDIDATES-1:0] clear_pending;
  reg [CANDIDATES-1:0] eligible;
  reg [BANKS*WQ_DEPTH-1:0] slot_needed_value;
  reg [BANKS-1:0] credit_ok;
  reg [2:0] inflight;
  reg [LINE_W-1:0] source_line;
  reg [SET_W-1:0] source_set;
  reg [4:0] locks_claimed;
  reg [3:0] lock_reserved_reg;
  integer source;
  integer slot;
  integer bank_index;
  wire sc_room;

  // A stage holds back a read only if it is a tag writer or of the read's line
  function stage_blocks;
    input stage_valid;
    input stage_writer;
    input [LINE_W-1:0] stage_line;
    input source_writer;
    input [LINE_W-1:0] line;
    begin
      stage_blocks = stage_valid && (stage_line[SET_W-1:0] == line[SET_W-1:0]) &&
          (source_writer || stage_writer || (stage_line == line));
    end
  endfunction

  // Tag writers waiting at T0 reserve their set against reads, except one in
  // the younger ingress entry, which would otherwise wait for an older read
  // that waits for it
  wire [SET_W-1:0] lock_pass_set = candidate[SRC_RMW*PAYLOAD_W+P_LINE+:SET_W];
  wire [SET_W-1:0] fill_set = candidate[SRC_FILL*PAYLOAD_W+P_LINE+:SET_W];
  wire [SET_W-1:0] dt_set = candidate[SRC_DT*PAYLOAD_W+P_LINE+:SET_W];
  wire [SET_W-1:0] mt_set = candidate[SRC_MT*PAYLOAD_W+P_LINE+:SET_W];
  wire [SET_W-1:0] sc_set = candidate[SRC_SC*PAYLOAD_W+P_LINE+:SET_W];
  wire [SET_W-1:0] ig_old_set = candidate[SRC_IG*PAYLOAD_W+P_LINE+:SET_W];
  wire ig_old_reserves = ig_hold_valid && ig_write;

  // Of the maintenance operations only an invalidate never reaches the data
  // unit. Any other may become a data SCRUB or EVICT at T4, so it waits for
  // room in its bank as fills and ingress requests do.
  wire mt_inval = (mt_hold[MT_HOLD_W-1-:`BLL_IOP_W] == `BLL_IOP_INVAL);

  wire [2:0] reads_inflight = {2'd0, t1_valid && !t1_writer} + {2'd0, t2_valid && !t2_writer} +
      {2'd0, t3_valid && !t3_writer} + {2'd0, t4_valid && !t4_writer};
  assign sc_room = ({1'b0, sc_count} + {2'b00, reads_inflight}) < {1'b0, SC_LIMIT};

  always @(*) begin
    for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin
      inflight = {2'd0, t1_valid && (t1_bank == bank_index[1:0])} +
          {2'd0, t2_valid && (t2_bank == bank_index[1:0])} +
          {2'd0, t3_valid && (t3_bank == bank_index[1:0])} +
          {2'd0, t4_valid && (t4_bank == bank_index[1:0])} +
          {2'd0, wr_valid && (wr_bank == bank_index[1:0])};
      credit_ok[bank_index] = ({1'b0, wq_count_all[bank_index*3+:3]} + {1'b0, inflight}) < WQ_LIMIT;
    end

    locks_claimed = {1'b0, lock_count} + {1'b0, lock_reserved_reg};
    slot_needed_value = {BANKS * WQ_DEPTH{1'b0}};
    for (source = 0; source < CANDIDATES; source = source + 1) begin
      source_line = candidate[source*PAYLOAD_W+P_LINE+:LINE_W];
      source_set = source_line[SET_W-1:0];
      writer[source] = (candidate[source*PAYLOAD_W+P_SRC+:3] != CODE_IG) ||
          candidate[source*PAYLOAD_W+P_WRITE];
      pipe_busy[source] = stage_blocks(t1_valid, t1_writer, t1_line, writer[source], source_line) ||
          stage_blocks(t2_valid, t2_writer, t2_line, writer[source], source_line) ||
          stage_blocks(t3_valid, t3_writer, t3_line, writer[source], source_line) ||
          stage_blocks(t4_valid, t4_writer, t4_line, writer[source], source_line) ||
          stage_blocks(wr_valid, wr_tag, wr_line, writer[source], source_line);
      queue_busy[source] = 1'b0;
      for (slot = 0; slot < BANKS * WQ_DEPTH; slot = slot + 1) begin
        if (slot_valid_all[slot] && (slot_set_all[slot*SET_W+:SET_W] == source_set) &&
            (writer[source] || slot_tag_all[slot])) begin
          queue_busy[source] = 1'b1;
          if (candidate_valid[source]) begin
            slot_needed_value[slot] = 1'b1;
          end
        end
      end
      lock_busy[source] = 1'b0;
      for (slot = 0; slot < LOCKS; slot = slot + 1) begin
        if (lock_valid[slot] && (lock_set[slot*SET_W+:SET_W] == source_set)) begin
          lock_busy[source] = 1'b1;
        end
      end
      reserved[source] = !writer[source] && (
          (lock_ready_valid && (lock_pass_set == source_set)) ||
          (fill_hold_valid && (fill_set == source_set)) ||
          (dt_hold_valid && (dt_set == source_set)) ||
          (mt_hold_valid && (mt_set == source_set)) ||
          (sc_hold_valid && (sc_set == source_set)) ||
          ((source == IG_YOUNG) && ig_old_reserves && (ig_old_set == source_set)));
      clear_pending[source] = 1'b0;
      for (slot = 0; slot < SC_DEPTH; slot = slot + 1) begin
        if (sc_valid_reg[slot] && (sc_line_reg[slot][SET_W-1:0] == source_set)) begin
          clear_pending[source] = 1'b1;
        end
      end
      eligible[source] = candidate_valid[source] && !pipe_busy[source] && !queue_busy[source] &&
          !reserved[source] && !wq_force[source_set[1:0]] && credit_ok[source_set[1:0]];
      if (writer[source] && (source != SRC_SC) && (source != SRC_RMW) && clear_pending[source]) begin
        eligible[source] = 1'b0;
      end
    end

    // The lock pass owns its set, data operations need room in the data bank,
    // a partial write needs a lock it may take at T4, and a read needs room
    // for the stash clear it may ask for
    for (source = SRC_FILL; source < CANDIDATES; source = source + 1) begin
      if (lock_busy[source]) begin
        eligible[source] = 1'b0;
      end
    end
    if (dt_bank_afull[candidate[SRC_FILL*PAYLOAD_W+P_LINE+:2]]) begin
      eligible[SRC_FILL] = 1'b0;
    end
    if (dt_bank_afull[candidate[SRC_MT*PAYLOAD_W+P_LINE+:2]] && !mt_inval) begin
      eligible[SRC_MT] = 1'b0;
    end
    if (dt_bank_afull[candidate[SRC_IG*PAYLOAD_W+P_LINE+:2]] ||
        (ig_partial && (locks_claimed >= LOCK_LIMIT)) ||
        (!ig_write && !sc_room)) begin
      eligible[SRC_IG] = 1'b0;
    end
    if (dt_bank_afull[candidate[IG_YOUNG*PAYLOAD_W+P_LINE+:2]] ||
        (ig_young_partial && (locks_claimed >= LOCK_LIMIT)) ||
        (!ig_young_write && !sc_room)) begin
      eligible[IG_YOUNG] = 1'b0;
    end
  end

  // The younger ingress request goes when the older cannot and belongs to
  // another ID slot, so requests of one ID still pass T0 in order. The write
  // bit is part of the slot.
  wire ig_other_slot = ig_young[IG_KEY_LSB+:`BLL_IDSLOT_W+1] != ig_hold[IG_KEY_LSB+:`BLL_IDSLOT_W+1];
  wire ig_young_ok = eligible[IG_YOUNG] && ig_other_slot;
  wire ig_pick_young = !eligible[SRC_IG] && ig_young_ok;
  wire ig_ok = eligible[SRC_IG] || ig_young_ok;

  // Lock passes, internal operations (stash clears first), ingress, fills. A fill that has been
  // eligible and lost four cycles goes ahead of the ingress, and so do all
  // fills while the fill queue is nearly full, unless the ingress has lost
  // three eligible cycles in a row.
  reg [1:0] ig_wait_reg;
  reg [2:0] fill_wait_reg;
  reg [SOURCES-1:0] grant_value;
  reg [PAYLOAD_W-1:0] grant_payload_value;
  integer pick;

  wire fill_first = fq_force ? (ig_wait_reg != SHARE_WAIT) : (fill_wait_reg == FILL_WAIT);

  always @(*) begin
    grant_value = {SOURCES{1'b0}};
    if (eligible[SRC_RMW]) begin
      grant_value[SRC_RMW] = 1'b1;
    end else if (eligible[SRC_SC]) begin
      grant_value[SRC_SC] = 1'b1;
    end else if (eligible[SRC_DT]) begin
      grant_value[SRC_DT] = 1'b1;
    end else if (eligible[SRC_MT]) begin
      grant_value[SRC_MT] = 1'b1;
    end else if (eligible[SRC_FILL] && fill_first) begin
      grant_value[SRC_FILL] = 1'b1;
    end else if (ig_ok) begin
      grant_value[SRC_IG] = 1'b1;
    end else if (eligible[SRC_FILL]) begin
      grant_value[SRC_FILL] = 1'b1;
    end
    grant_payload_value = {PAYLOAD_W{1'b0}};
    for (pick = 0; pick < SOURCES; pick = pick + 1) begin
      if (grant_value[pick] && !((pick == SRC_IG) && ig_pick_young)) begin
        grant_payload_value = grant_payload_value | candidate[pick*PAYLOAD_W+:PAYLOAD_W];
      end
    end
    if (grant_value[SRC_IG] && ig_pick_young) begin
      grant_payload_value = candidate[IG_YOUNG*PAYLOAD_W+:PAYLOAD_W];
    end
  end

  assign ig_old_grant = grant_value[SRC_IG] && !ig_pick_young;
  assign ig_young_grant = grant_value[SRC_IG] && ig_pick_young;

  assign grant = grant_value;
  wire any_grant = |grant_value;

  always @(posedge clk) begin
    if (!rst_n) begin
      ig_wait_reg <= 2'd0;
      fill_wait_reg <= 3'd0;
      lock_reserved_reg <= 4'd0;
    end else begin
      if (grant_value[SRC_IG]) begin
        ig_wait_reg <= 2'd0;
      end else if (ig_ok && (ig_wait_reg != SHARE_WAIT)) begin
        ig_wait_reg <= ig_wait_reg + 2'd1;
      end
      if (grant_value[SRC_FILL]) begin
        fill_wait_reg <= 3'd0;
      end else if (eligible[SRC_FILL] && (fill_wait_reg != FILL_WAIT)) begin
        fill_wait_reg <= fill_wait_reg + 3'd1;
      end
      lock_reserved_reg <= lock_reserved_reg +
          {3'd0, ig_old_grant && ig_partial || ig_young_grant && ig_young_partial} -
          {3'd0, lock_release};
    end
  end

  assign grant_valid   = any_grant;
  assign grant_payload = grant_payload_value;
  assign slot_needed   = slot_needed_value;

endmodule
