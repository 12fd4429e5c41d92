`include "bll_defs.vh"

// Issue side of the ingress. Every ROB and write-buffer entry has an issue
// state here, and every ID slot a pointer to its oldest entry that still has
// to go to the tagpipe, so requests of one ID go out in sequence order and a
// refused request pulls the pointer back to itself. One request a cycle is
// picked: a round-robin over PARTIDs with work names one, and within it
// parked requests whose resource is free go before new ones. A fresh read
// goes straight from the AR skid when its PARTID is named and has nothing in
// the table, or when nothing else is waiting.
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
  localparam [EntryW-1:0] WriteBase = NumRob[EntryW-1:0];

  // Issue states
  localparam [2:0] StateIdle = 3'd0;
  localparam [2:0] StateData = 3'd1;
  localparam [2:0] StateReady = 3'd2;
  localparam [2:0] StateFlight = 3'd3;
  localparam [2:0] StateParked = 3'd4;
  localparam [2:0] StateDone = 3'd5;

  // Parked NACK_TGT and NACK_LINE requests retry after two ticks of a
  // 16-cycle timer, 17 to 32 cycles after parking, if no fill-queue event
  // woke them earlier.
  localparam [1:0] BackoffTicks = 2'd2;
  localparam [2:0] StarveLimit = 3'd4;

  integer entry;
  integer pointer;
  integer waking;
  integer candidate;
  integer passing;
  integer key;
  integer slot_key;
  integer stored;
  integer gathering;
  integer matching;

  reg [2:0] state_reg[0:NumEntries-1];
  reg [RspW-1:0] reason_reg[0:NumEntries-1];
  reg [PARTID_W-1:0] partid_reg[0:NumEntries-1];
  reg [KeyW-1:0] key_reg[0:NumEntries-1];
  reg [SeqW-1:0] seq_reg[0:NumEntries-1];
  reg [1:0] ticks_reg[0:NumEntries-1];
  reg [NumEntries-1:0] event_reg;

  reg [NumKeys-1:0] ptr_valid_reg;
  reg [EntryW-1:0] ptr_entry_reg[0:NumKeys-1];
  reg [SeqW-1:0] ptr_seq_reg[0:NumKeys-1];
  reg [SeqW-1:0] next_seq_reg[0:NumKeys-1];

  // Links between the entries of one slot, kept by the read and write sides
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

  // Response of this cycle
  wire [EntryW-1:0] rsp_entry = tp_rsp_write ? WriteBase + {3'd0, tp_rsp_handle[WbufW-1:0]} :
      {1'b0, tp_rsp_handle};
  wire rsp_accept = tp_rsp_valid &&
      ((tp_rsp_code == `BLL_RSP_ACCEPT) || (tp_rsp_code == `BLL_RSP_ACCEPT_LATE));
  wire rsp_park = tp_rsp_valid && !rsp_accept;
  wire [KeyW-1:0] rsp_key = key_reg[rsp_entry];
  wire [SeqW-1:0] rsp_seq = seq_reg[rsp_entry];
  wire [PARTID_W-1:0] rsp_partid = partid_reg[rsp_entry];
  wire rsp_mshr_read = rsp_park && !tp_rsp_write && (tp_rsp_code == `BLL_RSP_NACK_MSHR);

  // A line event in the cycle before the response also counts, because it can
  // fall between the T4 decision and the response.
  reg line_event_reg;
  reg [3:0] timer_reg;
  wire tick = (timer_reg == 4'hf);
  wire line_event_recent = mshr_line_event || line_event_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      line_event_reg <= 1'b0;
      timer_reg <= 4'd0;
    end else begin
      line_event_reg <= mshr_line_event;
      timer_reg <= timer_reg + 4'd1;
    end
  end

  // Oldest entry still to issue in every slot
  reg [NumEntries-1:0] at_ptr;
  always @(*) begin
    at_ptr = {NumEntries{1'b0}};
    for (pointer = 0; pointer < NumKeys; pointer = pointer + 1) begin
      if (ptr_valid_reg[pointer]) begin
        at_ptr[ptr_entry_reg[pointer]] = 1'b1;
      end
    end
  end

  // Requests per PARTID between the issue register and their T4 response.
  // A PARTID with a read parked for want of an MSHR sends a retry or a new
  // request only while these are fewer than the MSHRs it may still take, so
  // that the retries issued before the refusal of the first one reaches the
  // flag do not come back refused again.
  reg [3:0] inflight_reg[0:NUM_PARTIDS-1];
  reg [NUM_PARTIDS-1:0] mshr_credit;
  wire issue_taken;
  wire [PARTID_W-1:0] issue_partid;
  integer counting;

  // A RETRY after ACCEPT or ACCEPT_LATE answers a request that has already
  // been counted out, so only responses to entries in flight count.
  wire rsp_in_flight = tp_rsp_valid && (state_reg[rsp_entry] == StateFlight);

  always @(*) begin
    for (counting = 0; counting < NUM_PARTIDS; counting = counting + 1) begin
      mshr_credit[counting] = mshr_alloc_ok[counting] &&
          (inflight_reg[counting] < {1'b0, mshr_alloc_avail[counting*3+:3]});
    end
  end

  always @(posedge clk) begin
    for (counting = 0; counting < NUM_PARTIDS; counting = counting + 1) begin
      if (!rst_n) begin
        inflight_reg[counting] <= 4'd0;
      end else begin
        inflight_reg[counting] <= inflight_reg[counting] +
            {3'd0, issue_taken && (issue_partid == counting[PARTID_W-1:0])} -
            {3'd0, rsp_in_flight && (rsp_partid == counting[PARTID_W-1:0])};
      end
    end
  end

  // Wake-up levels
  reg [ NumEntries-1:0] awake;
  reg [NUM_PARTIDS-1:0] mshr_parked;
  always @(*) begin
    mshr_parked = {NUM_PARTIDS{1'b0}};
    for (waking = 0; waking < NumEntries; waking = waking + 1) begin
      case (reason_reg[waking])
        `BLL_RSP_NACK_MSHR: begin
          awake[waking] = (waking >= NumRob) ? mshr_fq_ok : mshr_credit[partid_reg[waking]];
        end
        `BLL_RSP_NACK_TGT, `BLL_RSP_NACK_LINE: begin
          awake[waking] = event_reg[waking] || mshr_line_event || (ticks_reg[waking] == BackoffTicks);
        end
        `BLL_RSP_NACK_WBB: awake[waking] = mshr_wbb_ok;
        default: awake[waking] = 1'b1;
      endcase
      if ((waking < NumRob) && (state_reg[waking] == StateParked) &&
          (reason_reg[waking] == `BLL_RSP_NACK_MSHR)) begin
        mshr_parked[partid_reg[waking]] = 1'b1;
      end
    end
  end

  // A PARTID with a read parked for want of an MSHR and no MSHR credit
  // issues nothing new. The response of this cycle is included, and so is
  // its slot, because both are parked only at the next edge.
  reg [NUM_PARTIDS-1:0] partid_held;
  always @(*) begin
    partid_held = mshr_parked & ~mshr_credit;
    if (rsp_mshr_read && !mshr_credit[rsp_partid]) begin
      partid_held[rsp_partid] = 1'b1;
    end
  end

  reg [NumEntries-1:0] retry_candidate;
  reg [NumEntries-1:0] new_candidate;
  always @(*) begin
    for (candidate = 0; candidate < NumEntries; candidate = candidate + 1) begin
      retry_candidate[candidate] = (state_reg[candidate] == StateParked) && at_ptr[candidate] &&
          awake[candidate] && !(rsp_park && (key_reg[candidate] == rsp_key));
      new_candidate[candidate] = (state_reg[candidate] == StateReady) && at_ptr[candidate] &&
          !partid_held[partid_reg[candidate]] && !(rsp_park && (key_reg[candidate] == rsp_key)) &&
          !((candidate < NumRob) && rd_throttle);
    end
  end

  // A new read may skip the entry table when its slot has nothing waiting
  wire [KeyW-1:0] rd_alloc_key = {1'b0, rd_alloc_slot};
  wire [KeyW-1:0] wr_alloc_key = {1'b1, wr_alloc_slot};
  wire [EntryW-1:0] rd_alloc_entry = {1'b0, rd_alloc_index};
  wire [EntryW-1:0] wr_alloc_entry = WriteBase + {3'd0, wr_alloc_index};
  wire fast_candidate = rd_alloc_valid && rd_alloc_issue && !ptr_valid_reg[rd_alloc_key] &&
      !(rsp_park && (rsp_key == rd_alloc_key)) && !partid_held[rd_alloc_partid] && !rd_throttle;

  reg out_valid_reg;
  reg [2:0] starve_reg;
  wire out_open = !out_valid_reg || ig_req_ready;

  // PARTIDs with table candidates, a cycle old
  reg [NUM_PARTIDS-1:0] table_partids;
  reg [NUM_PARTIDS-1:0] table_partids_reg;
  always @(*) begin
    table_partids = {NUM_PARTIDS{1'b0}};
    for (gathering = 0; gathering < NumEntries; gathering = gathering + 1) begin
      if (retry_candidate[gathering] || new_candidate[gathering]) begin
        table_partids[partid_reg[gathering]] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      table_partids_reg <= {NUM_PARTIDS{1'b0}};
    end else begin
      table_partids_reg <= table_partids;
    end
  end

  // PARTID round-robin
  reg [NUM_PARTIDS-1:0] head_partid;
  always @(*) begin
    head_partid = {NUM_PARTIDS{1'b0}};
    head_partid[rd_alloc_partid] = fast_candidate;
  end

  wire [NUM_PARTIDS-1:0] partid_request = table_partids_reg | head_partid;
  wire partid_named = |partid_request;
  // Only the index of the named PARTID is used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_PARTIDS-1:0] named_onehot;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PARTID_W-1:0] named_partid;

  bll_rr_arb #(
      .N(NUM_PARTIDS)
  ) u_partid_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (partid_request),
      .advance    (issue_taken),
      .grant      (named_onehot),
      .grant_index(named_partid)
  );

  reg [NumEntries-1:0] named_entry;
  always @(*) begin
    for (matching = 0; matching < NumEntries; matching = matching + 1) begin
      named_entry[matching] = (partid_reg[matching] == named_partid);
    end
  end

  // The named PARTID's candidates, or all of them when it has none left
  wire [NumEntries-1:0] named_retry = retry_candidate & named_entry;
  wire [NumEntries-1:0] named_new = new_candidate & named_entry;
  wire named_fast = fast_candidate && (rd_alloc_partid == named_partid);
  wire use_named = partid_named && ((|named_retry) || (|named_new) || named_fast);
  wire [NumEntries-1:0] retry_set = use_named ? named_retry : retry_candidate;
  wire [NumEntries-1:0] new_set = use_named ? named_new : new_candidate;
  wire fast_set = use_named ? named_fast : fast_candidate;

  // Retries go first, but after StarveLimit retries in a row a waiting new
  // request gets one turn.
  wire any_retry = |retry_set;
  wire any_new = |new_set;
  wire new_waiting = any_new || fast_set;
  wire pick_retry = any_retry && !((starve_reg == StarveLimit) && new_waiting);
  wire pick_table = out_open && (pick_retry || any_new);
  wire fast_fire = out_open && !pick_retry && !any_new && fast_set;
  assign issue_taken = pick_table || fast_fire;
  // Only the index of the grant is used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NumEntries-1:0] grant_onehot;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [EntryW-1:0] grant;

  bll_rr_arb #(
      .N(NumEntries)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (pick_retry ? retry_set : new_set),
      .advance    (pick_table),
      .grant      (grant_onehot),
      .grant_index(grant)
  );

  assign issue_partid = pick_table ? partid_reg[grant] : rd_alloc_partid;

  always @(posedge clk) begin
    if (!rst_n) begin
      starve_reg <= 3'd0;
    end else if (pick_table && pick_retry && new_waiting) begin
      if (starve_reg != StarveLimit) begin
        starve_reg <= starve_reg + 3'd1;
      end
    end else if (!new_waiting || (out_open && !pick_retry && new_waiting)) begin
      starve_reg <= 3'd0;
    end
  end

  // Pointer moves. A slot's pointer steps to the next entry when its entry
  // is issued, is found accepted, or leaves the unit. Only one found entry
  // steps per cycle, which is enough because that only happens after a
  // refusal pulled a pointer back.
  //
  // A pointer that was pulled back waits at an entry still in flight until
  // its response arrives. If it stepped over it, a younger request could be
  // accepted after the retried oldest one cleared the blocked bit and before
  // the in-flight one came back NACK_ORDER, which reorders writes of one ID.
  reg [NumEntries-1:0] passed;
  reg [EntryW-1:0] hop_entry;
  reg hop_valid;
  always @(*) begin
    hop_entry = {EntryW{1'b0}};
    hop_valid = 1'b0;
    for (passing = NumEntries - 1; passing >= 0; passing = passing - 1) begin
      passed[passing] = at_ptr[passing] && (state_reg[passing] == StateDone);
      if (passed[passing]) begin
        hop_entry = passing[EntryW-1:0];
        hop_valid = 1'b1;
      end
    end
  end

  wire [EntryW-1:0] rd_release_entry = {1'b0, rd_release_index};
  wire [EntryW-1:0] wr_release_entry = WriteBase + {3'd0, wr_release_index};
  wire step_grant = pick_table;
  wire step_rd_release = rd_release_valid && at_ptr[rd_release_entry];
  wire step_wr_release = wr_release_valid && at_ptr[wr_release_entry];

  wire [KeyW-1:0] grant_key = key_reg[grant];
  wire [KeyW-1:0] hop_key = key_reg[hop_entry];
  wire [KeyW-1:0] rd_release_key = key_reg[rd_release_entry];
  wire [KeyW-1:0] wr_release_key = key_reg[wr_release_entry];
  wire [EntryW-1:0] grant_next = next_entry(grant);
  wire [EntryW-1:0] hop_next = next_entry(hop_entry);
  wire [EntryW-1:0] rd_release_next = next_entry(rd_release_entry);
  wire [EntryW-1:0] wr_release_next = next_entry(wr_release_entry);
  wire grant_has_next = has_next_entry(grant);
  wire hop_has_next = has_next_entry(hop_entry);
  wire rd_release_has_next = has_next_entry(rd_release_entry);
  wire wr_release_has_next = has_next_entry(wr_release_entry);
  reg [SeqW-1:0] moved_seq_rsp;
  wire [SeqW-1:0] rsp_distance = moved_seq_rsp - rsp_seq;

  reg [NumKeys-1:0] moved_valid;
  reg [NumKeys-1:0] ptr_valid_next;
  reg [EntryW-1:0] ptr_entry_next[0:NumKeys-1];
  reg [SeqW-1:0] ptr_seq_next[0:NumKeys-1];
  reg [EntryW-1:0] moved_entry[0:NumKeys-1];
  reg [SeqW-1:0] moved_seq[0:NumKeys-1];

  always @(*) begin
    moved_seq_rsp = {SeqW{1'b0}};
    for (key = 0; key < NumKeys; key = key + 1) begin

      // forward steps, all of which leave the same entry
      moved_valid[key] = ptr_valid_reg[key];
      moved_entry[key] = ptr_entry_reg[key];
      moved_seq[key]   = ptr_seq_reg[key];
      if (step_grant && (grant_key == key[KeyW-1:0])) begin
        moved_valid[key] = grant_has_next;
        moved_entry[key] = grant_next;
        moved_seq[key]   = ptr_seq_reg[key] + 1'b1;
      end else if (hop_valid && (hop_key == key[KeyW-1:0])) begin
        moved_valid[key] = hop_has_next;
        moved_entry[key] = hop_next;
        moved_seq[key]   = ptr_seq_reg[key] + 1'b1;
      end else if (step_rd_release && (rd_release_key == key[KeyW-1:0])) begin
        moved_valid[key] = rd_release_has_next;
        moved_entry[key] = rd_release_next;
        moved_seq[key]   = ptr_seq_reg[key] + 1'b1;
      end else if (step_wr_release && (wr_release_key == key[KeyW-1:0])) begin
        moved_valid[key] = wr_release_has_next;
        moved_entry[key] = wr_release_next;
        moved_seq[key]   = ptr_seq_reg[key] + 1'b1;
      end
      if (rsp_key == key[KeyW-1:0]) begin
        moved_seq_rsp = moved_seq[key];
      end
    end
  end

  always @(*) begin
    for (slot_key = 0; slot_key < NumKeys; slot_key = slot_key + 1) begin
      ptr_valid_next[slot_key] = moved_valid[slot_key];
      ptr_entry_next[slot_key] = moved_entry[slot_key];
      ptr_seq_next[slot_key]   = moved_seq[slot_key];

      // a refused request older than the pointer pulls it back
      if (rsp_park && (rsp_key == slot_key[KeyW-1:0]) && (rsp_distance != {SeqW{1'b0}}) &&
          !rsp_distance[SeqW-1]) begin
        ptr_valid_next[slot_key] = 1'b1;
        ptr_entry_next[slot_key] = rsp_entry;
        ptr_seq_next[slot_key]   = rsp_seq;
      end

      // a new entry of a slot with nothing left to issue
      if (rd_alloc_valid && (rd_alloc_key == slot_key[KeyW-1:0]) && !ptr_valid_next[slot_key]) begin
        if (fast_fire) begin
          ptr_seq_next[slot_key] = next_seq_reg[slot_key] + 1'b1;
        end else begin
          ptr_valid_next[slot_key] = 1'b1;
          ptr_entry_next[slot_key] = rd_alloc_entry;
          ptr_seq_next[slot_key]   = next_seq_reg[slot_key];
        end
      end
      if (wr_alloc_valid && (wr_alloc_key == slot_key[KeyW-1:0]) && !ptr_valid_next[slot_key]) begin
        ptr_valid_next[slot_key] = 1'b1;
        ptr_entry_next[slot_key] = wr_alloc_entry;
        ptr_seq_next[slot_key]   = next_seq_reg[slot_key];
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

  always @(posedge clk) begin
    for (stored = 0; stored < NumKeys; stored = stored + 1) begin
      if (!rst_n) begin
        ptr_seq_reg[stored]  <= {SeqW{1'b0}};
        next_seq_reg[stored] <= {SeqW{1'b0}};
      end else begin
        ptr_seq_reg[stored] <= ptr_seq_next[stored];
        if ((rd_alloc_valid && (rd_alloc_key == stored[KeyW-1:0])) ||
            (wr_alloc_valid && (wr_alloc_key == stored[KeyW-1:0]))) begin
          next_seq_reg[stored] <= next_seq_reg[stored] + 1'b1;
        end
      end
      ptr_entry_reg[stored] <= ptr_entry_next[stored];
    end
  end

  // Entry states
  wire [  SeqW-1:0] rd_alloc_seq = next_seq_reg[rd_alloc_key];
  wire [  SeqW-1:0] wr_alloc_seq = next_seq_reg[wr_alloc_key];
  wire [EntryW-1:0] wr_ready_entry = WriteBase + {3'd0, wr_ready_index};

  always @(posedge clk) begin
    for (entry = 0; entry < NumEntries; entry = entry + 1) begin
      if (!rst_n) begin
        state_reg[entry] <= StateIdle;
        ticks_reg[entry] <= 2'd0;
        event_reg[entry] <= 1'b0;
      end else begin
        if ((state_reg[entry] == StateParked) && tick && (ticks_reg[entry] != BackoffTicks)) begin
          ticks_reg[entry] <= ticks_reg[entry] + 2'd1;
        end
        if (mshr_line_event) begin
          event_reg[entry] <= 1'b1;
        end
        if (tp_rsp_valid && (rsp_entry == entry[EntryW-1:0])) begin
          if (rsp_accept) begin
            state_reg[entry] <= StateDone;
          end else begin
            state_reg[entry] <= StateParked;
            ticks_reg[entry] <= 2'd0;
            event_reg[entry] <= line_event_recent;
          end
        end
        if ((pick_table && (grant == entry[EntryW-1:0])) ||
            (fast_fire && (rd_alloc_entry == entry[EntryW-1:0]))) begin
          state_reg[entry] <= StateFlight;
        end
        if (wr_ready_valid && (wr_ready_entry == entry[EntryW-1:0])) begin
          state_reg[entry] <= wr_ready_issue ? StateReady : StateDone;
        end
        if ((rd_release_valid && (rd_release_entry == entry[EntryW-1:0])) ||
            (wr_release_valid && (wr_release_entry == entry[EntryW-1:0]))) begin
          state_reg[entry] <= StateIdle;
        end
        if (rd_alloc_valid && (rd_alloc_entry == entry[EntryW-1:0]) && !fast_fire) begin
          state_reg[entry] <= rd_alloc_issue ? StateReady : StateDone;
        end
        if (wr_alloc_valid && (wr_alloc_entry == entry[EntryW-1:0])) begin
          state_reg[entry] <= wr_alloc_issue ? StateData : StateDone;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (tp_rsp_valid && !rsp_accept) begin
      reason_reg[rsp_entry] <= tp_rsp_code;
    end
    if (rd_alloc_valid) begin
      partid_reg[rd_alloc_entry] <= rd_alloc_partid;
      key_reg[rd_alloc_entry] <= rd_alloc_key;
      seq_reg[rd_alloc_entry] <= rd_alloc_seq;
    end
    if (wr_alloc_valid) begin
      partid_reg[wr_alloc_entry] <= wr_alloc_partid;
      key_reg[wr_alloc_entry] <= wr_alloc_key;
      seq_reg[wr_alloc_entry] <= wr_alloc_seq;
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
      out_valid_reg <= pick_table || fast_fire;
    end
  end

  always @(posedge clk) begin
    if (pick_table) begin
      out_write_reg <= grant[EntryW-1];
      out_partid_reg <= partid_reg[grant];
      out_slot_reg <= grant_key[SlotW-1:0];
      out_seq_reg <= seq_reg[grant];
      out_handle_reg <= grant[EntryW-1] ? {2'd0, grant[WbufW-1:0]} : grant[RobW-1:0];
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

  assign rd_fetch_valid = pick_table && !grant[EntryW-1];
  assign rd_fetch_index = grant[RobW-1:0];
  assign rd_fetch_new = fast_fire;
  assign wr_fetch_valid = pick_table && grant[EntryW-1];
  assign wr_fetch_index = grant[WbufW-1:0];

endmodule
