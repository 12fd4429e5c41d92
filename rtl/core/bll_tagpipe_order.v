`include "bll_defs.vh"

// Refusal lists of the ID slots at T4. Every slot keeps the sequence numbers
// of its refused requests that still wait, oldest first, and a request of the
// slot other than the head is refused. Only the head is compared at T4. Write
// slots keep DEPTH - 1 more numbers behind it, because the late RETRYs of
// their partial writes can overlap, and a read slot keeps the head alone.
module bll_tagpipe_order #(
    parameter integer SLOT_W = 5,
    parameter integer SEQ_W  = 8,
    parameter integer DEPTH  = 9
) (
    input wire clk,
    input wire rst_n,

    // request or lock pass in T4
    input  wire              request,
    input  wire              write,
    input  wire [SLOT_W-1:0] slot,
    input  wire [ SEQ_W-1:0] seq,
    output wire              refused,

    // answer in T4
    input wire refuse,
    input wire retry,
    input wire accepted
);

  localparam integer SLOTS = 1 << SLOT_W;
  localparam integer LISTS = 2 * SLOTS;
  localparam integer TAIL = DEPTH - 1;
  localparam integer COUNT_W = $clog2(DEPTH);
  localparam [COUNT_W-1:0] COUNT_ONE = 1;

  reg [LISTS-1:0] head_valid_reg;
  reg [SEQ_W-1:0] head_seq_reg[0:LISTS-1];
  reg [COUNT_W-1:0] count_reg[0:SLOTS-1];
  reg [SEQ_W-1:0] tail_seq_reg[0:SLOTS*TAIL-1];

  // Head of the slot
  wire [SLOT_W:0] list = {write, slot};
  wire head_valid = head_valid_reg[list];
  wire [SEQ_W-1:0] head_seq = head_seq_reg[list];
  wire is_head = head_valid && (head_seq == seq);

  assign refused = request && head_valid && !is_head;

  // Write list of the slot
  wire [COUNT_W-1:0] count = count_reg[slot];
  wire [SEQ_W-1:0] head_distance = head_seq - seq;
  wire before_head = (head_distance != {SEQ_W{1'b0}}) && !head_distance[SEQ_W-1];
  reg [SEQ_W-1:0] tail[0:TAIL-1];
  reg [TAIL-1:0] tail_older;
  reg [SEQ_W-1:0] distance;
  integer entry;

  always @(*) begin
    for (entry = 0; entry < TAIL; entry = entry + 1) begin
      tail[entry] = tail_seq_reg[slot*TAIL+entry];
      distance = seq - tail[entry];
      tail_older[entry] = (entry < count) && (distance != {SEQ_W{1'b0}}) && !distance[SEQ_W-1];
    end
  end

  // Next lists: the number put in front of the head, put in order behind it,
  // or the head taken off
  reg [SEQ_W-1:0] front_tail[0:TAIL-1];
  reg [SEQ_W-1:0] insert_tail[0:TAIL-1];
  reg [SEQ_W-1:0] pop_tail[0:TAIL-1];

  always @(*) begin
    front_tail[0]  = head_seq;
    insert_tail[0] = tail_older[0] ? tail[0] : seq;
    for (entry = 1; entry < TAIL; entry = entry + 1) begin
      front_tail[entry] = tail[entry-1];
      if (tail_older[entry]) begin
        insert_tail[entry] = tail[entry];
      end else if (tail_older[entry-1]) begin
        insert_tail[entry] = seq;
      end else begin
        insert_tail[entry] = tail[entry-1];
      end
    end
    for (entry = 0; entry < TAIL - 1; entry = entry + 1) begin
      pop_tail[entry] = tail[entry+1];
    end
    pop_tail[TAIL-1] = tail[TAIL-1];
  end

  // A refusal older than the head goes in front of it, in a read list in its
  // place. Behind the head only a write RETRY is listed, since any other
  // refusal there is a NACK_ORDER that the head already covers.
  wire add = (refuse || retry) && !is_head && (!head_valid || before_head || retry);
  wire add_first = add && !head_valid;
  wire add_front = add && head_valid && before_head;
  wire add_behind = add && head_valid && !before_head;
  wire remove = accepted && is_head;
  wire remove_last = remove && (!write || (count == {COUNT_W{1'b0}}));
  wire tail_update = write && (add_front || add_behind || (remove && !remove_last));

  always @(posedge clk) begin
    if (!rst_n) begin
      head_valid_reg <= {LISTS{1'b0}};
      for (entry = 0; entry < SLOTS; entry = entry + 1) begin
        count_reg[entry] <= {COUNT_W{1'b0}};
      end
    end else begin
      if (add_first) begin
        head_valid_reg[list] <= 1'b1;
      end else if (remove_last) begin
        head_valid_reg[list] <= 1'b0;
      end
      if (tail_update) begin
        count_reg[slot] <= remove ? count - COUNT_ONE : count + COUNT_ONE;
      end
    end
  end

  always @(posedge clk) begin
    if (add_first || add_front) begin
      head_seq_reg[list] <= seq;
    end else if (remove && !remove_last) begin
      head_seq_reg[list] <= tail[0];
    end
    if (tail_update) begin
      for (entry = 0; entry < TAIL; entry = entry + 1) begin
        if (add_front) begin
          tail_seq_reg[slot*TAIL+entry] <= front_tail[entry];
        end else if (add_behind) begin
          tail_seq_reg[slot*TAIL+entry] <= insert_tail[entry];
        end else begin
          tail_seq_reg[slot*TAIL+entry] <= pop_tail[entry];
        end
      end
    end
  end

endmodule
