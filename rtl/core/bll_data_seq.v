`include "bll_defs.vh"

// Row sequencer of one data bank. It takes the operation at the queue head
// and decides one row access a cycle, which the bank registers and puts on
// the RAM in the next cycle. A hit read whose first row was already read
// early from the bank inputs (spec_ready) carries on with its second row.
// A started fill that waits for the line-buffer port lets up to four reads
// start ahead of it and keeps its place at the update head meanwhile.
module bll_data_seq #(
    parameter integer BEATS  = 2,
    parameter integer BEAT_W = 1
) (
    input wire clk,
    input wire rst_n,

    // operation at the queue head
    input wire             head_valid,
    input wire             head_read,
    input wire             head_scrub,
    input wire             head_write,
    input wire             head_fill,
    input wire             head_evict,
    input wire             head_needs_victim,
    input wire [BEATS-1:0] rows_merged,
    input wire [BEATS-1:0] rows_written,
    input wire             spec_ready,
    input wire             read_ready,

    // start conditions
    input wire drain,
    input wire quiet,
    input wire line_busy,
    input wire err_room,
    input wire iop_room,
    input wire wres_room,
    input wire slot_free,
    input wire alloc_slot,
    input wire victim_grant,
    input wire lb_grant,
    input wire abort,

    // decisions of this cycle
    output reg              seq_read,
    output reg              seq_write,
    output reg [BEAT_W-1:0] seq_row,
    output reg              seq_first,
    output reg              seq_last,
    output reg [       1:0] seq_kind,
    output reg              start_op,
    output reg              spec_take,
    output reg              pop,
    output reg              slot_alloc,
    output reg              lb_issue,
    output reg [BEAT_W-1:0] lb_row,
    output reg              fill_done_push,
    output reg              abort_clear,

    // state
    output reg  [       2:0] state_reg,
    output wire              op_slot,
    output wire              give_way,
    output wire              fill_started,
    output wire              fill_row_last,
    output reg  [BEAT_W-1:0] write_row
);

  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_READ = 3'd1;
  localparam [2:0] S_WAIT = 3'd2;
  localparam [2:0] S_WRITE = 3'd3;
  localparam [2:0] S_VICTIM = 3'd4;
  localparam [2:0] S_LB_WAIT = 3'd5;
  localparam [2:0] S_FILL = 3'd6;
  localparam [2:0] S_WAIT_LAST = 3'd7;

  localparam [1:0] K_READ = 2'd0;
  localparam [1:0] K_SCRUB = 2'd1;
  localparam [1:0] K_WRITE = 2'd2;
  localparam [1:0] K_VICTIM = 2'd3;

  localparam [BEATS-1:0] ALL_ROWS = {BEATS{1'b1}};
  localparam integer LAST_ROW_VALUE = BEATS - 1;
  localparam [BEAT_W-1:0] LAST_ROW = LAST_ROW_VALUE[BEAT_W-1:0];
  localparam [BEATS-1:0] LATER_ROWS = ALL_ROWS & ~{{(BEATS - 1) {1'b0}}, 1'b1};
  localparam [2:0] FILL_YIELDS = 3'd4;

  // Lowest set bit of a row set
  function [BEAT_W-1:0] lowest_row;
    input [BEATS-1:0] rows;
    integer index;
    begin
      lowest_row = {BEAT_W{1'b0}};
      for (index = BEATS - 1; index >= 0; index = index - 1) begin
        if (rows[index]) begin
          lowest_row = index[BEAT_W-1:0];
        end
      end
    end
  endfunction

  function [BEATS-1:0] row_bit;
    input [BEAT_W-1:0] row;
    begin
      row_bit = {{(BEATS - 1) {1'b0}}, 1'b1} << row;
    end
  endfunction

  reg [2:0] state_next;
  reg [BEATS-1:0] todo_reg;
  reg [BEATS-1:0] todo_next;
  reg [1:0] kind_reg;
  reg [1:0] kind_next;
  reg op_slot_reg;
  reg op_slot_next;
  reg [BEAT_W-1:0] fill_row_reg;
  reg [BEAT_W-1:0] fill_row_next;
  reg started_reg;
  reg [2:0] yields_reg;

  assign op_slot = op_slot_reg;
  assign fill_row_last = (fill_row_reg == LAST_ROW);
  assign fill_started = started_reg;

  // Give-way of a waiting fill. read_ready is a flop, so the port request
  // that this gates sees no logic of the read start decision.
  assign give_way = (state_reg == S_LB_WAIT) && read_ready && (yields_reg != FILL_YIELDS);
  wire try_read = give_way || ((state_reg == S_IDLE) && head_valid && (head_read || head_scrub));

  // Row of a write in this cycle, from the state alone. The write data and
  // its encoder hang off this row, so it must not wait for the grants and
  // start conditions that set seq_row.
  always @(*) begin
    case (state_reg)
      S_FILL:  write_row = fill_row_reg;
      S_IDLE:  write_row = lowest_row(rows_written);
      default: write_row = lowest_row(todo_reg);
    endcase
  end

  always @(*) begin
    state_next = state_reg;
    todo_next = todo_reg;
    kind_next = kind_reg;
    op_slot_next = op_slot_reg;
    fill_row_next = fill_row_reg;
    seq_read = 1'b0;
    seq_write = 1'b0;
    seq_row = lowest_row(todo_reg);
    seq_first = 1'b0;
    seq_last = (todo_reg == row_bit(seq_row));
    seq_kind = kind_reg;
    start_op = 1'b0;
    spec_take = 1'b0;
    pop = 1'b0;
    slot_alloc = 1'b0;
    lb_issue = 1'b0;
    lb_row = {BEAT_W{1'b0}};
    fill_done_push = 1'b0;
    abort_clear = 1'b0;

    if (try_read) begin
      // Hit read or scrub, every row. A fill that gives way stays at the
      // update head, and one whose read cannot start after all goes on
      // waiting.
      if (!drain && !line_busy && err_room && iop_room && (head_scrub || slot_free)) begin
        seq_kind = head_read ? K_READ : K_SCRUB;
        kind_next = seq_kind;
        start_op = 1'b1;
        slot_alloc = head_read;
        op_slot_next = alloc_slot;
        if (spec_ready) begin
          // row 0 is on the RAM this cycle, go on with row 1
          spec_take = 1'b1;
          seq_read = (LATER_ROWS != {BEATS{1'b0}});
          seq_row = lowest_row(LATER_ROWS);
          seq_last = (LATER_ROWS == row_bit(seq_row));
          todo_next = LATER_ROWS & ~row_bit(seq_row);
          pop = !seq_read || seq_last;
          state_next = pop ? S_IDLE : S_READ;
        end else begin
          seq_read = 1'b1;
          seq_row = {BEAT_W{1'b0}};
          seq_first = 1'b1;
          seq_last = 1'b0;
          todo_next = LATER_ROWS;
          state_next = S_READ;
        end
      end
    end else begin
      case (state_reg)
        S_IDLE: begin
          if (head_valid && head_write && rows_merged != {BEATS{1'b0}}) begin
            // merged rows are read first
            if (!drain && !line_busy && err_room && wres_room) begin
              seq_read = 1'b1;
              seq_row = lowest_row(rows_merged);
              seq_first = 1'b1;
              seq_last = (rows_merged == row_bit(seq_row));
              seq_kind = K_WRITE;
              kind_next = K_WRITE;
              start_op = 1'b1;
              todo_next = rows_merged & ~row_bit(seq_row);
              state_next = seq_last ? S_WAIT : S_READ;
            end
          end else if (head_valid && head_write && rows_written != {BEATS{1'b0}}) begin
            // whole rows only
            if (quiet) begin
              seq_write = 1'b1;
              seq_row = lowest_row(rows_written);
              seq_last = (rows_written == row_bit(seq_row));
              abort_clear = 1'b1;
              todo_next = rows_written & ~row_bit(seq_row);
              pop = seq_last;
              state_next = seq_last ? S_IDLE : S_WRITE;
            end
          end else if (head_valid && head_needs_victim) begin
            if (victim_grant) begin
              seq_read = 1'b1;
              seq_row = {BEAT_W{1'b0}};
              seq_first = 1'b1;
              seq_last = 1'b0;
              seq_kind = K_VICTIM;
              kind_next = K_VICTIM;
              start_op = 1'b1;
              todo_next = LATER_ROWS;
              state_next = S_VICTIM;
            end
          end else if (head_valid && head_fill) begin
            // The line buffer is asked for from S_LB_WAIT only, which keeps the
            // queue choice off the path to lb_rd.
            state_next = S_LB_WAIT;
          end else if (head_valid) begin
            // empty write or unknown operation
            pop = 1'b1;
          end
        end

        S_READ: begin
          if (!drain) begin
            seq_read  = 1'b1;
            todo_next = todo_reg & ~row_bit(seq_row);
            if (seq_last) begin
              if (kind_reg == K_WRITE) begin
                state_next = S_WAIT;
              end else begin
                pop = 1'b1;
                state_next = S_IDLE;
              end
            end
          end
        end

        // The last merged row is checked two cycles after its read was
        // decided, and the write rows wait for its verdict and saved data.
        S_WAIT: begin
          state_next = S_WAIT_LAST;
        end

        S_WAIT_LAST: begin
          todo_next  = rows_written;
          state_next = S_WRITE;
        end

        S_WRITE: begin
          if (abort) begin
            pop = 1'b1;
            state_next = S_IDLE;
          end else begin
            seq_write = 1'b1;
            todo_next = todo_reg & ~row_bit(seq_row);
            if (seq_last) begin
              pop = 1'b1;
              state_next = S_IDLE;
            end
          end
        end

        S_VICTIM: begin
          seq_read  = 1'b1;
          todo_next = todo_reg & ~row_bit(seq_row);
          if (seq_last) begin
            pop = head_evict;
            state_next = head_evict ? S_IDLE : S_LB_WAIT;
          end
        end

        S_LB_WAIT: begin
          if (lb_grant) begin
            lb_issue = 1'b1;
            fill_row_next = {BEAT_W{1'b0}};
            state_next = S_FILL;
          end
        end

        S_FILL: begin
          seq_write = 1'b1;
          seq_row   = fill_row_reg;
          if (fill_row_reg != LAST_ROW) begin
            lb_issue = 1'b1;
            lb_row = fill_row_reg + 1'b1;
            fill_row_next = fill_row_reg + 1'b1;
          end else begin
            pop = 1'b1;
            fill_done_push = 1'b1;
            state_next = S_IDLE;
          end
        end

        default: begin
          state_next = S_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= S_IDLE;
      todo_reg <= {BEATS{1'b0}};
      kind_reg <= K_READ;
      op_slot_reg <= 1'b0;
      fill_row_reg <= {BEAT_W{1'b0}};
      started_reg <= 1'b0;
      yields_reg <= 3'd0;
    end else begin
      state_reg <= state_next;
      todo_reg <= todo_next;
      kind_reg <= kind_next;
      op_slot_reg <= op_slot_next;
      fill_row_reg <= fill_row_next;

      // Started fill and the reads that started after it
      if (fill_done_push) begin
        started_reg <= 1'b0;
        yields_reg  <= 3'd0;
      end else begin
        if (state_next == S_LB_WAIT) begin
          started_reg <= 1'b1;
        end
        if (start_op && started_reg && (yields_reg != FILL_YIELDS)) begin
          yields_reg <= yields_reg + 3'd1;
        end
      end
    end
  end

endmodule
