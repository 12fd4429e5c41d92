`include "bll_defs.vh"

// Read misses waiting for an MSHR, up to eight, kept in age order by an age
// matrix. An MSHR that frees passes straight to the oldest waiting miss of its
// PARTID when the reservation rules allow it (the hand-over), and otherwise a
// waiting miss takes a free MSHR once its PARTID may allocate (the take). The
// take is chosen a cycle ahead from registers and checked again in its own
// cycle, so the flags toward the tagpipe only need that registered choice.
// A hand-over can also be staged when the beat before a line's last crosses
// the memory port. The staged entry is claimed, its read goes to memory with
// the last beat, and it takes the MSHR when that beat reaches the unit.
// A waiting miss does not close its line. The T2 line is compared here and
// carried to T4, where an allocation of the line takes the entry along. A
// write-through of the line marks the entry with its record, and the MSHR the
// entry gets later reads memory only after that record's B.
module bll_mshr_wait #(
    parameter integer PARTID_W    = 5,
    parameter integer NUM_PARTIDS = 1 << PARTID_W,
    parameter integer BEATS       = 2,
    parameter integer MSHR_IDX_W  = `BLL_MSHR_IDX_W,
    parameter integer NUM_WAIT    = `BLL_NUM_WAIT,
    parameter integer LINE_W      = `BLL_LINE_W,
    parameter integer WREC_W      = `BLL_WREC_IDX_W
) (
    input wire clk,
    input wire rst_n,

    // ALLOC_WAIT from T4
    input wire                     enq_valid,
    input wire [       LINE_W-1:0] enq_line,
    input wire [     PARTID_W-1:0] enq_partid,
    input wire [`BLL_HANDLE_W-1:0] enq_handle,
    input wire [        BEATS-1:0] enq_rows,

    // T2 line, and a staged entry of it for the CAM
    input  wire              cam_valid,
    input  wire [LINE_W-1:0] cam_line,
    output wire              cam_staged,

    // T4 operations on the line of a waiting miss
    output wire                     line_wait,
    input  wire                     adopt_valid,
    output wire [`BLL_HANDLE_W-1:0] adopt_handle,
    output wire [        BEATS-1:0] adopt_rows,
    output wire                     adopt_tracked,
    input  wire                     mark_valid,
    input  wire [       WREC_W-1:0] mark_wrec,
    input  wire                     mem_b_valid,
    input  wire [       WREC_W-1:0] mem_b_wrec,

    // budget compares of this cycle
    input wire [NUM_PARTIDS-1:0] alloc_ok,
    input wire [NUM_PARTIDS-1:0] under_cap,
    input wire [NUM_PARTIDS-1:0] within_cap,
    input wire [NUM_PARTIDS-1:0] under_reserve,
    input wire [NUM_PARTIDS-1:0] within_reserve,
    input wire                   pool_fits,

    // T4 reads refused an MSHR, and reads given an MSHR or an entry
    input wire                refuse_valid,
    input wire                refuse_record,
    input wire                accept_valid,
    input wire [PARTID_W-1:0] mop_partid,

    // admission and the PARTIDs that wait, registered
    output wire [NUM_PARTIDS-1:0] wait_ok,
    output wire [NUM_PARTIDS-1:0] wait_any,
    output wire [NUM_PARTIDS-1:0] wait_limit,
    output wire [NUM_PARTIDS-1:0] own_hold,
    output wire [            3:0] wait_free,

    // take
    output wire                     take_hold,
    output wire                     take_valid,
    output wire [       LINE_W-1:0] take_line,
    output wire [     PARTID_W-1:0] take_partid,
    output wire [`BLL_HANDLE_W-1:0] take_handle,
    output wire [        BEATS-1:0] take_rows,
    output wire                     take_tracked,

    // record held over to the MSHR at a take
    output wire              take_record_valid,
    output wire [WREC_W-1:0] take_record,

    // hand-over on a free
    input  wire                     free_valid,
    input  wire [     PARTID_W-1:0] free_partid,
    output wire                     handover_valid,
    output wire [       LINE_W-1:0] handover_line,
    output wire [`BLL_HANDLE_W-1:0] handover_handle,
    output wire [        BEATS-1:0] handover_rows,
    output wire                     handover_tracked,
    output wire                     handover_record_valid,
    output wire [       WREC_W-1:0] handover_record,

    // hand-over staged at the memory port
    input  wire                   stage_beat,
    input  wire [ MSHR_IDX_W-1:0] stage_mshr,
    input  wire [   PARTID_W-1:0] stage_partid,
    input  wire [NUM_PARTIDS-1:0] stage_egress_ok,
    input  wire                   stage_room,
    input  wire                   mem_r_valid,
    input  wire                   mem_r_last,
    input  wire [ MSHR_IDX_W-1:0] mem_r_mshr,
    output wire                   stage_go,
    output wire [     LINE_W-1:0] stage_line,
    output wire                   stage_done,

    // walk-end snapshot
    input  wire                mt_snap,
    input  wire                mt_snap_all,
    input  wire [PARTID_W-1:0] mt_snap_partid,
    output wire                wait_pending,

    output wire line_event
);

  localparam integer NumWait = NUM_WAIT;
  localparam integer HandleW = `BLL_HANDLE_W;

  reg [NumWait-1:0] valid_reg;
  reg [NumWait-1:0] tracked_reg;
  reg [NumWait-1:0] older_reg[0:NumWait-1];
  reg [LINE_W-1:0] line_reg[0:NumWait-1];
  reg [PARTID_W-1:0] partid_reg[0:NumWait-1];
  reg [HandleW-1:0] handle_reg[0:NumWait-1];
  reg [BEATS-1:0] rows_reg[0:NumWait-1];
  reg [NUM_PARTIDS-1:0] hold_reg;
  reg [NUM_PARTIDS-1:0] own_hold_reg;
  reg [NUM_PARTIDS-1:0] hold_epoch_reg;
  reg [5:0] epoch_count_reg;
  reg epoch_reg;
  reg take_hold_reg;
  reg [NumWait-1:0] take_pick_reg;
  reg room_one_reg;
  reg room_three_reg;
  reg [NUM_PARTIDS-1:0] wait_any_reg;
  reg [NUM_PARTIDS-1:0] wait_alone_reg;
  reg [3:0] free_reg;
  reg event_reg;
  reg stage_valid_reg;
  reg [NumWait-1:0] claim_reg;
  reg [MSHR_IDX_W-1:0] stage_mshr_reg;
  reg [NumWait-1:0] stage_ready_reg;
  reg [NumWait-1:0] stage_second_reg;
  reg [NumWait-1:0] t3_hit_reg;
  reg [NumWait-1:0] t4_hit_reg;
  reg [NumWait-1:0] record_hold_reg;
  reg [WREC_W-1:0] record_reg[0:NumWait-1];

  // Per-entry views of the PARTID flags
  reg [NumWait-1:0] entry_alloc_ok;
  reg [NumWait-1:0] entry_under_cap;
  reg [NumWait-1:0] entry_within_cap;
  reg [NumWait-1:0] entry_under_reserve;
  reg [NumWait-1:0] entry_within_reserve;
  reg [NumWait-1:0] entry_own_hold;
  reg [NumWait-1:0] entry_hold_other;
  reg [NumWait-1:0] same_partid[0:NumWait-1];

  // A hold counts only while its PARTID is below its cap and has no waiting
  // miss. A PARTID that waits allocates through its waiting misses in age
  // order, and its holds would otherwise block the takes of every other one.
  wire [NUM_PARTIDS-1:0] hold_live = hold_reg & under_cap & ~wait_any_reg;

  always @(*) begin : b_entry_flags
    integer entry;
    integer other;
    reg [NUM_PARTIDS-1:0] others;

    for (entry = 0; entry < NumWait; entry = entry + 1) begin
      entry_alloc_ok[entry] = alloc_ok[partid_reg[entry]];
      entry_under_cap[entry] = under_cap[partid_reg[entry]];
      entry_within_cap[entry] = within_cap[partid_reg[entry]];
      entry_under_reserve[entry] = under_reserve[partid_reg[entry]];
      entry_within_reserve[entry] = within_reserve[partid_reg[entry]];
      entry_own_hold[entry] = own_hold_reg[partid_reg[entry]];
      others = hold_live;
      others[partid_reg[entry]] = 1'b0;
      entry_hold_other[entry] = |others;
      for (other = 0; other < NumWait; other = other + 1) begin
        same_partid[entry][other] = (partid_reg[other] == partid_reg[entry]);
      end
    end
  end

  // Lines at T2 to T4
  // An entry whose line is in the tagpipe gets no MSHR until T4 has passed,
  // so that the T4 operation still finds it. The lock comes from the compare
  // and registers only, beside the late free and port inputs. A locked entry
  // still counts as its PARTID's oldest, so a free meanwhile is not passed to
  // a younger miss.
  reg [NumWait-1:0] t2_hit;

  always @(*) begin : b_t2_hit
    integer entry;

    for (entry = 0; entry < NumWait; entry = entry + 1) begin
      t2_hit[entry] = cam_valid && valid_reg[entry] && (line_reg[entry] == cam_line);
    end
  end

  wire [NumWait-1:0] t2_lock = t2_hit & ~claim_reg;
  wire [NumWait-1:0] locked = t2_lock | t3_hit_reg | t4_hit_reg;

  assign cam_staged = |(t2_hit & claim_reg);
  assign line_wait  = |t4_hit_reg;

  // Write-through marks, and the marks that a B ends in this cycle
  reg [NumWait-1:0] record_live;

  always @(*) begin : b_record_live
    integer entry;

    for (entry = 0; entry < NumWait; entry = entry + 1) begin
      record_live[entry] = record_hold_reg[entry] && !(mem_b_valid && (mem_b_wrec == record_reg[entry]));
    end
  end

  wire [NumWait-1:0] adopt_sel = adopt_valid ? t4_hit_reg : {NumWait{1'b0}};
  wire [NumWait-1:0] mark_sel = mark_valid ? t4_hit_reg : {NumWait{1'b0}};

  // Take in this cycle, checked against the flags of this cycle
  wire [NumWait-1:0] take_ready = entry_alloc_ok & ~entry_own_hold & ~claim_reg & ~locked &
      (entry_under_reserve | ~entry_hold_other);
  wire [NumWait-1:0] take_check = take_pick_reg & valid_reg & take_ready;
  assign take_valid = take_hold_reg && (|take_check);
  wire [NumWait-1:0] take_sel = take_valid ? take_pick_reg : {NumWait{1'b0}};
  wire [NumWait-1:0] live = valid_reg & ~take_sel & ~adopt_sel;
  wire [NumWait-1:0] open = live & ~claim_reg;

  // Hand-over candidates, one per PARTID at most, formed from registers. The
  // free and its PARTID arrive late and only pick among them. A claimed entry
  // is no candidate and counts as served. The second entry of each PARTID is
  // kept for a stage in a cycle whose free is handed to the first.
  reg  [NumWait-1:0] first_of_partid;
  reg  [NumWait-1:0] second_of_partid;
  reg  [NumWait-1:0] handover_ok;
  reg  [NumWait-1:0] second_ok;

  always @(*) begin : b_handover
    integer entry;
    reg older_other;
    reg [NumWait-1:0] older_same;
    reg rules_ok;

    for (entry = 0; entry < NumWait; entry = entry + 1) begin
      older_same = open & older_reg[entry] & same_partid[entry];
      first_of_partid[entry] = open[entry] && !(|older_same);
      second_of_partid[entry] = open[entry] && (|older_same) && !(|(older_same & (older_same - 1'b1)));
      older_other = |(open & older_reg[entry] & ~same_partid[entry] & entry_under_cap);
      rules_ok = entry_within_cap[entry] && !entry_own_hold[entry] &&
          (entry_within_reserve[entry] || (pool_fits && !older_other && !entry_hold_other[entry]));
      handover_ok[entry] = first_of_partid[entry] && !locked[entry] && rules_ok;
      second_ok[entry] = second_of_partid[entry] && !locked[entry] && rules_ok;
    end
  end

  // Take for the next cycle, the oldest first entry whose PARTID may allocate
  reg [NumWait-1:0] take_pick_next;

  always @(*) begin : b_take_next
    integer entry;
    reg [NumWait-1:0] ready;

    ready = first_of_partid & take_ready;
    for (entry = 0; entry < NumWait; entry = entry + 1) begin
      take_pick_next[entry] = ready[entry] && !(|(ready & older_reg[entry]));
    end
  end

  // The staged MSHR's last beat hands it to the claimed entry
  assign stage_done = stage_valid_reg && mem_r_valid && mem_r_last && (mem_r_mshr == stage_mshr_reg);

  reg [NumWait-1:0] handover_hit;

  always @(*) begin : b_handover_hit
    integer entry;

    for (entry = 0; entry < NumWait; entry = entry + 1) begin
      handover_hit[entry] = stage_done ? claim_reg[entry] :
          (free_valid && handover_ok[entry] && (partid_reg[entry] == free_partid));
    end
  end

  assign handover_valid = |handover_hit;

  // Stage. The candidates were formed a cycle earlier, so the port beat only
  // selects by the MSHR's PARTID. An entry taken or handed over since then is
  // no longer valid, and the entry of this cycle's take is left out. When
  // another MSHR of the PARTID frees and is handed over in this cycle, the
  // stage goes to the second entry instead.
  reg [NumWait-1:0] stage_hit;

  always @(*) begin : b_stage
    integer entry;
    reg same_free;

    for (entry = 0; entry < NumWait; entry = entry + 1) begin
      same_free = !stage_done && (|(handover_hit & same_partid[entry]));
      stage_hit[entry] = (same_free ? stage_second_reg[entry] : stage_ready_reg[entry]) &&
          valid_reg[entry] && !claim_reg[entry] && !locked[entry] && !record_hold_reg[entry] &&
          !take_pick_reg[entry] && !handover_hit[entry] &&
          stage_egress_ok[partid_reg[entry]] && (partid_reg[entry] == stage_partid);
    end
  end

  wire stage_free = !stage_valid_reg || stage_done;
  assign stage_go = stage_beat && stage_free && stage_room && (|stage_hit);

  // Snapshot bits as they stand after this cycle's snapshot
  reg [NumWait-1:0] tracked_now;

  always @(*) begin : b_tracked
    integer entry;

    for (entry = 0; entry < NumWait; entry = entry + 1) begin
      tracked_now[entry] = mt_snap ? (valid_reg[entry] &&
          (mt_snap_all || (partid_reg[entry] == mt_snap_partid))) : tracked_reg[entry];
    end
  end

  // Entry fields out through one-hot muxes
  reg [LINE_W-1:0] take_line_mux;
  reg [PARTID_W-1:0] take_partid_mux;
  reg [HandleW-1:0] take_handle_mux;
  reg [BEATS-1:0] take_rows_mux;
  reg [LINE_W-1:0] handover_line_mux;
  reg [HandleW-1:0] handover_handle_mux;
  reg [BEATS-1:0] handover_rows_mux;
  reg [LINE_W-1:0] stage_line_mux;
  reg [HandleW-1:0] adopt_handle_mux;
  reg [BEATS-1:0] adopt_rows_mux;
  reg [WREC_W-1:0] take_record_mux;
  reg [WREC_W-1:0] handover_record_mux;

  always @(*) begin : b_fields
    integer entry;

    take_line_mux = {LINE_W{1'b0}};
    take_partid_mux = {PARTID_W{1'b0}};
    take_handle_mux = {HandleW{1'b0}};
    take_rows_mux = {BEATS{1'b0}};
    handover_line_mux = {LINE_W{1'b0}};
    handover_handle_mux = {HandleW{1'b0}};
    handover_rows_mux = {BEATS{1'b0}};
    stage_line_mux = {LINE_W{1'b0}};
    adopt_handle_mux = {HandleW{1'b0}};
    adopt_rows_mux = {BEATS{1'b0}};
    take_record_mux = {WREC_W{1'b0}};
    handover_record_mux = {WREC_W{1'b0}};
    for (entry = 0; entry < NumWait; entry = entry + 1) begin
      take_line_mux = take_line_mux | ({LINE_W{take_pick_reg[entry]}} & line_reg[entry]);
      take_partid_mux = take_partid_mux | ({PARTID_W{take_pick_reg[entry]}} & partid_reg[entry]);
      take_handle_mux = take_handle_mux | ({HandleW{take_pick_reg[entry]}} & handle_reg[entry]);
      take_rows_mux = take_rows_mux | ({BEATS{take_pick_reg[entry]}} & rows_reg[entry]);
      handover_line_mux = handover_line_mux | ({LINE_W{handover_hit[entry]}} & line_reg[entry]);
      handover_handle_mux = handover_handle_mux |
          ({HandleW{handover_hit[entry]}} & handle_reg[entry]);
      handover_rows_mux = handover_rows_mux | ({BEATS{handover_hit[entry]}} & rows_reg[entry]);
      stage_line_mux = stage_line_mux | ({LINE_W{stage_hit[entry]}} & line_reg[entry]);
      adopt_handle_mux = adopt_handle_mux | ({HandleW{t4_hit_reg[entry]}} & handle_reg[entry]);
      adopt_rows_mux = adopt_rows_mux | ({BEATS{t4_hit_reg[entry]}} & rows_reg[entry]);
      take_record_mux = take_record_mux | ({WREC_W{take_pick_reg[entry]}} & record_reg[entry]);
      handover_record_mux = handover_record_mux | ({WREC_W{handover_hit[entry]}} & record_reg[entry]);
    end
  end

  assign take_hold = take_hold_reg;
  assign take_line = take_line_mux;
  assign take_partid = take_partid_mux;
  assign take_handle = take_handle_mux;
  assign take_rows = take_rows_mux;
  assign take_tracked = |(take_sel & tracked_now);
  assign handover_line = handover_line_mux;
  assign handover_handle = handover_handle_mux;
  assign handover_rows = handover_rows_mux;
  assign handover_tracked = |(handover_hit & tracked_now);
  assign stage_line = stage_line_mux;
  assign adopt_handle = adopt_handle_mux;
  assign adopt_rows = adopt_rows_mux;
  assign adopt_tracked = |(adopt_sel & tracked_now);
  assign take_record_valid = |(take_sel & record_live);
  assign take_record = take_record_mux;
  assign handover_record_valid = |(handover_hit & record_live);
  assign handover_record = handover_record_mux;

  // New entry in the lowest free slot
  reg [NumWait-1:0] enq_slot;

  always @(*) begin : b_slot
    integer entry;
    reg found;

    enq_slot = {NumWait{1'b0}};
    found = 1'b0;
    for (entry = 0; entry < NumWait; entry = entry + 1) begin
      if (!valid_reg[entry] && !found) begin
        enq_slot[entry] = 1'b1;
        found = 1'b1;
      end
    end
  end

  wire [NumWait-1:0] enq_bit = enq_valid ? enq_slot : {NumWait{1'b0}};

  // Room for the next cycle. An entry handed over counts as free one cycle
  // later, which keeps the late free off this path.
  reg [3:0] free_base;

  always @(*) begin : b_room
    integer entry;

    free_base = 4'd0;
    for (entry = 0; entry < NumWait; entry = entry + 1) begin
      free_base = free_base + {3'd0, !live[entry]};
    end
  end

  wire [3:0] free_next = free_base - {3'd0, enq_valid};
  wire room_one_next = enq_valid ? (free_base >= 4'd2) : (free_base >= 4'd1);
  wire room_three_next = enq_valid ? (free_base >= 4'd4) : (free_base >= 4'd3);

  // PARTIDs with a waiting miss after this cycle, hand-overs not subtracted
  reg [NUM_PARTIDS-1:0] wait_any_next;

  always @(*) begin : b_wait_any
    integer entry;

    wait_any_next = {NUM_PARTIDS{1'b0}};
    for (entry = 0; entry < NumWait; entry = entry + 1) begin
      if (live[entry]) begin
        wait_any_next[partid_reg[entry]] = 1'b1;
      end
    end
    if (enq_valid) begin
      wait_any_next[enq_partid] = 1'b1;
    end
  end

  // A PARTID that already waits takes a further entry only while three are
  // free, so that another PARTID still finds room. With no other PARTID
  // waiting or holding it may fill the queue.
  wire [NUM_PARTIDS-1:0] wait_limit_now = wait_any_reg & ~wait_alone_reg;

  assign wait_ok = within_cap & ((wait_limit_now & {NUM_PARTIDS{room_three_reg}}) |
      (~wait_limit_now & {NUM_PARTIDS{room_one_reg}}));
  assign wait_limit = wait_limit_now;

  // Holds. A read refused an MSHR while its PARTID is below its cap holds
  // the hand-overs and takes of other PARTIDs above their reservations. One
  // refused for a write record of its line also holds its own PARTID, so that
  // a free of it counts and the read can allocate at T4. A hold ends when a
  // read of the PARTID allocates or waits, or at the end of the 64-cycle epoch
  // after the one in which it was last set.
  wire epoch_end = (epoch_count_reg == 6'd63);
  reg [NUM_PARTIDS-1:0] hold_next;
  reg [NUM_PARTIDS-1:0] own_hold_next;
  reg [NUM_PARTIDS-1:0] hold_epoch_next;

  always @(*) begin : b_hold
    integer partid;
    reg stale;

    for (partid = 0; partid < NUM_PARTIDS; partid = partid + 1) begin
      stale = epoch_end && (hold_epoch_reg[partid] != epoch_reg);
      hold_next[partid] = hold_reg[partid] && !stale;
      own_hold_next[partid] = own_hold_reg[partid] && !stale;
      hold_epoch_next[partid] = hold_epoch_reg[partid];
      if (mop_partid == partid[PARTID_W-1:0]) begin
        if (refuse_valid && (under_cap[partid] || refuse_record)) begin
          hold_next[partid] = hold_next[partid] || under_cap[partid];
          own_hold_next[partid] = own_hold_next[partid] || refuse_record;
          hold_epoch_next[partid] = epoch_reg;
        end else if (accept_valid) begin
          hold_next[partid] = 1'b0;
          own_hold_next[partid] = 1'b0;
        end
      end
    end
  end

  // PARTIDs alone after this cycle, with no other PARTID waiting or holding
  reg [NUM_PARTIDS-1:0] wait_alone_next;

  always @(*) begin : b_alone
    integer partid;
    reg [NUM_PARTIDS-1:0] others;

    for (partid = 0; partid < NUM_PARTIDS; partid = partid + 1) begin
      others = wait_any_next | hold_next;
      others[partid] = 1'b0;
      wait_alone_next[partid] = !(|others);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {NumWait{1'b0}};
      tracked_reg <= {NumWait{1'b0}};
      hold_reg <= {NUM_PARTIDS{1'b0}};
      own_hold_reg <= {NUM_PARTIDS{1'b0}};
      hold_epoch_reg <= {NUM_PARTIDS{1'b0}};
      epoch_count_reg <= 6'd0;
      epoch_reg <= 1'b0;
      take_hold_reg <= 1'b0;
      take_pick_reg <= {NumWait{1'b0}};
      room_one_reg <= 1'b0;
      room_three_reg <= 1'b0;
      wait_any_reg <= {NUM_PARTIDS{1'b0}};
      wait_alone_reg <= {NUM_PARTIDS{1'b0}};
      free_reg <= 4'd0;
      event_reg <= 1'b0;
      stage_valid_reg <= 1'b0;
      claim_reg <= {NumWait{1'b0}};
      stage_mshr_reg <= {MSHR_IDX_W{1'b0}};
      stage_ready_reg <= {NumWait{1'b0}};
      stage_second_reg <= {NumWait{1'b0}};
      t3_hit_reg <= {NumWait{1'b0}};
      t4_hit_reg <= {NumWait{1'b0}};
    end else begin
      valid_reg <= (live & ~handover_hit) | enq_bit;
      tracked_reg <= tracked_now & live & ~handover_hit & ~enq_bit;
      take_hold_reg <= |take_pick_next;
      take_pick_reg <= take_pick_next;
      room_one_reg <= room_one_next;
      room_three_reg <= room_three_next;
      wait_any_reg <= wait_any_next;
      wait_alone_reg <= wait_alone_next;
      free_reg <= free_next;
      event_reg <= take_valid || handover_valid;
      hold_reg <= hold_next;
      own_hold_reg <= own_hold_next;
      hold_epoch_reg <= hold_epoch_next;
      epoch_count_reg <= epoch_count_reg + 6'd1;
      if (epoch_end) begin
        epoch_reg <= !epoch_reg;
      end
      stage_ready_reg <= handover_ok;
      t3_hit_reg <= t2_lock & live & ~handover_hit;
      t4_hit_reg <= t3_hit_reg & live & ~handover_hit;
      stage_second_reg <= second_ok;
      if (stage_go) begin
        stage_valid_reg <= 1'b1;
        claim_reg <= stage_hit;
        stage_mshr_reg <= stage_mshr;
      end else if (stage_done) begin
        stage_valid_reg <= 1'b0;
        claim_reg <= {NumWait{1'b0}};
      end
    end
  end

  // Write-through marks. The records of one line reach memory in order, so
  // the youngest one is kept and its B ends the mark. A new mark wins over a
  // B in the same cycle.
  always @(posedge clk) begin
    if (!rst_n) begin
      record_hold_reg <= {NumWait{1'b0}};
    end else begin
      record_hold_reg <= (record_live & ~enq_bit) | mark_sel;
    end
  end

  always @(posedge clk) begin : b_record_store
    integer entry;

    for (entry = 0; entry < NumWait; entry = entry + 1) begin
      if (mark_sel[entry]) begin
        record_reg[entry] <= mark_wrec;
      end
    end
  end

  // A new entry is younger than every other
  always @(posedge clk) begin : b_age
    integer entry;

    for (entry = 0; entry < NumWait; entry = entry + 1) begin
      if (enq_bit[entry]) begin
        older_reg[entry] <= valid_reg;
      end else begin
        older_reg[entry] <= older_reg[entry] & ~enq_bit;
      end
    end
  end

  always @(posedge clk) begin : b_fields_store
    integer entry;

    for (entry = 0; entry < NumWait; entry = entry + 1) begin
      if (enq_bit[entry]) begin
        line_reg[entry]   <= enq_line;
        partid_reg[entry] <= enq_partid;
        handle_reg[entry] <= enq_handle;
        rows_reg[entry]   <= enq_rows;
      end
    end
  end

  assign wait_any = wait_any_reg;
  assign own_hold = own_hold_reg;
  assign wait_free = free_reg;
  assign wait_pending = |tracked_reg;
  assign line_event = event_reg;

endmodule
