`include "bll_defs.vh"

// Formal harness for the refusal lists: per-slot order of writes
module bll_tagpipe_order_formal #(
    parameter integer SLOT_W = 1,
    parameter integer SEQ_W  = 3,
    parameter integer LOCKS  = 2
) (
    input wire clk,
    input wire rst_n,

    // one T4 event a cycle, a request or a lock pass
    input wire              request,
    input wire              write,
    input wire [SLOT_W-1:0] slot,
    input wire [ SEQ_W-1:0] seq,
    input wire [       1:0] outcome,
    input wire              lock_pass,
    input wire [       1:0] lock_pick,
    input wire              lock_bad,

    // the oldest number a write slot may still use moves on
    input wire              advance,
    input wire [SLOT_W-1:0] advance_slot
);

  localparam integer SLOTS = 1 << SLOT_W;
  localparam integer SEQS = 1 << SEQ_W;
  localparam integer HALF = SEQS / 2;
  localparam integer DEPTH = LOCKS + 1;
  localparam [1:0] OutAccept = 2'd0;
  localparam [1:0] OutLate = 2'd1;
  localparam [1:0] OutNack = 2'd2;

  integer index;
  integer distance;

  // Reset in the first cycle
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  always @(*) if (!started_reg) assume (!rst_n);

  // Partial-write locks as T0 and the data unit hold them
  reg [LOCKS-1:0] lock_valid_reg;
  reg [SLOT_W-1:0] lock_slot_reg[0:LOCKS-1];
  reg [SEQ_W-1:0] lock_seq_reg[0:LOCKS-1];
  reg [1:0] free_lock;
  reg held;

  always @(*) begin
    free_lock = 2'd0;
    held = 1'b0;
    for (index = LOCKS - 1; index >= 0; index = index - 1) begin
      if (!lock_valid_reg[index]) free_lock = index[1:0];
      if (lock_valid_reg[index] && write && (lock_slot_reg[index] == slot) &&
          (lock_seq_reg[index] == seq)) begin
        held = 1'b1;
      end
    end
  end

  // The T4 event the unit sees. A lock pass carries its write's slot and
  // number, and a failed check answers RETRY.
  wire pass_write = lock_pass || write;
  wire [SLOT_W-1:0] pass_slot = lock_pass ? lock_slot_reg[lock_pick] : slot;
  wire [SEQ_W-1:0] pass_seq = lock_pass ? lock_seq_reg[lock_pick] : seq;

  wire refused;
  wire free = request && !refused;
  wire accepted = free && (outcome == OutAccept || outcome == OutLate);
  wire lock_take = free && outcome == OutLate;
  wire refuse = request && (refused || outcome == OutNack);
  wire retry = lock_pass && lock_bad;

  bll_tagpipe_order #(
      .SLOT_W(SLOT_W),
      .SEQ_W (SEQ_W),
      .DEPTH (DEPTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .request(request),
      .write(pass_write),
      .slot(pass_slot),
      .seq(pass_seq),
      .refused(refused),
      .refuse(refuse),
      .retry(retry),
      .accepted(accepted)
  );

  // Write numbers refused and still waiting, as the rule defines them
  reg [SEQS-1:0] waiting_reg[0:SLOTS-1];
  reg [SEQ_W-1:0] base_reg[0:SLOTS-1];
  reg [SEQS-1:0] waiting;
  reg older_waiting;
  reg [SEQ_W:0] waiting_count;

  always @(*) begin
    waiting = waiting_reg[pass_slot];
    older_waiting = 1'b0;
    for (distance = 1; distance < HALF; distance = distance + 1) begin
      if (waiting[pass_seq-distance[SEQ_W-1:0]]) older_waiting = 1'b1;
    end
    waiting_count = {(SEQ_W + 1) {1'b0}};
    for (index = 0; index < SEQS; index = index + 1) begin
      waiting_count = waiting_count + {{SEQ_W{1'b0}}, waiting[index]};
    end
  end

  wire listed = waiting[pass_seq];
  wire listing = pass_write && (retry || (refuse && !refused)) && !listed;
  wire leaving = pass_write && accepted && listed;
  wire [SEQ_W-1:0] window_offset = seq - base_reg[slot];
  wire [SEQ_W-1:0] base_seq = base_reg[advance_slot];
  reg base_locked;

  always @(*) begin
    base_locked = 1'b0;
    for (index = 0; index < LOCKS; index = index + 1) begin
      if (lock_valid_reg[index] && (lock_slot_reg[index] == advance_slot) &&
          (lock_seq_reg[index] == base_seq)) begin
        base_locked = 1'b1;
      end
    end
  end

  // Environment. A write uses numbers within half the sequence space of the
  // oldest one it may still use, never reaches T4 older than every waiting
  // refusal of its slot, and does not come again while it holds a lock.
  // Only partial writes take a lock, and only with one free.
  always @(*) begin
    if (!rst_n) begin
      assume (!request);
      assume (!lock_pass);
      assume (!advance);
    end
    assume (!(request && lock_pass));
    if (lock_pass) assume (lock_pick < LOCKS && lock_valid_reg[lock_pick]);
    if (request) begin
      assume (outcome != 2'd3);
      if (outcome == OutLate) assume (write && (lock_valid_reg != {LOCKS{1'b1}}));
    end
    if (request && write) begin
      assume (window_offset < HALF);
      assume (!held);
      assume (older_waiting || listed || (waiting == {SEQS{1'b0}}));
    end
    if (advance) begin
      assume (!waiting_reg[advance_slot][base_seq] && !base_locked);
      assume (!(request && write && (slot == advance_slot) && (seq == base_seq)));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      lock_valid_reg <= {LOCKS{1'b0}};
      for (index = 0; index < SLOTS; index = index + 1) begin
        waiting_reg[index] <= {SEQS{1'b0}};
        base_reg[index] <= {SEQ_W{1'b0}};
      end
    end else begin
      if (lock_pass) lock_valid_reg[lock_pick] <= 1'b0;
      if (lock_take) begin
        lock_valid_reg[free_lock] <= 1'b1;
        lock_slot_reg[free_lock]  <= slot;
        lock_seq_reg[free_lock]   <= seq;
      end
      if (listing) waiting_reg[pass_slot][pass_seq] <= 1'b1;
      if (leaving) waiting_reg[pass_slot][pass_seq] <= 1'b0;
      if (advance) base_reg[advance_slot] <= base_seq + 1'b1;
    end
  end

  // No write passes an older refused write of its slot that still waits
  always @(*) if (rst_n && pass_write && accepted) assert (!older_waiting);
  always @(*) if (rst_n && request && pass_write && older_waiting) assert (refused);

  // A write is refused only behind an older one
  always @(*) if (rst_n && request && pass_write && refused) assert (older_waiting);

  // A write list holds at most one more number than there are locks
  always @(*) if (rst_n && listing) assert (waiting_count < DEPTH);

  // Reachability, so that no assumption rules out the cases above
  always @(*) begin
    if (rst_n && started_reg) begin
      cover (listing && waiting_count == DEPTH - 1);
      cover (request && pass_write && refused && waiting_count == DEPTH);
      cover (retry && older_waiting && waiting_count == 1);
      cover (accepted && pass_write && listed && waiting_count == DEPTH);
    end
  end

endmodule
