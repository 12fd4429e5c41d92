`include "bll_defs.vh"

// Checks for the refusal lists, with a copy of every write slot's waiting refusals
module bll_tagpipe_order_sva #(
    parameter integer SLOT_W = 5,
    parameter integer SEQ_W  = 8,
    parameter integer DEPTH  = 9
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     request,
    input wire                     write,
    input wire [       SLOT_W-1:0] slot,
    input wire [        SEQ_W-1:0] seq,
    input wire                     refused,
    input wire                     refuse,
    input wire                     retry,
    input wire                     accepted,
    input wire                     add_front,
    input wire                     add_behind,
    input wire [$clog2(DEPTH)-1:0] count
);

  localparam integer SLOTS = 1 << SLOT_W;
  localparam integer SEQS = 1 << SEQ_W;
  localparam integer HALF = SEQS / 2;
  localparam integer COUNT_W = $clog2(DEPTH);
  localparam integer TAIL = DEPTH - 1;
  localparam [COUNT_W-1:0] TAIL_FULL = TAIL[COUNT_W-1:0];

  // Write numbers refused and still waiting, per slot. A NACK_ORDER is not
  // one of them, since the write ahead of it waits.
  reg [SEQS-1:0] waiting_reg[0:SLOTS-1];
  reg [7:0] waiting_count_reg[0:SLOTS-1];
  integer index;

  wire [SEQS-1:0] waiting = waiting_reg[slot];
  wire [7:0] waiting_count = waiting_count_reg[slot];
  wire listed = waiting[seq];
  wire listing = write && (retry || (refuse && !refused)) && !listed;
  wire leaving = write && accepted && listed;

  function automatic older_in(input [SEQS-1:0] numbers, input [SEQ_W-1:0] number);
    integer distance;
    begin
      older_in = 1'b0;
      for (distance = 1; distance < HALF; distance = distance + 1) begin
        if (numbers[number-distance[SEQ_W-1:0]]) older_in = 1'b1;
      end
    end
  endfunction

  wire older_waiting = older_in(waiting, seq);

  always @(posedge clk) begin
    if (!rst_n) begin
      for (index = 0; index < SLOTS; index = index + 1) begin
        waiting_reg[index] <= {SEQS{1'b0}};
        waiting_count_reg[index] <= 8'd0;
      end
    end else if (listing) begin
      waiting_reg[slot][seq]  <= 1'b1;
      waiting_count_reg[slot] <= waiting_count + 8'd1;
    end else if (leaving) begin
      waiting_reg[slot][seq]  <= 1'b0;
      waiting_count_reg[slot] <= waiting_count - 8'd1;
    end
  end

  // No write passes an older refused write of its slot that still waits
  a_write_order :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      write && accepted |-> !older_waiting);
  a_refused_behind_older :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      request && write && older_waiting |-> refused);

  // A write is refused only behind an older one, so no write reaches T4
  // ahead of the head of its list
  a_refused_only_behind_older :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      request && write && refused |-> older_waiting);

  // A write list holds at most DEPTH numbers, and a read list one
  a_write_list_bound :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      listing |-> waiting_count < DEPTH[7:0]);
  a_list_room :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      write && (add_front || add_behind) |-> count < TAIL_FULL);
  a_read_list_head :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) !write |-> !add_behind);

endmodule

bind bll_tagpipe_order bll_tagpipe_order_sva #(
    .SLOT_W(SLOT_W),
    .SEQ_W (SEQ_W),
    .DEPTH (DEPTH)
) u_order_sva (
    .clk(clk),
    .rst_n(rst_n),
    .request(request),
    .write(write),
    .slot(slot),
    .seq(seq),
    .refused(refused),
    .refuse(refuse),
    .retry(retry),
    .accepted(accepted),
    .add_front(add_front),
    .add_behind(add_behind),
    .count(count)
);
