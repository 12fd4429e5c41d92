`include "bll_defs.vh"

// Decision stage (T4) of the tag pipeline. It picks the outcome for the
// request in T4, drives the MSHR and data operations, the counter, occupancy
// and error events, and builds the updated tag and replacement row. The
// per-ID refusal lists and the merges seen per line buffer live here, because
// only T4 reads and writes them.
module bll_tagpipe_decide #(
    parameter integer SET_W       = 11,
    parameter integer PARTID_W    = 5,
    parameter integer NUM_PARTIDS = 1 << PARTID_W
) (
    input wire clk,
    input wire rst_n,

    // request in T4
    input wire                     t4_valid,
    input wire [              2:0] t4_src,
    input wire [  `BLL_LINE_W-1:0] t4_line,
    input wire [     PARTID_W-1:0] t4_partid,
    input wire                     t4_write,
    input wire [`BLL_IDSLOT_W-1:0] t4_slot,
    input wire [   `BLL_SEQ_W-1:0] t4_seq,
    input wire [`BLL_HANDLE_W-1:0] t4_handle,
    input wire                     t4_partial,
    input wire                     t4_full_line,
    input wire [`BLL_LB_IDX_W-1:0] t4_lb,
    input wire                     t4_fill_dirty,
    input wire                     t4_fill_full,
    input wire                     t4_fill_err,
    input wire                     t4_rmw_bad,
    input wire [   `BLL_IOP_W-1:0] t4_op,
    input wire [   `BLL_WAY_W-1:0] t4_way,
    input wire                     t4_stash,
    input wire [              4:0] t4_stash_room,

    // set state and lookup results from T3
    input wire [`BLL_WAYS*`BLL_TAG_ENTRY_W-1:0] t4_entries,
    input wire [                          31:0] t4_rrpv,
    input wire                                  t4_hit,
    input wire [                `BLL_WAY_W-1:0] t4_hit_way,
    input wire [                 `BLL_WAYS-1:0] t4_own_mask,
    input wire [                 `BLL_WAYS-1:0] t4_over_ceiling_mask,
    input wire [                 `BLL_WAYS-1:0] t4_over_guarantee_mask,
    input wire                                  t4_own_only,
    input wire                                  t4_row_err,
    input wire                                  t4_err_fatal,
    input wire                                  t4_cam_lb_hit,
    input wire [             `BLL_LB_IDX_W-1:0] t4_cam_lb_idx,
    input wire                                  t4_cam_lb_closed,
    input wire                                  t4_cam_tgt_full,
    input wire                                  t4_cam_wrec_hit,
    input wire                                  t4_cam_wrec_full,

    // maintenance masks from T3 and the command's way
    input wire [ `BLL_WAYS-1:0] t4_action_mask,
    input wire [ `BLL_WAYS-1:0] t4_evict_blocked_mask,
    input wire                  t4_fill_in_scope,
    input wire                  t4_fill_way_scope,
    input wire [`BLL_WAY_W-1:0] t4_cmd_way,

    // MSHR levels in this cycle
    input wire [NUM_PARTIDS-1:0] mshr_alloc_ok,
    input wire [NUM_PARTIDS-1:0] mshr_wait_ok,
    input wire                   mshr_fq_ok,
    input wire                   mshr_wbb_ok,

    // reads refused an MSHR, and those refused only for a write record
    output reg mshr_refuse_valid,
    output reg mshr_refuse_record,

    // responses
    output reg                      rsp_valid,
    output reg  [   `BLL_RSP_W-1:0] rsp_code,
    output wire                     rsp_write,
    output wire [`BLL_HANDLE_W-1:0] rsp_handle,

    // MSHR operation
    output reg                      mop_valid,
    output reg  [   `BLL_MOP_W-1:0] mop_op,
    output reg  [`BLL_LB_IDX_W-1:0] mop_lb,
    output reg                      mop_stash,
    output reg                      mop_copy,
    output reg                      mop_installed,
    output reg                      mop_victim_dirty,
    output wire [   `BLL_WAY_W-1:0] victim_way,
    output wire [  `BLL_LINE_W-1:0] victim_line,
    output wire [     PARTID_W-1:0] victim_partid,

    // data operation
    output reg                  dop_valid,
    output reg [`BLL_DOP_W-1:0] dop_op,
    output reg [`BLL_WAY_W-1:0] dop_way,
    output reg [  PARTID_W-1:0] dop_partid,
    output reg                  dop_clean,

    // occupancy, counters and error log
    output reg                              occ_inc_valid,
    output reg                              occ_dec_valid,
    output reg  [             PARTID_W-1:0] occ_dec_partid,
    output wire [         `BLL_NUM_CNT-1:0] ev_valid,
    output wire [`BLL_NUM_CNT*PARTID_W-1:0] ev_partid,
    output wire                             err_valid,
    output wire [           `BLL_ERR_W-1:0] err_type,

    // stash counts and maintenance answer
    output reg                   stash_inc_valid,
    output wire [  PARTID_W-1:0] stash_inc_partid,
    output reg                   stash_dec_valid,
    output reg  [  PARTID_W-1:0] stash_dec_partid,
    output wire                  mt_rsp_valid,
    output wire                  mt_rsp_acted,
    output wire                  mt_rsp_more,
    output wire [`BLL_WAY_W-1:0] mt_rsp_next_way,
    output wire                  mt_rsp_retry,

    // row update and lock
    output wire                                  row_write,
    output reg                                   sc_push,
    output reg  [`BLL_WAYS*`BLL_TAG_ENTRY_W-1:0] entries_next,
    output reg  [                          31:0] rrpv_next,
    output reg                                   lock_alloc
);

  localparam integer ENTRY_W = `BLL_TAG_ENTRY_W;
  localparam integer TAG_W = `BLL_LINE_W - SET_W;
  localparam integer WAYS = `BLL_WAYS;
  localparam integer VALID_BIT = 30;
  localparam integer DIRTY_BIT = 29;
  localparam integer STASH_BIT = 28;
  localparam integer ORDER_DEPTH = `BLL_NUM_LOCKS + 1;
  localparam [2:0] SRC_RMW = 3'd0;
  localparam [2:0] SRC_FILL = 3'd1;
  localparam [2:0] SRC_DT = 3'd2;
  localparam [2:0] SRC_MT = 3'd3;
  localparam [2:0] SRC_IG = 3'd4;
  localparam [2:0] SRC_SC = 3'd5;

  wire [TAG_W-1:0] line_tag = t4_line[`BLL_LINE_W-1:SET_W];
  wire [SET_W-1:0] line_set = t4_line[SET_W-1:0];

  // Entries the decision looks at
  wire [ENTRY_W-1:0] hit_entry = t4_entries[t4_hit_way*ENTRY_W+:ENTRY_W];
  wire hit_dirty = hit_entry[DIRTY_BIT];
  wire hit_stashed = hit_entry[STASH_BIT];
  wire [PARTID_W-1:0] hit_owner = hit_entry[TAG_W+:PARTID_W];
  wire [ENTRY_W-1:0] way_entry = t4_entries[t4_way*ENTRY_W+:ENTRY_W];
  wire way_valid = way_entry[VALID_BIT];
  wire way_dirty = way_entry[DIRTY_BIT];
  wire way_stashed = way_entry[STASH_BIT];
  wire [PARTID_W-1:0] way_owner = way_entry[TAG_W+:PARTID_W];
  wire way_holds_line = way_valid && (way_entry[TAG_W-1:0] == line_tag);

  // Victim
  reg [WAYS-1:0] valid_mask;
  wire [`BLL_WAY_W-1:0] chosen_way;
  wire [31:0] fill_rrpv;
  wire victim_found;
  integer w;

  always @(*) begin
    for (w = 0; w < WAYS; w = w + 1) begin
      valid_mask[w] = t4_entries[w*ENTRY_W+VALID_BIT];
    end
  end

  bll_tagpipe_victim u_victim (
      .valid_mask(valid_mask),
      .own_mask(t4_own_mask),
      .over_ceiling_mask(t4_over_ceiling_mask),
      .over_guarantee_mask(t4_over_guarantee_mask),
      .own_only(t4_own_only),
      .rrpv_row(t4_rrpv),
      .found(victim_found),
      .way(chosen_way),
      .rrpv_next(fill_rrpv)
  );

  wire [ENTRY_W-1:0] victim_entry = t4_entries[chosen_way*ENTRY_W+:ENTRY_W];
  wire victim_valid = victim_entry[VALID_BIT];
  wire victim_stashed = victim_entry[STASH_BIT];
  wire [PARTID_W-1:0] victim_owner = victim_entry[TAG_W+:PARTID_W];

  // Maintenance pick
  reg [WAYS-1:0] dirty_mask;
  wire mt_found;
  wire [`BLL_WAY_W-1:0] mt_way;
  wire mt_write_back;
  wire mt_invalidate;
  wire mt_retry;
  wire mt_more;
  wire [`BLL_WAY_W-1:0] mt_next_way;

  always @(*) begin
    for (w = 0; w < WAYS; w = w + 1) begin
      dirty_mask[w] = t4_entries[w*ENTRY_W+DIRTY_BIT];
    end
  end

  bll_tagpipe_mtpick u_mtpick (
      .op(t4_op),
      .first_way(t4_way),
      .action_mask(t4_action_mask),
      .dirty_mask(dirty_mask),
      .evict_blocked_mask(t4_evict_blocked_mask),
      .rrpv_row(t4_rrpv),
      .wbb_ok(mshr_wbb_ok),
      .found(mt_found),
      .way(mt_way),
      .write_back(mt_write_back),
      .invalidate(mt_invalidate),
      .retry(mt_retry),
      .more(mt_more),
      .next_way(mt_next_way)
  );

  wire mt_src = (t4_src == SRC_MT);
  wire mt_acted = t4_valid && mt_src && mt_found && !mt_retry;
  wire [ENTRY_W-1:0] mt_entry = t4_entries[mt_way*ENTRY_W+:ENTRY_W];
  wire [PARTID_W-1:0] mt_owner = mt_entry[TAG_W+:PARTID_W];

  assign victim_way = mt_src ? mt_way : chosen_way;
  assign victim_line = {mt_src ? mt_entry[TAG_W-1:0] : victim_entry[TAG_W-1:0], line_set};
  assign victim_partid = mt_src ? mt_owner : victim_owner;

  assign mt_rsp_valid = t4_valid && mt_src;
  assign mt_rsp_acted = mt_acted;
  assign mt_rsp_more = mt_more;
  assign mt_rsp_next_way = mt_next_way;
  assign mt_rsp_retry = mt_retry;

  // Stash room after our own last two decisions, which the flags do not know
  reg [1:0] inc_seen_reg;
  reg [1:0] dec_seen_reg;
  reg [PARTID_W-1:0] inc_partid_reg[0:1];
  reg [PARTID_W-1:0] dec_partid_reg[0:1];
  wire [2:0] recent_up = {2'd0, inc_seen_reg[0] && (inc_partid_reg[0] == t4_partid)} +
      {2'd0, inc_seen_reg[1] && (inc_partid_reg[1] == t4_partid)};
  wire [2:0] recent_down = {2'd0, dec_seen_reg[0] && (dec_partid_reg[0] == t4_partid)} +
      {2'd0, dec_seen_reg[1] && (dec_partid_reg[1] == t4_partid)};
  wire [2:0] room_index = 3'd2 + recent_up - recent_down;
  wire stash_room_ok = t4_stash_room[room_index];
  wire stash_alloc = t4_stash && t4_full_line && stash_room_ok;

  // A whole-line write miss is installed, so it waits for a fill-queue entry
  wire line_alloc = t4_full_line && (stash_alloc || !t4_stash);

  // A fill in the scope of a running command installs nothing
  wire scope_bypass = t4_fill_in_scope || (t4_fill_way_scope && (chosen_way == t4_cmd_way));

  // Refusal lists and merged line buffers
  wire order_refused;
  reg [`BLL_NUM_LB-1:0] merged_dirty_reg;
  reg [`BLL_NUM_LB-1:0] merged_full_reg;

  wire fill_dirty = t4_fill_dirty || merged_dirty_reg[t4_lb];
  wire fill_full = t4_fill_full || merged_full_reg[t4_lb];

  reg refuse;
  reg accept;
  reg retry_block;
  reg merge_note;
  reg merge_clear;
  reg ev_read_hit;
  reg ev_read_miss;
  reg ev_write_hit;
  reg ev_write_miss;
  reg ev_fill;
  reg ev_bypass;
  reg ev_evicted;
  reg ev_stash_hit;
  reg ev_stash_unread;
  reg ev_stash_fallback;
  reg [PARTID_W-1:0] unread_partid;

  assign rsp_write  = t4_write;
  assign rsp_handle = t4_handle;

  // Decision
  always @(*) begin
    rsp_valid = 1'b0;
    rsp_code = `BLL_RSP_ACCEPT;
    mshr_refuse_valid = 1'b0;
    mshr_refuse_record = 1'b0;
    mop_valid = 1'b0;
    mop_op = `BLL_MOP_ALLOC_READ;
    mop_lb = t4_cam_lb_idx;
    mop_stash = 1'b0;
    mop_copy = 1'b0;
    mop_installed = 1'b0;
    mop_victim_dirty = 1'b0;
    dop_valid = 1'b0;
    dop_op = `BLL_DOP_READ;
    dop_way = t4_hit_way;
    dop_partid = hit_owner;
    dop_clean = !hit_dirty;
    occ_inc_valid = 1'b0;
    occ_dec_valid = 1'b0;
    occ_dec_partid = way_owner;
    entries_next = t4_entries;
    rrpv_next = t4_rrpv;
    refuse = 1'b0;
    accept = 1'b0;
    retry_block = 1'b0;
    merge_note = 1'b0;
    merge_clear = 1'b0;
    lock_alloc = 1'b0;
    sc_push = 1'b0;
    ev_read_hit = 1'b0;
    ev_read_miss = 1'b0;
    ev_write_hit = 1'b0;
    ev_write_miss = 1'b0;
    ev_fill = 1'b0;
    ev_bypass = 1'b0;
    ev_evicted = 1'b0;
    ev_stash_hit = 1'b0;
    ev_stash_unread = 1'b0;
    ev_stash_fallback = 1'b0;
    unread_partid = way_owner;
    stash_inc_valid = 1'b0;
    stash_dec_valid = 1'b0;
    stash_dec_partid = way_owner;

    if (t4_valid) begin
      case (t4_src)
        SRC_IG: begin
          rsp_valid = 1'b1;
          if (order_refused) begin
            refuse   = 1'b1;
            rsp_code = `BLL_RSP_NACK_ORDER;
          end else if (t4_hit) begin
            // hit
            accept = 1'b1;
            dop_valid = 1'b1;
            rrpv_next[2*t4_hit_way+:2] = 2'd0;
            if (!t4_write) begin
              // Another read of the set may already carry this tag row, so
              // the mark is cleared by a tag writer of its own
              ev_read_hit = 1'b1;
              sc_push = hit_stashed;
            end else begin
              dop_op = `BLL_DOP_WRITE;
              ev_write_hit = 1'b1;
              if (!t4_partial) begin
                entries_next[t4_hit_way*ENTRY_W+DIRTY_BIT] = 1'b1;
              end else begin
                rsp_code   = `BLL_RSP_ACCEPT_LATE;
                lock_alloc = !hit_dirty;
              end
            end
          end else if (t4_cam_lb_hit && t4_cam_lb_closed) begin
            refuse   = 1'b1;
            rsp_code = `BLL_RSP_NACK_LINE;
          end else if (!t4_write) begin
            // read miss
            if (t4_cam_lb_hit && t4_cam_tgt_full) begin
              refuse   = 1'b1;
              rsp_code = `BLL_RSP_NACK_TGT;
            end else if (t4_cam_lb_hit) begin
              accept = 1'b1;
              mop_valid = 1'b1;
              mop_op = `BLL_MOP_ADD_READ;
              ev_read_miss = 1'b1;
            end else if (mshr_alloc_ok[t4_partid]) begin
              accept = 1'b1;
              mop_valid = 1'b1;
              mop_op = `BLL_MOP_ALLOC_READ;
              mop_copy = t4_cam_wrec_hit && t4_cam_wrec_full;
              ev_read_miss = 1'b1;
            end else if (mshr_wait_ok[t4_partid] && !t4_cam_wrec_hit) begin
              // A miss that would wait for a write record is not queued
              accept = 1'b1;
              mop_valid = 1'b1;
              mop_op = `BLL_MOP_ALLOC_WAIT;
              ev_read_miss = 1'b1;
            end else begin
              refuse = 1'b1;
              rsp_code = `BLL_RSP_NACK_MSHR;
              mshr_refuse_valid = 1'b1;
              mshr_refuse_record = mshr_wait_ok[t4_partid];
            end
          end else begin
            // write miss
            if (t4_cam_lb_hit) begin
              accept = 1'b1;
              mop_valid = 1'b1;
              mop_op = `BLL_MOP_MERGE_WRITE;
              merge_note = 1'b1;
              ev_write_miss = 1'b1;
            end else if (line_alloc && !mshr_fq_ok) begin
              refuse   = 1'b1;
              rsp_code = `BLL_RSP_NACK_MSHR;
            end else if (line_alloc) begin
              accept = 1'b1;
              mop_valid = 1'b1;
              mop_op = `BLL_MOP_ALLOC_LINE;
              mop_stash = stash_alloc;
              stash_inc_valid = stash_alloc;
              ev_write_miss = 1'b1;
            end else if (mshr_wbb_ok) begin
              accept = 1'b1;
              mop_valid = 1'b1;
              mop_op = `BLL_MOP_WRITE_THRU;
              ev_write_miss = 1'b1;
              ev_stash_fallback = t4_stash;
            end else begin
              refuse   = 1'b1;
              rsp_code = `BLL_RSP_NACK_WBB;
            end
          end
        end

        SRC_FILL: begin
          mop_valid = 1'b1;
          mop_op = `BLL_MOP_FILL_DONE;
          mop_lb = t4_lb;
          merge_clear = 1'b1;
          if (!t4_fill_err || fill_full) begin
            if (victim_found && !scope_bypass) begin
              mop_installed = 1'b1;
              mop_victim_dirty = victim_valid && victim_entry[DIRTY_BIT];
              dop_valid = 1'b1;
              dop_op = `BLL_DOP_FILL;
              dop_way = chosen_way;
              dop_partid = t4_partid;
              entries_next[chosen_way*ENTRY_W+:ENTRY_W] = {
                1'b1, fill_dirty || t4_fill_err, t4_stash, t4_partid, line_tag
              };
              rrpv_next = fill_rrpv;
              occ_inc_valid = 1'b1;
              occ_dec_valid = victim_valid;
              occ_dec_partid = victim_owner;
              ev_fill = 1'b1;
              ev_evicted = victim_valid;
              if (victim_valid && victim_stashed) begin
                ev_stash_unread = 1'b1;
                unread_partid = victim_owner;
                stash_dec_valid = 1'b1;
                stash_dec_partid = victim_owner;
              end
            end else begin
              ev_bypass = 1'b1;
            end
          end
          // a stash fill that installs nothing gives its count back
          if (t4_stash && !mop_installed) begin
            stash_dec_valid  = 1'b1;
            stash_dec_partid = t4_partid;
          end
        end

        SRC_DT: begin
          // ECC_INVAL answers its read, the scrub's invalidation answers nothing
          rsp_valid = (t4_op == `BLL_IOP_ECC_INVAL);
          rsp_code  = `BLL_RSP_RETRY;
          if (way_holds_line && !way_dirty) begin
            entries_next[t4_way*ENTRY_W+:ENTRY_W] = {ENTRY_W{1'b0}};
            occ_dec_valid = 1'b1;
            if (way_stashed) begin
              ev_stash_unread = 1'b1;
              stash_dec_valid = 1'b1;
            end
          end
        end

        SRC_MT: begin
          if (mt_acted) begin
            if (t4_op == `BLL_IOP_SCRUB) begin
              dop_valid = 1'b1;
              dop_op = `BLL_DOP_SCRUB;
              dop_way = mt_way;
              dop_partid = mt_owner;
              dop_clean = !mt_entry[DIRTY_BIT];
            end else begin
              if (mt_write_back) begin
                mop_valid = 1'b1;
                mop_op = `BLL_MOP_EVICT;
                dop_valid = 1'b1;
                dop_op = `BLL_DOP_EVICT;
                dop_way = mt_way;
                dop_partid = mt_owner;
              end
              if (mt_invalidate) begin
                entries_next[mt_way*ENTRY_W+:ENTRY_W] = {ENTRY_W{1'b0}};
                occ_dec_valid = 1'b1;
                occ_dec_partid = mt_owner;
                if (mt_entry[STASH_BIT]) begin
                  ev_stash_unread = 1'b1;
                  unread_partid = mt_owner;
                  stash_dec_valid = 1'b1;
                  stash_dec_partid = mt_owner;
                end
              end else begin
                entries_next[mt_way*ENTRY_W+DIRTY_BIT] = 1'b0;
              end
            end
          end
        end

        SRC_SC: begin
          if (way_holds_line && way_stashed) begin
            entries_next[t4_way*ENTRY_W+STASH_BIT] = 1'b0;
            ev_stash_hit = 1'b1;
            stash_dec_valid = 1'b1;
          end
        end

        SRC_RMW: begin
          if (!t4_rmw_bad) begin
            if (way_valid) begin
              entries_next[t4_way*ENTRY_W+DIRTY_BIT] = 1'b1;
            end
          end else begin
            rsp_valid   = 1'b1;
            rsp_code    = `BLL_RSP_RETRY;
            retry_block = 1'b1;
            if (way_valid) begin
              entries_next[t4_way*ENTRY_W+:ENTRY_W] = {ENTRY_W{1'b0}};
              occ_dec_valid = 1'b1;
              if (way_stashed) begin
                ev_stash_unread = 1'b1;
                stash_dec_valid = 1'b1;
              end
            end
          end
        end

        default: begin
        end
      endcase
    end
  end

  // Refusal lists
  wire order_request = t4_valid && (t4_src == SRC_IG);

  bll_tagpipe_order #(
      .SLOT_W(`BLL_IDSLOT_W),
      .SEQ_W (`BLL_SEQ_W),
      .DEPTH (ORDER_DEPTH)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .request(order_request),
      .write(t4_write),
      .slot(t4_slot),
      .seq(t4_seq),
      .refused(order_refused),
      .refuse(refuse),
      .retry(retry_block),
      .accepted(accept)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      merged_dirty_reg <= {`BLL_NUM_LB{1'b0}};
      merged_full_reg  <= {`BLL_NUM_LB{1'b0}};
    end else begin
      if (merge_note) begin
        merged_dirty_reg[t4_cam_lb_idx] <= 1'b1;
        if (t4_full_line) begin
          merged_full_reg[t4_cam_lb_idx] <= 1'b1;
        end
      end
      if (merge_clear) begin
        merged_dirty_reg[t4_lb] <= 1'b0;
        merged_full_reg[t4_lb]  <= 1'b0;
      end
    end
  end

  // Stash count changes of the last two decisions
  always @(posedge clk) begin
    if (!rst_n) begin
      inc_seen_reg <= 2'b00;
      dec_seen_reg <= 2'b00;
    end else begin
      inc_seen_reg <= {inc_seen_reg[0], stash_inc_valid};
      dec_seen_reg <= {dec_seen_reg[0], stash_dec_valid};
    end
  end

  always @(posedge clk) begin
    inc_partid_reg[0] <= t4_partid;
    inc_partid_reg[1] <= inc_partid_reg[0];
    dec_partid_reg[0] <= stash_dec_partid;
    dec_partid_reg[1] <= dec_partid_reg[0];
  end

  assign stash_inc_partid = t4_partid;

  // Counter events
  reg [`BLL_NUM_CNT-1:0] event_mask;
  reg [`BLL_NUM_CNT*PARTID_W-1:0] event_partid;
  integer counter;

  always @(*) begin
    event_mask = {`BLL_NUM_CNT{1'b0}};
    event_mask[`BLL_CNT_READ_HIT] = ev_read_hit;
    event_mask[`BLL_CNT_READ_MISS] = ev_read_miss;
    event_mask[`BLL_CNT_WRITE_HIT] = ev_write_hit;
    event_mask[`BLL_CNT_WRITE_MISS] = ev_write_miss;
    event_mask[`BLL_CNT_FILL] = ev_fill;
    event_mask[`BLL_CNT_BYPASS] = ev_bypass;
    event_mask[`BLL_CNT_NACK] = refuse;
    event_mask[`BLL_CNT_EVICTED] = ev_evicted;
    event_mask[`BLL_CNT_STASH_HIT] = ev_stash_hit;
    event_mask[`BLL_CNT_STASH_UNREAD] = ev_stash_unread;
    event_mask[`BLL_CNT_STASH_FALLBACK] = ev_stash_fallback;
    for (counter = 0; counter < `BLL_NUM_CNT; counter = counter + 1) begin
      event_partid[counter*PARTID_W+:PARTID_W] = t4_partid;
    end
    event_partid[`BLL_CNT_EVICTED*PARTID_W+:PARTID_W] = victim_owner;
    event_partid[`BLL_CNT_STASH_HIT*PARTID_W+:PARTID_W] = way_owner;
    event_partid[`BLL_CNT_STASH_UNREAD*PARTID_W+:PARTID_W] = unread_partid;
  end

  assign ev_valid = event_mask;
  assign ev_partid = event_partid;

  // Error log and row write
  assign err_valid = t4_valid && t4_row_err;
  assign err_type = t4_err_fatal ? `BLL_ERR_TAG_FATAL : `BLL_ERR_TAG_CORR;
  assign row_write = t4_valid && (t4_row_err || (entries_next != t4_entries) ||
      (rrpv_next != t4_rrpv));

endmodule
