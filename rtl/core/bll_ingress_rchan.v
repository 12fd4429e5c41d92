`include "bll_defs.vh"

// R channel of the ingress. The burst in progress and the next one, picked a
// cycle ahead among ROB heads whose first row is present, send their beats
// from the ROB RAM, or straight from an incoming beat when the R path waits
// for it, through a beat stage into the R queue. The next burst is picked
// again every cycle until the room rule lets it start, and only then do the
// PARTID turn and the entry pointer move on. When a quiet PARTID's head gets
// its first row, its turn bit is set at once and the waiting burst is held
// for a cycle, so the new head can replace it.
module bll_ingress_rchan #(
    parameter integer DATA_W = 256,
    parameter integer PARTID_W = 5,
    parameter integer NUM_PARTIDS = 1 << PARTID_W,
    parameter integer BEATS = `BLL_LINE_BITS / DATA_W,
    parameter integer BEAT_W = (BEATS > 2) ? 2 : 1
) (
    input wire clk,
    input wire rst_n,

    // burst shape of a new entry
    input wire                      alloc_valid,
    input wire [`BLL_ROB_IDX_W-1:0] alloc_index,
    input wire [ `BLL_OFFSET_W-1:0] alloc_offset,
    input wire [               7:0] alloc_len,
    input wire [               2:0] alloc_size,
    input wire [               1:0] alloc_burst,

    // entry state
    input wire [                 `BLL_NUM_ROB-1:0] entry_valid,
    input wire [                 `BLL_NUM_ROB-1:0] entry_head,
    input wire [                 `BLL_NUM_ROB-1:0] entry_started,
    input wire [                 `BLL_NUM_ROB-1:0] entry_burst_error,
    input wire [                 `BLL_NUM_ROB-1:0] entry_data_error,
    input wire [           `BLL_NUM_ROB*BEATS-1:0] entry_present,
    input wire [   `BLL_NUM_ROB*`BLL_IDSLOT_W-1:0] entry_slot,
    input wire [        `BLL_NUM_ROB*PARTID_W-1:0] entry_partid,
    input wire [`BLL_NUM_IDSLOT*`BLL_AXI_ID_W-1:0] slot_id,

    // incoming line beat
    input wire                      in_valid,
    input wire [`BLL_ROB_IDX_W-1:0] in_index,
    input wire [        BEAT_W-1:0] in_beat,
    input wire                      in_error,
    input wire [        DATA_W-1:0] in_data,

    // ROB RAM read
    output wire                                 rob_read,
    output wire [(`BLL_ROB_IDX_W + BEAT_W)-1:0] rob_read_row,
    input  wire [                   DATA_W-1:0] rob_rdata,

    // burst events
    output wire                      use_in,
    output wire                      pick_valid,
    output wire [`BLL_ROB_IDX_W-1:0] pick_index,
    output wire                      beat_fire,
    output wire                      burst_done,
    output reg  [`BLL_ROB_IDX_W-1:0] active_index,
    output wire                      release_fire,
    output wire [`BLL_ROB_IDX_W-1:0] release_entry,

    // R
    output wire [`BLL_AXI_ID_W-1:0] s_axi_rid,
    output wire [       DATA_W-1:0] s_axi_rdata,
    output wire [              1:0] s_axi_rresp,
    output wire                     s_axi_rlast,
    output wire                     s_axi_rvalid,
    input  wire                     s_axi_rready
);

  localparam integer NumRob = `BLL_NUM_ROB;
  localparam integer RobW = `BLL_ROB_IDX_W;
  localparam integer SlotW = `BLL_IDSLOT_W;
  localparam integer IdW = `BLL_AXI_ID_W;
  localparam integer OffsetW = `BLL_OFFSET_W;
  localparam integer RowLsb = $clog2(DATA_W / 8);
  localparam integer RDepth = 4;
  localparam integer RCountW = $clog2(RDepth + 1);
  localparam [RCountW:0] RLimit = RDepth[RCountW:0];
  localparam integer StartBeats = 2;
  localparam [RCountW:0] StartLimit = StartBeats[RCountW:0];
  localparam integer RW = RobW + 1 + 2 + IdW + DATA_W;
  localparam [1:0] RespOkay = 2'b00;
  localparam [1:0] RespSlverr = 2'b10;

  integer candidate;

  // R queue fill
  wire [RCountW-1:0] r_count;
  reg r1_valid_reg;
  wire [RCountW:0] r_waiting = {1'b0, r_count} + {{RCountW{1'b0}}, r1_valid_reg};
  wire r_room = r_waiting < RLimit;

  // A new burst is taken on only while at most one beat waits besides the
  // one RREADY takes now. Otherwise a stalled R channel collects bursts ahead
  // of the PARTID turn, and they all go before a read that arrives later.
  wire start_room = (r_waiting < StartLimit) || ((r_waiting == StartLimit) && s_axi_rready);

  // Burst shape per entry
  reg [OffsetW-1:0] offset_reg[0:NumRob-1];
  reg [7:0] len_reg[0:NumRob-1];
  reg [2:0] size_reg[0:NumRob-1];
  reg [1:0] burst_reg[0:NumRob-1];

  always @(posedge clk) begin
    if (alloc_valid) begin
      offset_reg[alloc_index] <= alloc_offset;
      len_reg[alloc_index] <= alloc_len;
      size_reg[alloc_index] <= alloc_size;
      burst_reg[alloc_index] <= alloc_burst;
    end
  end

  // R burst in progress and the one picked to follow it
  reg rready_reg;
  reg cur_valid_reg;
  reg [RobW-1:0] cur_index_reg;
  reg [OffsetW-1:0] cur_offset_reg;
  reg [7:0] cur_left_reg;
  reg [7:0] cur_len_reg;
  reg [2:0] cur_size_reg;
  reg [1:0] cur_burst_reg;
  reg cur_error_reg;
  reg [SlotW-1:0] cur_slot_reg;
  reg nxt_valid_reg;
  reg [RobW-1:0] nxt_index_reg;
  reg [OffsetW-1:0] nxt_offset_reg;
  reg [7:0] nxt_len_reg;
  reg [2:0] nxt_size_reg;
  reg [1:0] nxt_burst_reg;
  reg nxt_error_reg;
  reg [SlotW-1:0] nxt_slot_reg;
  reg [NumRob-1:0] nxt_grant_reg;
  reg [NumRob-1:0] nxt_mask_reg;
  reg nxt_turn_valid_reg;
  reg [NUM_PARTIDS-1:0] nxt_turn_mask_reg;
  reg pick_clash_reg;

  // A burst taken on from the next-burst slot reaches the entry state a cycle
  // late, so its entry is held out here for that cycle
  reg taken_valid_reg;
  reg [NumRob-1:0] taken_grant_reg;
  reg [RobW-1:0] taken_index_reg;
  wire [NumRob-1:0] taken_mask = taken_valid_reg ? taken_grant_reg : {NumRob{1'b0}};

  // A burst may start from an incoming beat when nothing else is queued. The
  // beat arrives late in the cycle, so its checks are single-bit lookups on
  // in_index and it is always sent from in_data, never from the ROB.
  reg [NumRob*BEAT_W-1:0] first_rows;
  reg [NumRob-1:0] single;
  always @(*) begin
    for (candidate = 0; candidate < NumRob; candidate = candidate + 1) begin
      first_rows[candidate*BEAT_W+:BEAT_W] = offset_reg[candidate][OffsetW-1:RowLsb];
      single[candidate] = (len_reg[candidate] == 8'd0);
    end
  end
  wire [NumRob-1:0] in_ready = entry_valid & entry_head & ~entry_started & ~entry_burst_error &
      ~taken_mask;
  wire in_first = (in_beat == first_rows[in_index*BEAT_W+:BEAT_W]);
  wire in_head = in_valid && in_ready[in_index] && in_first;
  wire in_start = in_head && start_room;

  // The waiting next burst is taken on only under the room rule. Until then
  // it is not started and can still be replaced by a later pick.
  reg turn_hold_reg;
  wire nxt_live = nxt_valid_reg && !pick_clash_reg;
  wire use_cur = cur_valid_reg;
  wire use_nxt = !cur_valid_reg && nxt_live;
  wire use_reg = cur_valid_reg || nxt_live;
  wire nxt_room = start_room && !turn_hold_reg;
  wire take = use_nxt && nxt_room;
  assign use_in = !use_reg && in_start;
  wire active_valid = use_cur || take || use_in;

  // Burst from the registers, the one in progress first
  wire [RobW-1:0] reg_index = use_cur ? cur_index_reg : nxt_index_reg;
  wire [7:0] reg_left = use_cur ? cur_left_reg : nxt_len_reg;
  wire reg_error = use_cur ? cur_error_reg : nxt_error_reg;
  wire [BEAT_W-1:0] reg_row = use_cur ? cur_offset_reg[OffsetW-1:RowLsb] :
      nxt_offset_reg[OffsetW-1:RowLsb];
  wire reg_present = entry_present[{reg_index, reg_row}];

  reg [OffsetW-1:0] active_offset;
  reg [7:0] active_left;
  reg [7:0] active_len;
  reg [2:0] active_size;
  reg [1:0] active_burst;
  reg active_error;
  reg [SlotW-1:0] active_slot;

  always @(*) begin
    if (use_cur) begin
      active_index = cur_index_reg;
      active_offset = cur_offset_reg;
      active_left = cur_left_reg;
      active_len = cur_len_reg;
      active_size = cur_size_reg;
      active_burst = cur_burst_reg;
      active_error = cur_error_reg;
      active_slot = cur_slot_reg;
    end else if (use_nxt) begin
      active_index = nxt_index_reg;
      active_offset = nxt_offset_reg;
      active_left = nxt_len_reg;
      active_len = nxt_len_reg;
      active_size = nxt_size_reg;
      active_burst = nxt_burst_reg;
      active_error = nxt_error_reg;
      active_slot = nxt_slot_reg;
    end else begin
      active_index = in_index;
      active_offset = offset_reg[in_index];
      active_left = len_reg[in_index];
      active_len = len_reg[in_index];
      active_size = size_reg[in_index];
      active_burst = burst_reg[in_index];
      active_error = 1'b0;
      active_slot = entry_slot[in_index*SlotW+:SlotW];
    end
  end

  wire [IdW-1:0] active_id = slot_id[active_slot*IdW+:IdW];

  // A beat sent on arrival is never read from the ROB, so the late in_* only
  // reach the fire decision through short paths
  wire reg_bypass = in_valid && (in_index == reg_index) && (in_beat == reg_row);
  wire active_present = use_reg && reg_present;
  wire active_bypass = use_reg ? reg_bypass : 1'b1;
  wire active_last = use_reg ? (reg_left == 8'd0) : single[in_index];
  wire [OffsetW-1:0] active_next_offset;

  bll_ingress_step u_step (
      .offset     (active_offset),
      .len        (active_len[3:0]),
      .size       (active_size),
      .burst      (active_burst),
      .next_offset(active_next_offset)
  );

  // The R queue takes a beat only if it has room for every beat in flight
  wire active_data_error = entry_data_error[active_index] ||
      (active_bypass && !active_present && in_error);
  assign beat_fire = r_room && (use_reg ? ((reg_error || reg_present || reg_bypass) && (use_cur || nxt_room)) :
      in_start);
  assign burst_done = beat_fire && active_last;

  assign rob_read = beat_fire && !reg_error && active_present;
  assign rob_read_row = {reg_index, reg_row};

  // Beat stage in front of the R queue. A beat that needs no ROB read goes
  // straight into the queue when the stage is empty, which saves a cycle of
  // hit latency. Behind a ROB read it takes the stage to stay in order.
  wire direct = beat_fire && !active_present && !r1_valid_reg;
  wire [1:0] active_resp = (active_error || active_data_error) ? RespSlverr : RespOkay;
  reg r1_bypass_reg;
  reg [DATA_W-1:0] r1_data_reg;
  reg [RobW-1:0] r1_index_reg;
  reg r1_last_reg;
  reg [1:0] r1_resp_reg;
  reg [IdW-1:0] r1_id_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      r1_valid_reg <= 1'b0;
    end else begin
      r1_valid_reg <= beat_fire && !direct;
    end
  end

  always @(posedge clk) begin
    if (beat_fire) begin
      r1_bypass_reg <= !active_present;
      r1_index_reg <= active_index;
      r1_last_reg <= active_last;
      r1_resp_reg <= active_resp;
      r1_id_reg <= active_id;
    end
    if (beat_fire && !active_present) begin
      r1_data_reg <= in_data;
    end
  end

  wire [DATA_W-1:0] r1_data = r1_bypass_reg ? r1_data_reg : rob_rdata;
  wire [RW-1:0] r_queue_in = direct ?
      {active_index, active_last, active_resp, active_id, in_data} :
      {r1_index_reg, r1_last_reg, r1_resp_reg, r1_id_reg, r1_data};
  // The credit check in r_room keeps the queue from overflowing, so its ready
  // is left to the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire r_queue_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire r_out_valid;
  wire [RW-1:0] r_out;

  bll_fifo #(
      .DEPTH(RDepth),
      .WIDTH(RW)
  ) u_r_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(r1_valid_reg || direct),
      .s_ready(r_queue_ready),
      .s_data (r_queue_in),
      .m_valid(r_out_valid),
      .m_ready(s_axi_rready),
      .m_data (r_out),
      .count  (r_count)
  );

  assign s_axi_rvalid = r_out_valid;
  assign s_axi_rid = r_out[DATA_W+:IdW];
  assign s_axi_rdata = r_out[DATA_W-1:0];
  assign s_axi_rresp = r_out[DATA_W+IdW+:2];
  assign s_axi_rlast = r_out[DATA_W+IdW+2];
  assign release_fire = r_out_valid && s_axi_rready && s_axi_rlast;
  assign release_entry = r_out[RW-1-:RobW];

  // Next burst, picked every cycle among heads whose first row is here. The
  // take of the waiting burst depends on RREADY, which comes too late to steer
  // the pick, so the pick guesses it from registered state. A guess of a take
  // leaves out the waiting entry and searches from the pointers that its take
  // will set. A wrong guess costs a cycle of the slot, never a wrong burst.
  wire guess_take = use_nxt && !turn_hold_reg &&
      ((r_waiting < StartLimit) || ((r_waiting == StartLimit) && rready_reg));
  wire nxt_load = (take == guess_take);
  reg [NumRob-1:0] ready_head;
  reg [NumRob-1:0] pick_mask_reg;
  reg [NUM_PARTIDS-1:0] turn_mask_reg;

  always @(*) begin
    for (candidate = 0; candidate < NumRob; candidate = candidate + 1) begin
      ready_head[candidate] = entry_valid[candidate] && entry_head[candidate] &&
          !entry_started[candidate] && !taken_mask[candidate] && (entry_burst_error[candidate] ||
          entry_present[{candidate[RobW-1:0], first_rows[candidate*BEAT_W+:BEAT_W]}]);
    end
  end

  // PARTID turn. A registered bit per PARTID says that it had a startable
  // head in the last cycle, or a head whose first row arrived then, and a
  // round-robin over those bits names the PARTID whose heads are picked
  // from. The turn moves past the named PARTID whenever a picked burst is
  // taken on.
  reg [NUM_PARTIDS-1:0] partid_waiting_reg;
  wire [NUM_PARTIDS-1:0] partid_waiting;

  // One decode of each head's PARTID serves both the waiting bits and the
  // turn. Each PARTID's bit is its own OR over the heads that carry it, so the
  // heads do not form a chain of indexed updates.
  wire [NumRob*NUM_PARTIDS-1:0] owner;
  genvar part;
  genvar head;
  generate
    for (head = 0; head < NumRob; head = head + 1) begin : g_owner
      for (part = 0; part < NUM_PARTIDS; part = part + 1) begin : g_partid
        localparam [PARTID_W-1:0] PartId = part;
        assign owner[head*NUM_PARTIDS+part] = entry_partid[head*PARTID_W+:PARTID_W] == PartId;
      end
    end

    for (part = 0; part < NUM_PARTIDS; part = part + 1) begin : g_partid_waiting
      wire [NumRob-1:0] carries;
      for (head = 0; head < NumRob; head = head + 1) begin : g_head
        assign carries[head] = owner[head*NUM_PARTIDS+part];
      end
      assign partid_waiting[part] = |(carries & ready_head);
    end
  endgenerate

  // A head whose first row arrives now sets its PARTID's bit in the same
  // update. If that PARTID had no head waiting, the waiting burst is not
  // taken on in the next cycle, because it was picked without the new head
  // and with RREADY high srv takes on a burst every second cycle. That pick
  // is then made again with the new bit, at the cost of one R cycle.
  wire [PARTID_W-1:0] in_partid = entry_partid[in_index*PARTID_W+:PARTID_W];
  wire [NUM_PARTIDS-1:0] in_owner = in_head ? ({{(NUM_PARTIDS - 1) {1'b0}}, 1'b1} << in_partid) :
      {NUM_PARTIDS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      partid_waiting_reg <= {NUM_PARTIDS{1'b0}};
      turn_hold_reg <= 1'b0;
    end else begin
      partid_waiting_reg <= partid_waiting | in_owner;
      turn_hold_reg <= |(in_owner & ~partid_waiting);
    end
  end

  // We make the picks for both outcomes of the guess (1 for a take) and let
  // the guess select the result. Steering the masks with it put the guess
  // logic and its fanout to every mask and request bit in front of both
  // picks on the slowest path of the R channel.
  localparam integer FieldW = RobW + OffsetW + 8 + 3 + 2 + SlotW + 1;
  reg [NumRob*FieldW-1:0] entry_fields;

  always @(*) begin
    for (candidate = 0; candidate < NumRob; candidate = candidate + 1) begin
      entry_fields[candidate*FieldW+:FieldW] = {
        candidate[RobW-1:0],
        offset_reg[candidate],
        len_reg[candidate],
        size_reg[candidate],
        burst_reg[candidate],
        entry_slot[candidate*SlotW+:SlotW],
        entry_burst_error[candidate]
      };
    end
  end

  wire [1:0] startable_any_both;
  wire [2*FieldW-1:0] fields_both;
  wire [2*NumRob-1:0] grant_both;
  wire [2*NumRob-1:0] mask_next_both;
  wire [1:0] partid_any_both;
  wire [2*NUM_PARTIDS-1:0] partid_mask_next_both;

  genvar outcome;
  generate
    for (outcome = 0; outcome < 2; outcome = outcome + 1) begin : g_outcome
      wire [NumRob-1:0] entry_mask = (outcome == 1) ? nxt_mask_reg : pick_mask_reg;
      wire [NUM_PARTIDS-1:0] partid_mask = (outcome == 1) ? nxt_turn_mask_reg : turn_mask_reg;

      // The waiting bits keep the entry of a guessed take, so that its
      // PARTID does not lose the turn when RREADY refuses the take
      wire [NumRob-1:0] startable = (outcome == 1) ? (ready_head & ~nxt_grant_reg) : ready_head;

      wire partid_any;
      wire [NUM_PARTIDS-1:0] partid_turn;
      wire [NUM_PARTIDS-1:0] partid_mask_next;

      bll_ingress_pick #(
          .N(NUM_PARTIDS)
      ) u_partid_turn (
          .request  (partid_waiting_reg),
          .mask     (partid_mask),
          .any      (partid_any),
          .grant    (partid_turn),
          .mask_next(partid_mask_next)
      );

      wire [NumRob-1:0] turn_request;
      for (head = 0; head < NumRob; head = head + 1) begin : g_turn_request
        assign turn_request[head] = startable[head] &&
            |(owner[head*NUM_PARTIDS+:NUM_PARTIDS] & partid_turn);
      end

      // Round-robin over entries, among the named PARTID's heads and among
      // all heads, with one shared pointer. The second pick is used when the
      // named PARTID has no head left, because its bit is a cycle old. Both
      // are prefix-OR scans, since a 128-entry subtracting arbiter was about
      // three times too slow here.
      wire turn_any;
      wire [NumRob-1:0] turn_grant;
      wire [NumRob-1:0] turn_mask_next;
      wire startable_any;
      wire [NumRob-1:0] any_grant;
      wire [NumRob-1:0] any_mask_next;

      bll_ingress_pick #(
          .N(NumRob)
      ) u_turn_pick (
          .request  (turn_request),
          .mask     (entry_mask),
          .any      (turn_any),
          .grant    (turn_grant),
          .mask_next(turn_mask_next)
      );

      bll_ingress_pick #(
          .N(NumRob)
      ) u_any_pick (
          .request  (startable),
          .mask     (entry_mask),
          .any      (startable_any),
          .grant    (any_grant),
          .mask_next(any_mask_next)
      );

      // Fields of both grants, so that the late turn_any selects a few bits
      // and not every grant bit in front of the field mux
      reg [FieldW-1:0] turn_fields;
      reg [FieldW-1:0] any_fields;
      integer entry;

      always @(*) begin
        turn_fields = {FieldW{1'b0}};
        any_fields  = {FieldW{1'b0}};
        for (entry = 0; entry < NumRob; entry = entry + 1) begin
          if (turn_grant[entry]) begin
            turn_fields = turn_fields | entry_fields[entry*FieldW+:FieldW];
          end
          if (any_grant[entry]) begin
            any_fields = any_fields | entry_fields[entry*FieldW+:FieldW];
          end
        end
      end

      assign fields_both[outcome*FieldW+:FieldW] = turn_any ? turn_fields : any_fields;
      assign startable_any_both[outcome] = startable_any;
      assign grant_both[outcome*NumRob+:NumRob] = turn_any ? turn_grant : any_grant;
      assign mask_next_both[outcome*NumRob+:NumRob] = turn_any ? turn_mask_next : any_mask_next;
      assign partid_any_both[outcome] = partid_any;
      assign partid_mask_next_both[outcome*NUM_PARTIDS+:NUM_PARTIDS] = partid_mask_next;
    end
  endgenerate

  wire startable_any = guess_take ? startable_any_both[1] : startable_any_both[0];
  wire [NumRob-1:0] pick_grant = guess_take ? grant_both[NumRob+:NumRob] : grant_both[0+:NumRob];
  wire [NumRob-1:0] pick_mask_next = guess_take ? mask_next_both[NumRob+:NumRob] :
      mask_next_both[0+:NumRob];
  wire partid_any = guess_take ? partid_any_both[1] : partid_any_both[0];
  wire [NUM_PARTIDS-1:0] partid_mask_next = guess_take ?
      partid_mask_next_both[NUM_PARTIDS+:NUM_PARTIDS] : partid_mask_next_both[0+:NUM_PARTIDS];

  // Grant index and the picked entry's fields
  wire [RobW-1:0] pick_index_value;
  wire [OffsetW-1:0] pick_offset;
  wire [7:0] pick_len;
  wire [2:0] pick_size;
  wire [1:0] pick_burst;
  wire [SlotW-1:0] pick_slot;
  wire pick_error;
  assign {pick_index_value, pick_offset, pick_len, pick_size, pick_burst, pick_slot, pick_error} =
      guess_take ? fields_both[FieldW+:FieldW] : fields_both[0+:FieldW];
  assign pick_valid = taken_valid_reg;
  assign pick_index = taken_index_reg;

  // An entry that the incoming beat starts in the same cycle must not also go
  // to the next-burst slot. The pick does not wait for that late decision.
  // Instead, a flag set in the rare cycle where both name the same entry
  // drops the slot again before it can be used.
  always @(posedge clk) begin
    if (!rst_n) begin
      rready_reg      <= 1'b0;
      pick_mask_reg   <= {NumRob{1'b1}};
      turn_mask_reg   <= {NUM_PARTIDS{1'b1}};
      pick_clash_reg  <= 1'b0;
      taken_valid_reg <= 1'b0;
    end else begin
      rready_reg <= s_axi_rready;
      if (take) begin
        pick_mask_reg <= nxt_mask_reg;
        if (nxt_turn_valid_reg) begin
          turn_mask_reg <= nxt_turn_mask_reg;
        end
      end
      pick_clash_reg  <= nxt_load && startable_any && use_in && pick_grant[in_index];
      taken_valid_reg <= take;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      taken_grant_reg <= nxt_grant_reg;
      taken_index_reg <= nxt_index_reg;
    end
  end

  // Slot update. A right guess loads the new pick. A take that was not
  // guessed leaves the slot empty for a cycle, because its pick may name the
  // entry just taken. A guessed take that RREADY then refused keeps the slot.
  always @(posedge clk) begin
    if (!rst_n) begin
      cur_valid_reg <= 1'b0;
      nxt_valid_reg <= 1'b0;
    end else begin
      if (burst_done) begin
        cur_valid_reg <= 1'b0;
      end else if (active_valid) begin
        cur_valid_reg <= 1'b1;
      end
      if (nxt_load) begin
        nxt_valid_reg <= startable_any;
      end else if (take) begin
        nxt_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (active_valid) begin
      cur_index_reg <= active_index;
      cur_len_reg   <= active_len;
      cur_size_reg  <= active_size;
      cur_burst_reg <= active_burst;
      cur_error_reg <= active_error;
      cur_slot_reg  <= active_slot;
      if (beat_fire) begin
        cur_offset_reg <= active_next_offset;
        cur_left_reg   <= active_left - 8'd1;
      end else begin
        cur_offset_reg <= active_offset;
        cur_left_reg   <= active_left;
      end
    end
    if (nxt_load) begin
      nxt_index_reg <= pick_index_value;
      nxt_offset_reg <= pick_offset;
      nxt_len_reg <= pick_len;
      nxt_size_reg <= pick_size;
      nxt_burst_reg <= pick_burst;
      nxt_error_reg <= pick_error;
      nxt_slot_reg <= pick_slot;
      nxt_grant_reg <= pick_grant;
      nxt_mask_reg <= pick_mask_next;
      nxt_turn_valid_reg <= partid_any;
      nxt_turn_mask_reg <= partid_mask_next;
    end
  end

endmodule
