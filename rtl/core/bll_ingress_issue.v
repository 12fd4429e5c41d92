`include "bll_defs.vh"

// Issue side of the ingress. Every ROB and write-buffer entry has an issue
// state, and every ID slot a pointer to its oldest entry still to be issued,
// mirrored by an at-pointer flag in each entry. The T4 answer is registered
// before it touches any of this. Each cycle the PARTID level names a PARTID,
// the entry level picks one of its entries at their pointers into the pick
// register, and the request register takes the pick or a fresh read from the
// AR skid head.
module bll_ingress_issue #(
    parameter integer PARTID_W    = 5,
    parameter integer NUM_PARTIDS = 1 << PARTID_W
) (
    input wire clk,
    input wire rst_n,

    // read entries
    input  wire                                   rd_alloc_valid,
    input  wire [             `BLL_ROB_IDX_W-1:0] rd_alloc_index,
    input  wire [              `BLL_IDSLOT_W-1:0] rd_alloc_slot,
    input  wire [                   PARTID_W-1:0] rd_alloc_partid,
    input  wire                                   rd_alloc_issue,
    input  wire [`BLL_NUM_ROB*`BLL_ROB_IDX_W-1:0] rd_entry_next,
    input  wire [               `BLL_NUM_ROB-1:0] rd_entry_has_next,
    input  wire                                   rd_release_valid,
    input  wire [             `BLL_ROB_IDX_W-1:0] rd_release_index,
    output wire                                   rd_fetch_valid,
    output wire [             `BLL_ROB_IDX_W-1:0] rd_fetch_index,
    output wire                                   rd_fetch_new,
    output wire                                   rd_fresh_hold,
    input  wire                                   rd_throttle,

    // write entries
    input  wire                                     wr_alloc_valid,
    input  wire [              `BLL_WBUF_IDX_W-1:0] wr_alloc_index,
    input  wire [                `BLL_IDSLOT_W-1:0] wr_alloc_slot,
    input  wire [                     PARTID_W-1:0] wr_alloc_partid,
    input  wire                                     wr_alloc_issue,
    input  wire                                     wr_ready_valid,
    input  wire [              `BLL_WBUF_IDX_W-1:0] wr_ready_index,
    input  wire                                     wr_ready_issue,
    input  wire [`BLL_NUM_WBUF*`BLL_WBUF_IDX_W-1:0] wr_entry_next,
    input  wire [                `BLL_NUM_WBUF-1:0] wr_entry_has_next,
    input  wire                                     wr_release_valid,
    input  wire [              `BLL_WBUF_IDX_W-1:0] wr_release_index,
    output wire                                     wr_fetch_valid,
    output wire [              `BLL_WBUF_IDX_W-1:0] wr_fetch_index,

    // tagpipe
    output wire                     ig_req_valid,
    input  wire                     ig_req_ready,
    output wire                     ig_req_write,
    output wire [     PARTID_W-1:0] ig_req_partid,
    output wire [`BLL_IDSLOT_W-1:0] ig_req_slot,
    output wire [   `BLL_SEQ_W-1:0] ig_req_seq,
    output wire [`BLL_HANDLE_W-1:0] ig_req_handle,
    input  wire                     tp_rsp_valid,
    input  wire                     tp_rsp_write,
    input  wire [`BLL_HANDLE_W-1:0] tp_rsp_handle,
    input  wire [   `BLL_RSP_W-1:0] tp_rsp_code,

    // resource levels
    input wire [  NUM_PARTIDS-1:0] mshr_alloc_ok,
    input wire [  NUM_PARTIDS-1:0] mshr_wait_ok,
    input wire [NUM_PARTIDS*3-1:0] mshr_alloc_avail,
    input wire                     mshr_fq_ok,
    input wire                     mshr_wbb_ok,
    input wire                     mshr_line_event
);

  localparam integer NumRob = `BLL_NUM_ROB;
  localparam integer NumWbuf = `BLL_NUM_WBUF;
  localparam integer NumEntries = NumRob + NumWbuf;
  localparam integer EntryW = 8;
  localparam integer RobW = `BLL_ROB_IDX_W;
  localparam integer WbufW = `BLL_WBUF_IDX_W;
  localparam integer SlotW = `BLL_IDSLOT_W;
  localparam integer NumKeys = 2 * `BLL_NUM_IDSLOT;
  localparam integer KeyW = SlotW + 1;
  localparam integer SeqW = `BLL_SEQ_W;
  localparam integer RspW = `BLL_RSP_W;
  localparam integer NumWakes = 7;
  localparam [EntryW-1:0] WriteBase = NumRob[EntryW-1:0];
  localparam [NumEntries-1:0] EntryOne = {{(NumEntries - 1) {1'b0}}, 1'b1};

  // Issue states
  localparam [2:0] StateIdle = 3'd0;
  localparam [2:0] StateData = 3'd1;
  localparam [2:0] StateReady = 3'd2;
  localparam [2:0] StateFlight = 3'd3;
  localparam [2:0] StateParked = 3'd4;
  localparam [2:0] StateDone = 3'd5;

  // Count classes of bll_ingress_partids
  localparam integer ClassReady = 0;
  localparam integer ClassMshr = 1;
  localparam integer ClassFill = 2;
  localparam integer ClassWbb = 3;
  localparam integer ClassLine = 4;
  localparam integer ClassOrder = 5;

  // Parked NACK_TGT and NACK_LINE requests retry after two ticks of a
  // 16-cycle timer, 17 to 32 cycles after parking, if no fill-queue event
  // woke them earlier.
  localparam [1:0] BackoffTicks = 2'd2;
  localparam [2:0] StarveLimit = 3'd4;

  // Entry fields, one slice per entry
  wire [NumEntries*3-1:0] state_flat;
  wire [NumEntries*PARTID_W-1:0] partid_flat;
  wire [NumEntries*KeyW-1:0] key_flat;
  wire [NumEntries*SeqW-1:0] seq_flat;
  wire [NumEntries-1:0] at_ptr;
  wire [NumEntries-1:0] at_ptr_next;

  // Slot pointers
  reg [NumKeys-1:0] ptr_valid_reg;
  reg [EntryW-1:0] ptr_entry_reg[0:NumKeys-1];
  reg [SeqW-1:0] ptr_seq_reg[0:NumKeys-1];
  reg [SeqW-1:0] next_seq_reg[0:NumKeys-1];

  function [EntryW-1:0] next_entry;
    input [EntryW-1:0] index;
    begin
      if (index[EntryW-1]) begin
        next_entry = WriteBase + {3'd0, wr_entry_next[index[WbufW-1:0]*WbufW+:WbufW]};
      end else begin
        next_entry = {1'b0, rd_entry_next[index[RobW-1:0]*RobW+:RobW]};
      end
    end
  endfunction

  function has_next_entry;
    input [EntryW-1:0] index;
    begin
      if (index[EntryW-1]) begin
        has_next_entry = wr_entry_has_next[index[WbufW-1:0]];
      end else begin
        has_next_entry = rd_entry_has_next[index[RobW-1:0]];
      end
    end
  endfunction

  // Answer register
  reg rsp_valid_reg;
  reg rsp_write_reg;
  reg [`BLL_HANDLE_W-1:0] rsp_handle_reg;
  reg [RspW-1:0] rsp_code_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg <= 1'b0;
    end else begin
      rsp_valid_reg <= tp_rsp_valid;
    end
  end

  always @(posedge clk) begin
    rsp_write_reg  <= tp_rsp_write;
    rsp_handle_reg <= tp_rsp_handle;
    rsp_code_reg   <= tp_rsp_code;
  end

  wire [EntryW-1:0] rsp_entry = rsp_write_reg ? WriteBase + {3'd0, rsp_handle_reg[WbufW-1:0]} :
      {1'b0, rsp_handle_reg};
  wire rsp_accept = rsp_valid_reg &&
      ((rsp_code_reg == `BLL_RSP_ACCEPT) || (rsp_code_reg == `BLL_RSP_ACCEPT_LATE));
  wire rsp_park = rsp_valid_reg && !rsp_accept;
  wire [KeyW-1:0] rsp_key = key_flat[rsp_entry*KeyW+:KeyW];
  wire [SeqW-1:0] rsp_seq = seq_flat[rsp_entry*SeqW+:SeqW];
  wire [PARTID_W-1:0] rsp_partid = partid_flat[rsp_entry*PARTID_W+:PARTID_W];
  wire [2:0] rsp_state = state_flat[rsp_entry*3+:3];

  // A RETRY after ACCEPT or ACCEPT_LATE answers a request that has already
  // been counted out, so only answers to entries in flight count.
  wire rsp_in_flight = rsp_valid_reg && (rsp_state == StateFlight);

  reg [5:0] rsp_class;
  always @(*) begin
    rsp_class = 6'd0;
    case (rsp_code_reg)
      `BLL_RSP_NACK_MSHR: rsp_class[rsp_write_reg?ClassFill : ClassMshr] = 1'b1;
      `BLL_RSP_NACK_WBB: rsp_class[ClassWbb] = 1'b1;
      `BLL_RSP_NACK_TGT, `BLL_RSP_NACK_LINE: rsp_class[ClassLine] = 1'b1;
      default: rsp_class[ClassOrder] = 1'b1;
    endcase
  end

  // Line events and the back-off timer. An event up to one cycle before the
  // answer counts for it, because it can fall between the T4 decision and the
  // registered answer.
  reg line_event_reg;
  reg line_event_old_reg;
  reg [3:0] timer_reg;
  reg throttle_old_reg;
  wire tick = (timer_reg == 4'hf);
  wire line_event_recent = mshr_line_event || line_event_reg || line_event_old_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      line_event_reg <= 1'b0;
      line_event_old_reg <= 1'b0;
      timer_reg <= 4'd0;
      throttle_old_reg <= 1'b0;
    end else begin
      line_event_reg <= mshr_line_event;
      line_event_old_reg <= line_event_reg;
      timer_reg <= timer_reg + 4'd1;
      throttle_old_reg <= rd_throttle;
    end
  end

  // Pick register
  reg pick_valid_reg;
  reg pick_first_reg;
  reg [EntryW-1:0] pick_entry_reg;
  reg [PARTID_W-1:0] pick_partid_reg;
  reg [5:0] pick_class_reg;

  // PARTID level
  wire named_valid;
  wire [PARTID_W-1:0] named_partid;
  wire named_credit;
  wire named_held;
  wire head_held;
  wire head_quiet;
  wire pick_open;
  wire pick_fire;
  wire name_empty;
  wire [5:0] pick_class;
  wire fast_fire;
  wire [NumWakes-1:0] wake_valid;
  wire [NumWakes*PARTID_W-1:0] wake_partid;
  wire [EntryW-1:0] wr_ready_entry = WriteBase + {3'd0, wr_ready_index};
  wire [PARTID_W-1:0] wr_ready_partid = partid_flat[wr_ready_entry*PARTID_W+:PARTID_W];

  bll_ingress_partids #(
      .PARTID_W   (PARTID_W),
      .NUM_PARTIDS(NUM_PARTIDS),
      .NUM_WAKES  (NumWakes)
  ) u_partids (
      .clk               (clk),
      .rst_n             (rst_n),
      .read_ready_valid  (rd_alloc_valid && rd_alloc_issue && !fast_fire),
      .read_ready_partid (rd_alloc_partid),
      .write_ready_valid (wr_ready_valid && wr_ready_issue),
      .write_ready_partid(wr_ready_partid),
      .park_valid        (rsp_park),
      .park_partid       (rsp_partid),
      .park_class        (rsp_class),
      .picked_valid      (pick_first_reg),
      .picked_partid     (pick_partid_reg),
      .picked_class      (pick_class_reg),
      .pick_valid        (pick_fire),
      .fast_valid        (fast_fire),
      .fast_partid       (rd_alloc_partid),
      .answer_valid      (rsp_in_flight),
      .answer_partid     (rsp_partid),
      .wake_valid        (wake_valid),
      .wake_partid       (wake_partid),
      .line_wake         (mshr_line_event || tick),
      .throttle_end      (throttle_old_reg && !rd_throttle),
      .mshr_alloc_ok     (mshr_alloc_ok),
      .mshr_wait_ok      (mshr_wait_ok),
      .mshr_alloc_avail  (mshr_alloc_avail),
      .mshr_fq_ok        (mshr_fq_ok),
      .mshr_wbb_ok       (mshr_wbb_ok),
      .name_open         (pick_open),
      .name_empty        (name_empty),
      .named_valid       (named_valid),
      .named_partid      (named_partid),
      .named_credit      (named_credit),
      .named_held        (named_held),
      .head_partid       (rd_alloc_partid),
      .head_held         (head_held),
      .head_quiet        (head_quiet)
  );

  // Pick register
  wire pick_move;
  wire pick_write = pick_entry_reg[EntryW-1];
  wire [KeyW-1:0] pick_key = key_flat[pick_entry_reg*KeyW+:KeyW];
  wire [SeqW-1:0] pick_seq = seq_flat[pick_entry_reg*SeqW+:SeqW];

  // Entry events
  wire [EntryW-1:0] rd_alloc_entry = {1'b0, rd_alloc_index};
  wire [EntryW-1:0] wr_alloc_entry = WriteBase + {3'd0, wr_alloc_index};
  wire [EntryW-1:0] rd_release_entry = {1'b0, rd_release_index};
  wire [EntryW-1:0] wr_release_entry = WriteBase + {3'd0, wr_release_index};
  wire [NumEntries-1:0] pick_grant;
  wire [EntryW-1:0] pick_index;
  wire [NumEntries-1:0] rsp_hits = rsp_valid_reg ? EntryOne << rsp_entry : {NumEntries{1'b0}};
  wire [NumEntries-1:0] fast_hits = fast_fire ? EntryOne << rd_alloc_entry : {NumEntries{1'b0}};
  wire [NumEntries-1:0] pick_hits = pick_fire ? pick_grant : {NumEntries{1'b0}};
  wire [NumEntries-1:0] rd_alloc_hits = (rd_alloc_valid && !fast_fire) ? EntryOne << rd_alloc_entry :
      {NumEntries{1'b0}};
  wire [NumEntries-1:0] wr_alloc_hits = wr_alloc_valid ? EntryOne << wr_alloc_entry :
      {NumEntries{1'b0}};
  wire [NumEntries-1:0] wr_ready_hits = wr_ready_valid ? EntryOne << wr_ready_entry :
      {NumEntries{1'b0}};
  wire [NumEntries-1:0] release_hits =
      (rd_release_valid ? EntryOne << rd_release_entry : {NumEntries{1'b0}}) |
      (wr_release_valid ? EntryOne << wr_release_entry : {NumEntries{1'b0}});

  wire [SeqW-1:0] rd_alloc_seq = next_seq_reg[{1'b0, rd_alloc_slot}];
  wire [SeqW-1:0] wr_alloc_seq = next_seq_reg[{1'b1, wr_alloc_slot}];

  // Entries, with their candidate bits for the named PARTID
  wire [NumEntries-1:0] retry_candidate;
  wire [NumEntries-1:0] new_candidate;
  wire [NumEntries-1:0] done_at_ptr;
  wire [NumEntries*6-1:0] entry_class;

  genvar index;
  generate
    for (index = 0; index < NumEntries; index = index + 1) begin : g_entry
      localparam IsWrite = (index >= NumRob);

      reg [2:0] state_reg;
      reg [RspW-1:0] reason_reg;
      reg [PARTID_W-1:0] partid_reg;
      reg [KeyW-1:0] key_reg;
      reg [SeqW-1:0] seq_reg;
      reg [1:0] ticks_reg;
      reg event_reg;
      reg at_ptr_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          state_reg  <= StateIdle;
          ticks_reg  <= 2'd0;
          event_reg  <= 1'b0;
          at_ptr_reg <= 1'b0;
        end else begin
          at_ptr_reg <= at_ptr_next[index];
          if ((state_reg == StateParked) && tick && (ticks_reg != BackoffTicks)) begin
            ticks_reg <= ticks_reg + 2'd1;
          end
          if (mshr_line_event) begin
            event_reg <= 1'b1;
          end
          if (rsp_hits[index]) begin
            if (rsp_accept) begin
              state_reg <= StateDone;
            end else begin
              state_reg <= StateParked;
              ticks_reg <= 2'd0;
              event_reg <= line_event_recent;
            end
          end
          if (pick_hits[index] || fast_hits[index]) begin
            state_reg <= StateFlight;
          end
          if (wr_ready_hits[index]) begin
            state_reg <= wr_ready_issue ? StateReady : StateDone;
          end
          if (release_hits[index]) begin
            state_reg <= StateIdle;
          end
          if (rd_alloc_hits[index]) begin
            state_reg <= rd_alloc_issue ? StateReady : StateDone;
          end
          if (wr_alloc_hits[index]) begin
            state_reg <= wr_alloc_issue ? StateData : StateDone;
          end
        end
      end

      always @(posedge clk) begin
        if (rsp_hits[index] && !rsp_accept) begin
          reason_reg <= rsp_code_reg;
        end
        if (rd_alloc_hits[index] || fast_hits[index]) begin
          partid_reg <= rd_alloc_partid;
          key_reg <= {1'b0, rd_alloc_slot};
          seq_reg <= rd_alloc_seq;
        end
        if (wr_alloc_hits[index]) begin
          partid_reg <= wr_alloc_partid;
          key_reg <= {1'b1, wr_alloc_slot};
          seq_reg <= wr_alloc_seq;
        end
      end

      // Wake-up levels. MSHR credit is that of the named PARTID, which is the
      // only one whose entries can be candidates. A line event wakes from
      // event_reg in the next cycle, which keeps the port out of the entry
      // round-robin.
      reg awake;
      always @(*) begin
        case (reason_reg)
          `BLL_RSP_NACK_MSHR: awake = IsWrite ? mshr_fq_ok : named_credit;
          `BLL_RSP_NACK_TGT, `BLL_RSP_NACK_LINE: awake = event_reg || (ticks_reg == BackoffTicks);
          `BLL_RSP_NACK_WBB: awake = mshr_wbb_ok;
          default: awake = 1'b1;
        endcase
      end

      wire mine = named_valid && (partid_reg == named_partid);
      wire parked = (state_reg == StateParked);
      wire ready = (state_reg == StateReady);

      assign retry_candidate[index] = mine && at_ptr_reg && parked && awake;
      assign new_candidate[index] = mine && at_ptr_reg && ready && !named_held &&
          !(!IsWrite && rd_throttle);
      assign done_at_ptr[index] = at_ptr_reg && (state_reg == StateDone);

      // Count class the entry leaves when it is picked
      assign entry_class[index*6+ClassReady] = ready;
      assign entry_class[index*6+ClassMshr] = parked && !IsWrite &&
          (reason_reg == `BLL_RSP_NACK_MSHR);
      assign entry_class[index*6+ClassFill] = parked && IsWrite &&
          (reason_reg == `BLL_RSP_NACK_MSHR);
      assign entry_class[index*6+ClassWbb] = parked && (reason_reg == `BLL_RSP_NACK_WBB);
      assign entry_class[index*6+ClassLine] = parked &&
          ((reason_reg == `BLL_RSP_NACK_TGT) || (reason_reg == `BLL_RSP_NACK_LINE));
      assign entry_class[index*6+ClassOrder] = parked &&
          ((reason_reg == `BLL_RSP_NACK_ORDER) || (reason_reg == `BLL_RSP_RETRY));

      assign state_flat[index*3+:3] = state_reg;
      assign partid_flat[index*PARTID_W+:PARTID_W] = partid_reg;
      assign key_flat[index*KeyW+:KeyW] = key_reg;
      assign seq_flat[index*SeqW+:SeqW] = seq_reg;
      assign at_ptr[index] = at_ptr_reg;
    end
  endgenerate

  // Entry level. Retries go first, but after StarveLimit retries in a row a
  // waiting new request gets one turn.
  reg [2:0] starve_reg;
  wire any_retry = |retry_candidate;
  wire any_new = |new_candidate;
  wire pick_retry = any_retry && !((starve_reg == StarveLimit) && any_new);

  assign pick_open  = !pick_valid_reg || pick_move;
  assign pick_fire  = pick_open && (any_retry || any_new);
  assign name_empty = pick_open && named_valid && !any_retry && !any_new;

  bll_rr_arb #(
      .N(NumEntries)
  ) u_entry_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (pick_retry ? retry_candidate : new_candidate),
      .advance    (pick_fire),
      .grant      (pick_grant),
      .grant_index(pick_index)
  );

  genvar class_index;
  generate
    for (class_index = 0; class_index < 6; class_index = class_index + 1) begin : g_pick_class
      wire [NumEntries-1:0] members;
      genvar member;
      for (member = 0; member < NumEntries; member = member + 1) begin : g_member
        assign members[member] = entry_class[member*6+class_index];
      end
      assign pick_class[class_index] = |(pick_grant & members);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      starve_reg <= 3'd0;
    end else if (pick_fire && pick_retry && any_new) begin
      if (starve_reg != StarveLimit) begin
        starve_reg <= starve_reg + 3'd1;
      end
    end else if (!any_new || (pick_fire && !pick_retry)) begin
      starve_reg <= 3'd0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_reg <= 1'b0;
      pick_first_reg <= 1'b0;
    end else begin
      pick_first_reg <= pick_fire;
      if (pick_fire) begin
        pick_valid_reg <= 1'b1;
      end else if (pick_move) begin
        pick_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (pick_fire) begin
      pick_entry_reg  <= pick_index;
      pick_partid_reg <= named_partid;
      pick_class_reg  <= pick_class;
    end
  end

  // Fresh reads. A quiet PARTID's read may pass a waiting pick once, and
  // while it may not, the read waits at the skid head instead of entering the
  // table, where it would be three cycles later.
  reg out_valid_reg;
  reg passed_reg;
  wire [KeyW-1:0] rd_alloc_key = {1'b0, rd_alloc_slot};
  wire slot_busy = ptr_valid_reg[rd_alloc_key] || (pick_valid_reg && (pick_key == rd_alloc_key));
  wire fast_candidate = rd_alloc_valid && rd_alloc_issue && !slot_busy && !head_held &&
      !rd_throttle && !(rsp_park && (rsp_key == rd_alloc_key));
  wire out_open = !out_valid_reg || ig_req_ready;

  assign fast_fire = out_open && fast_candidate && (!pick_valid_reg || (head_quiet && !passed_reg));
  assign pick_move = out_open && pick_valid_reg && !fast_fire;
  assign rd_fresh_hold = pick_valid_reg && passed_reg && head_quiet;

  always @(posedge clk) begin
    if (!rst_n) begin
      passed_reg <= 1'b0;
    end else if (pick_move) begin
      passed_reg <= 1'b0;
    end else if (fast_fire && pick_valid_reg) begin
      passed_reg <= 1'b1;
    end
  end

  // Pointer steps: the pick register, a registered hop over a done entry,
  // and the releases. Only the entry at a pointer steps it, and each slot
  // has one entry there, so two steps of one slot step from one entry.
  reg hop_valid_reg;
  reg [EntryW-1:0] hop_entry_reg;

  wire step_pick = pick_first_reg && at_ptr[pick_entry_reg];
  wire step_hop = hop_valid_reg && at_ptr[hop_entry_reg] &&
      (state_flat[hop_entry_reg*3+:3] == StateDone);
  wire step_rd = rd_release_valid && at_ptr[rd_release_entry];
  wire step_wr = wr_release_valid && at_ptr[wr_release_entry];

  wire [KeyW-1:0] hop_key = key_flat[hop_entry_reg*KeyW+:KeyW];
  wire [KeyW-1:0] rd_release_key = key_flat[rd_release_entry*KeyW+:KeyW];
  wire [KeyW-1:0] wr_release_key = key_flat[wr_release_entry*KeyW+:KeyW];

  wire take_pick = step_pick;
  wire take_hop = step_hop && !(take_pick && (pick_key == hop_key));
  wire take_rd = step_rd && !(take_pick && (pick_key == rd_release_key)) &&
      !(take_hop && (hop_key == rd_release_key));
  wire take_wr = step_wr && !(take_pick && (pick_key == wr_release_key)) &&
      !(take_hop && (hop_key == wr_release_key));

  wire [EntryW-1:0] pick_next = next_entry(pick_entry_reg);
  wire [EntryW-1:0] hop_next = next_entry(hop_entry_reg);
  wire [EntryW-1:0] rd_release_next = next_entry(rd_release_entry);
  wire [EntryW-1:0] wr_release_next = next_entry(wr_release_entry);
  wire pick_has_next = has_next_entry(pick_entry_reg);
  wire hop_has_next = has_next_entry(hop_entry_reg);
  wire rd_release_has_next = has_next_entry(rd_release_entry);
  wire wr_release_has_next = has_next_entry(wr_release_entry);

  // Pull-back. A refusal at or older than the pointer, as the steps leave
  // it, sets the pointer to the refused entry. A slot without a pointer
  // keeps the sequence number of its next request, so the test also holds
  // there.
  wire stepped_rsp = (take_pick && (pick_key == rsp_key)) || (take_hop && (hop_key == rsp_key)) ||
      (take_rd && (rd_release_key == rsp_key)) || (take_wr && (wr_release_key == rsp_key));
  wire [SeqW-1:0] rsp_moved_seq = ptr_seq_reg[rsp_key] + {{(SeqW - 1) {1'b0}}, stepped_rsp};
  wire [SeqW-1:0] rsp_distance = rsp_moved_seq - rsp_seq;
  wire pull = rsp_park && !rsp_distance[SeqW-1];
  wire pull_leave = pull && ptr_valid_reg[rsp_key] && !stepped_rsp;
  wire [EntryW-1:0] pull_left_entry = ptr_entry_reg[rsp_key];

  // Slot updates
  reg [NumKeys-1:0] ptr_valid_next;
  reg [EntryW-1:0] ptr_entry_next[0:NumKeys-1];
  reg [SeqW-1:0] ptr_seq_next[0:NumKeys-1];
  reg [NumKeys-1:0] rd_alloc_takes;
  reg [NumKeys-1:0] wr_alloc_takes;
  integer key;

  always @(*) begin
    for (key = 0; key < NumKeys; key = key + 1) begin
      ptr_valid_next[key] = ptr_valid_reg[key];
      ptr_entry_next[key] = ptr_entry_reg[key];
      ptr_seq_next[key]   = ptr_seq_reg[key];
      rd_alloc_takes[key] = 1'b0;
      wr_alloc_takes[key] = 1'b0;
      if (take_pick && (pick_key == key[KeyW-1:0])) begin
        ptr_valid_next[key] = pick_has_next;
        ptr_entry_next[key] = pick_next;
        ptr_seq_next[key]   = ptr_seq_reg[key] + 1'b1;
      end else if (take_hop && (hop_key == key[KeyW-1:0])) begin
        ptr_valid_next[key] = hop_has_next;
        ptr_entry_next[key] = hop_next;
        ptr_seq_next[key]   = ptr_seq_reg[key] + 1'b1;
      end else if (take_rd && (rd_release_key == key[KeyW-1:0])) begin
        ptr_valid_next[key] = rd_release_has_next;
        ptr_entry_next[key] = rd_release_next;
        ptr_seq_next[key]   = ptr_seq_reg[key] + 1'b1;
      end else if (take_wr && (wr_release_key == key[KeyW-1:0])) begin
        ptr_valid_next[key] = wr_release_has_next;
        ptr_entry_next[key] = wr_release_next;
        ptr_seq_next[key]   = ptr_seq_reg[key] + 1'b1;
      end
      if (pull && (rsp_key == key[KeyW-1:0])) begin
        ptr_valid_next[key] = 1'b1;
        ptr_entry_next[key] = rsp_entry;
        ptr_seq_next[key]   = rsp_seq;
      end

      // a new entry of a slot with nothing left to issue
      if (rd_alloc_valid && (rd_alloc_key == key[KeyW-1:0]) && !ptr_valid_next[key]) begin
        if (fast_fire) begin
          ptr_seq_next[key] = next_seq_reg[key] + 1'b1;
        end else begin
          rd_alloc_takes[key] = 1'b1;
          ptr_valid_next[key] = 1'b1;
          ptr_entry_next[key] = rd_alloc_entry;
          ptr_seq_next[key]   = next_seq_reg[key];
        end
      end
      if (wr_alloc_valid && ({1'b1, wr_alloc_slot} == key[KeyW-1:0]) && !ptr_valid_next[key]) begin
        wr_alloc_takes[key] = 1'b1;
        ptr_valid_next[key] = 1'b1;
        ptr_entry_next[key] = wr_alloc_entry;
        ptr_seq_next[key]   = next_seq_reg[key];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ptr_valid_reg <= {NumKeys{1'b0}};
    end else begin
      ptr_valid_reg <= ptr_valid_next;
    end
  end

  integer stored;
  always @(posedge clk) begin
    for (stored = 0; stored < NumKeys; stored = stored + 1) begin
      if (!rst_n) begin
        ptr_seq_reg[stored]  <= {SeqW{1'b0}};
        next_seq_reg[stored] <= {SeqW{1'b0}};
      end else begin
        ptr_seq_reg[stored] <= ptr_seq_next[stored];
        if ((rd_alloc_valid && (rd_alloc_key == stored[KeyW-1:0])) ||
            (wr_alloc_valid && ({1'b1, wr_alloc_slot} == stored[KeyW-1:0]))) begin
          next_seq_reg[stored] <= next_seq_reg[stored] + 1'b1;
        end
      end
      ptr_entry_reg[stored] <= ptr_entry_next[stored];
    end
  end

  // At-pointer flags follow the same moves. A step that the pull-back of its
  // slot overrides reaches nothing.
  wire arrive_pick = take_pick && pick_has_next && !(pull && (rsp_key == pick_key));
  wire arrive_hop = take_hop && hop_has_next && !(pull && (rsp_key == hop_key));
  wire arrive_rd = take_rd && rd_release_has_next && !(pull && (rsp_key == rd_release_key));
  wire arrive_wr = take_wr && wr_release_has_next && !(pull && (rsp_key == wr_release_key));
  wire arrive_rd_alloc = |rd_alloc_takes;
  wire arrive_wr_alloc = |wr_alloc_takes;

  wire [NumEntries-1:0] leaves = (take_pick ? EntryOne << pick_entry_reg : {NumEntries{1'b0}}) |
      (take_hop ? EntryOne << hop_entry_reg : {NumEntries{1'b0}}) |
      (take_rd ? EntryOne << rd_release_entry : {NumEntries{1'b0}}) |
      (take_wr ? EntryOne << wr_release_entry : {NumEntries{1'b0}}) |
      (pull_leave ? EntryOne << pull_left_entry : {NumEntries{1'b0}});
  wire [NumEntries-1:0] arrivals = (arrive_pick ? EntryOne << pick_next : {NumEntries{1'b0}}) |
      (arrive_hop ? EntryOne << hop_next : {NumEntries{1'b0}}) |
      (arrive_rd ? EntryOne << rd_release_next : {NumEntries{1'b0}}) |
      (arrive_wr ? EntryOne << wr_release_next : {NumEntries{1'b0}}) |
      (pull ? EntryOne << rsp_entry : {NumEntries{1'b0}}) |
      (arrive_rd_alloc ? EntryOne << rd_alloc_entry : {NumEntries{1'b0}}) |
      (arrive_wr_alloc ? EntryOne << wr_alloc_entry : {NumEntries{1'b0}});

  assign at_ptr_next = (at_ptr & ~leaves) | arrivals;

  // Arrivals, a refusal at its pointer and a write ready at its pointer end a
  // dormant spell of their PARTID.
  assign wake_valid = {
    arrive_pick,
    arrive_hop,
    arrive_rd,
    arrive_wr,
    pull,
    arrive_rd_alloc,
    wr_ready_valid && wr_ready_issue && at_ptr_next[wr_ready_entry]
  };
  assign wake_partid = {
    partid_flat[pick_next*PARTID_W+:PARTID_W],
    partid_flat[hop_next*PARTID_W+:PARTID_W],
    partid_flat[rd_release_next*PARTID_W+:PARTID_W],
    partid_flat[wr_release_next*PARTID_W+:PARTID_W],
    rsp_partid,
    rd_alloc_partid,
    wr_ready_partid
  };

  // Hop search, registered. The entry being hopped now is left out, so the
  // next done entry is found in the same cycle.
  wire [NumEntries-1:0] hop_request = done_at_ptr &
      ~(take_hop ? EntryOne << hop_entry_reg : {NumEntries{1'b0}});
  // Only the index of the grant is used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NumEntries-1:0] hop_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [EntryW-1:0] hop_index;
  wire hop_found = |hop_request;

  bll_rr_arb #(
      .N(NumEntries)
  ) u_hop_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (hop_request),
      .advance    (hop_found),
      .grant      (hop_grant),
      .grant_index(hop_index)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      hop_valid_reg <= 1'b0;
      hop_entry_reg <= {EntryW{1'b0}};
    end else begin
      hop_valid_reg <= hop_found;
      hop_entry_reg <= hop_index;
    end
  end

  // Request register and the line fetch that goes with it
  reg out_write_reg;
  reg [PARTID_W-1:0] out_partid_reg;
  reg [SlotW-1:0] out_slot_reg;
  reg [SeqW-1:0] out_seq_reg;
  reg [`BLL_HANDLE_W-1:0] out_handle_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else if (out_open) begin
      out_valid_reg <= pick_move || fast_fire;
    end
  end

  always @(posedge clk) begin
    if (pick_move) begin
      out_write_reg <= pick_write;
      out_partid_reg <= pick_partid_reg;
      out_slot_reg <= pick_key[SlotW-1:0];
      out_seq_reg <= pick_seq;
      out_handle_reg <= pick_write ? {2'd0, pick_entry_reg[WbufW-1:0]} : pick_entry_reg[RobW-1:0];
    end else if (fast_fire) begin
      out_write_reg <= 1'b0;
      out_partid_reg <= rd_alloc_partid;
      out_slot_reg <= rd_alloc_slot;
      out_seq_reg <= rd_alloc_seq;
      out_handle_reg <= rd_alloc_index;
    end
  end

  assign ig_req_valid = out_valid_reg;
  assign ig_req_write = out_write_reg;
  assign ig_req_partid = out_partid_reg;
  assign ig_req_slot = out_slot_reg;
  assign ig_req_seq = out_seq_reg;
  assign ig_req_handle = out_handle_reg;

  assign rd_fetch_valid = pick_move && !pick_write;
  assign rd_fetch_index = pick_entry_reg[RobW-1:0];
  assign rd_fetch_new = fast_fire;
  assign wr_fetch_valid = pick_move && pick_write;
  assign wr_fetch_index = pick_entry_reg[WbufW-1:0];

endmodule
