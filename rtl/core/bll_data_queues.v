`include "bll_defs.vh"

// Read and update queues of one data bank. Hit reads and scrubs go to the
// read queue unless an update of their set and way is queued or running, and
// the sequencer takes the read head first. The update head goes when no read
// can start or after four reads in a row, but never while a read of its set
// and way is queued, so every set and way keeps its arrival order. A fill
// that gives way to a read hands the head to the read queue for that cycle.
module bll_data_queues #(
    parameter integer SET_W    = 11,
    parameter integer PARTID_W = 5
) (
    input wire clk,
    input wire rst_n,

    // operations from T4
    output wire                       afull,
    input  wire                       op_valid,
    input  wire [     `BLL_DOP_W-1:0] op_op,
    input  wire [          SET_W-1:0] op_set,
    input  wire [     `BLL_WAY_W-1:0] op_way,
    input  wire [    `BLL_LINE_W-1:0] op_line,
    input  wire [       PARTID_W-1:0] op_partid,
    input  wire [  `BLL_HANDLE_W-1:0] op_handle,
    input  wire [`BLL_LINE_BYTES-1:0] op_mask,
    input  wire [ `BLL_LINE_BITS-1:0] op_wdata,
    input  wire                       op_clean,
    input  wire [  `BLL_LB_IDX_W-1:0] op_lb,
    input  wire [ `BLL_WBB_IDX_W-1:0] op_wbb,
    input  wire                       op_victim_dirty,
    input  wire [    `BLL_LINE_W-1:0] op_victim_line,
    input  wire [       PARTID_W-1:0] op_victim_partid,

    // sequencer
    input  wire idle,
    input  wire read_room,
    input  wire hit_room,
    input  wire start,
    input  wire pop,
    input  wire give_way,
    output wire read_ready,
    output wire read_empty,
    output wire head_from_read,

    // operation at the head
    output wire                       head_valid,
    output wire [     `BLL_DOP_W-1:0] head_op,
    output wire [          SET_W-1:0] head_set,
    output wire [     `BLL_WAY_W-1:0] head_way,
    output wire [    `BLL_LINE_W-1:0] head_line,
    output wire [       PARTID_W-1:0] head_partid,
    output wire [  `BLL_HANDLE_W-1:0] head_handle,
    output wire [`BLL_LINE_BYTES-1:0] head_mask,
    output wire [ `BLL_LINE_BITS-1:0] head_wdata,
    output wire                       head_clean,
    output wire [  `BLL_LB_IDX_W-1:0] head_lb,
    output wire [ `BLL_WBB_IDX_W-1:0] head_wbb,
    output wire                       head_victim_dirty,
    output wire [    `BLL_LINE_W-1:0] head_victim_line,
    output wire [       PARTID_W-1:0] head_victim_partid
);

  localparam integer SET_HI_W = SET_W - `BLL_BANK_W;

  // The tagpipe stops at T0 on afull, and up to five operations (T0 to T4)
  // can still arrive after the flag rises.
  localparam integer QUEUE_DEPTH = `BLL_DATA_Q_DEPTH;
  localparam integer QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam integer LATE_OPS = 5;
  localparam integer AFULL_ABOVE = QUEUE_DEPTH - LATE_OPS;
  localparam integer OP_W = `BLL_DOP_W + SET_W + `BLL_WAY_W + `BLL_LINE_W + PARTID_W +
      `BLL_HANDLE_W + `BLL_LINE_BYTES + `BLL_LINE_BITS + 1 + `BLL_LB_IDX_W + `BLL_WBB_IDX_W + 1 +
      `BLL_LINE_W + PARTID_W;

  // The queues' s_ready outputs are only read by the bound checker, which
  // shows that afull keeps both queues from overflowing.
  /* verilator lint_off UNUSEDSIGNAL */
  wire read_queue_ready;
  wire update_queue_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  localparam integer KEY_W = SET_HI_W + `BLL_WAY_W;
  localparam integer READ_W = `BLL_DOP_W + SET_W + `BLL_WAY_W + `BLL_LINE_W + PARTID_W +
      `BLL_HANDLE_W + 1;
  localparam integer READ_TURNS = 4;

  wire [QUEUE_COUNT_W-1:0] read_count;
  wire [QUEUE_COUNT_W-1:0] update_count;
  wire read_head_valid;
  wire update_head_valid;
  wire [READ_W-1:0] read_head_data;
  wire [OP_W-1:0] update_head_data;
  wire read_pop;
  wire update_pop;
  wire [KEY_W-1:0] op_key = {op_set[SET_W-1:`BLL_BANK_W], op_way};
  wire op_is_read = (op_op == `BLL_DOP_READ) || (op_op == `BLL_DOP_SCRUB);
  wire op_behind_update;
  wire read_push = op_valid && op_is_read && !op_behind_update;
  wire update_push = op_valid && !read_push;

  bll_data_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(READ_W)
  ) u_read_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_load(op_valid),
      .s_valid(read_push),
      .s_ready(read_queue_ready),
      .s_data({op_op, op_set, op_way, op_line, op_partid, op_handle, op_clean}),
      .m_valid(read_head_valid),
      .m_ready(read_pop),
      .m_data(read_head_data),
      .count(read_count)
  );

  bll_data_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(OP_W)
  ) u_update_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_load(op_valid),
      .s_valid(update_push),
      .s_ready(update_queue_ready),
      .s_data({
        op_op,
        op_set,
        op_way,
        op_line,
        op_partid,
        op_handle,
        op_mask,
        op_wdata,
        op_clean,
        op_lb,
        op_wbb,
        op_victim_dirty,
        op_victim_line,
        op_victim_partid
      }),
      .m_valid(update_head_valid),
      .m_ready(update_pop),
      .m_data(update_head_data),
      .count(update_count)
  );

  // Read head
  wire [`BLL_DOP_W-1:0] read_op;
  wire [SET_W-1:0] read_set;
  wire [`BLL_WAY_W-1:0] read_way;
  wire [`BLL_LINE_W-1:0] read_line;
  wire [PARTID_W-1:0] read_partid;
  wire [`BLL_HANDLE_W-1:0] read_handle;
  wire read_clean;

  assign {read_op, read_set, read_way, read_line, read_partid, read_handle, read_clean} =
      read_head_data;

  // Update head
  wire [`BLL_DOP_W-1:0] update_op;
  wire [SET_W-1:0] update_set;
  wire [`BLL_WAY_W-1:0] update_way;
  wire [`BLL_LINE_W-1:0] update_line;
  wire [PARTID_W-1:0] update_partid;
  wire [`BLL_HANDLE_W-1:0] update_handle;
  wire [`BLL_LINE_BYTES-1:0] update_mask;
  wire [`BLL_LINE_BITS-1:0] update_wdata;
  wire update_clean;
  wire [`BLL_LB_IDX_W-1:0] update_lb;
  wire [`BLL_WBB_IDX_W-1:0] update_wbb;
  wire update_victim_dirty;
  wire [`BLL_LINE_W-1:0] update_victim_line;
  wire [PARTID_W-1:0] update_victim_partid;

  assign {update_op, update_set, update_way, update_line, update_partid, update_handle, update_mask,
          update_wdata, update_clean, update_lb, update_wbb, update_victim_dirty,
          update_victim_line, update_victim_partid} = update_head_data;

  // Set and way of every queued operation
  wire [KEY_W-1:0] update_key = {update_set[SET_W-1:`BLL_BANK_W], update_way};
  wire update_behind_read;

  bll_data_keys #(
      .DEPTH(QUEUE_DEPTH),
      .KEY_W(KEY_W)
  ) u_update_keys (
      .clk(clk),
      .rst_n(rst_n),
      .load(op_valid),
      .push(update_push),
      .push_key(op_key),
      .pop(update_pop),
      .match_key(op_key),
      .match(op_behind_update)
  );

  bll_data_keys #(
      .DEPTH(QUEUE_DEPTH),
      .KEY_W(KEY_W)
  ) u_read_keys (
      .clk(clk),
      .rst_n(rst_n),
      .load(op_valid),
      .push(read_push),
      .push_key(op_key),
      .pop(read_pop),
      .match_key(update_key),
      .match(update_behind_read)
  );

  // Queue choice. In an idle cycle the read head goes first if it can start.
  // The update head goes when no read can, or after four reads in a row,
  // and never while a read of its set and way is queued.
  reg [2:0] read_turns_reg;
  reg from_read_reg;
  wire read_can_start = read_head_valid && read_room && ((read_op == `BLL_DOP_SCRUB) || hit_room);
  wire update_may_start = update_head_valid && !update_behind_read;
  wire update_turn = (read_turns_reg == READ_TURNS[2:0]);
  wire idle_pick_update = update_may_start && (!read_can_start || update_turn);
  wire idle_pick_read = read_head_valid && !idle_pick_update;
  wire from_read = idle ? idle_pick_read : (from_read_reg || give_way);

  // Read head for a waiting fill, one cycle ahead. A read that arrives now
  // counts, because it is at the head in the next cycle. After a give-way
  // whose read did not start, the head goes back to the fill, which asks
  // for the port once before it gives way again.
  reg read_ready_reg;
  wire read_next = read_push || (read_head_valid && !read_pop);
  wire give_way_missed = give_way && !start;
  wire read_ready_next = read_next && read_room && hit_room && !give_way_missed;

  assign read_ready = read_ready_reg;

  assign head_valid = from_read ? read_head_valid :
      (update_head_valid && (!idle || idle_pick_update));
  assign read_pop = pop && from_read;
  assign read_empty = (read_count == {QUEUE_COUNT_W{1'b0}});
  assign head_from_read = from_read;
  assign update_pop = pop && !from_read;

  assign head_op = from_read ? read_op : update_op;
  assign head_set = from_read ? read_set : update_set;
  assign head_way = from_read ? read_way : update_way;
  assign head_line = from_read ? read_line : update_line;
  assign head_partid = from_read ? read_partid : update_partid;
  assign head_handle = from_read ? read_handle : update_handle;
  assign head_mask = from_read ? {`BLL_LINE_BYTES{1'b0}} : update_mask;
  assign head_wdata = update_wdata;
  assign head_clean = from_read ? read_clean : update_clean;
  assign head_lb = update_lb;
  assign head_wbb = update_wbb;
  assign head_victim_dirty = !from_read && update_victim_dirty;
  assign head_victim_line = update_victim_line;
  assign head_victim_partid = update_victim_partid;

  // Each queue keeps the whole margin for the operations still in T0 to T4
  assign afull = (read_count > AFULL_ABOVE[QUEUE_COUNT_W-1:0]) ||
      (update_count > AFULL_ABOVE[QUEUE_COUNT_W-1:0]);


  always @(posedge clk) begin
    if (!rst_n) begin
      from_read_reg  <= 1'b0;
      read_turns_reg <= 3'd0;
      read_ready_reg <= 1'b0;
    end else begin
      from_read_reg  <= from_read && !give_way_missed;
      read_ready_reg <= read_ready_next;
      if (!update_head_valid || update_pop) begin
        read_turns_reg <= 3'd0;
      end else if (start && from_read && (read_turns_reg != READ_TURNS[2:0])) begin
        read_turns_reg <= read_turns_reg + 3'd1;
      end
    end
  end

endmodule
