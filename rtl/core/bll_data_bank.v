`include "bll_defs.vh"

// One data bank with its operation queue, row sequencer and SECDED check.
// Operations run in arrival order at one RAM row a cycle, and every row read
// is checked in the cycle its data leaves the RAM. Hit reads collect their
// beats in return slots, and rows with a corrected word are written back from
// the row store before any later write of the bank.
module bll_data_bank #(
    parameter integer SET_W      = 11,
    parameter integer DATA_W     = 256,
    parameter integer PARTID_W   = 5,
    parameter integer BEATS      = `BLL_LINE_BITS / DATA_W,
    parameter integer BEAT_W     = (BEATS > 2) ? 2 : 1,
    parameter integer WORDS_BEAT = DATA_W / 64,
    parameter integer ROW_W      = SET_W - `BLL_BANK_W + `BLL_WAY_W + BEAT_W,
    parameter integer CODE_W     = WORDS_BEAT * `BLL_WORD_CODE_W,
    parameter integer ERR_W      = `BLL_ERR_W + `BLL_LINE_W + PARTID_W + `BLL_WAY_W + 8,
    parameter integer IOP_W      = 1 + `BLL_LINE_W + `BLL_WAY_W + `BLL_HANDLE_W,
    parameter integer WRES_W     = 4 + `BLL_HANDLE_W + SET_W + `BLL_WAY_W
) (
    input wire clk,
    input wire rst_n,

    // operations of this bank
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

    // RAM port
    output wire              ram_en,
    output wire              ram_we,
    output wire [ ROW_W-1:0] ram_addr,
    output wire [CODE_W-1:0] ram_wdata,
    input  wire [CODE_W-1:0] ram_rdata,

    // victim read-out, one bank at a time
    output wire                      victim_request,
    input  wire                      victim_grant,
    output wire                      victim_busy,
    input  wire                      victim_busy_any,
    output wire                      victim_valid,
    output wire [`BLL_WBB_IDX_W-1:0] victim_wbb,
    output wire [        BEAT_W-1:0] victim_beat,
    output wire [        DATA_W-1:0] victim_data,
    output wire [    WORDS_BEAT-1:0] victim_poison,
    output wire                      victim_last,

    // line buffer reads, one bank at a time
    output wire                     lb_request,
    input  wire                     lb_grant,
    output wire                     lb_busy,
    input  wire                     lb_busy_any,
    output wire                     lb_rd_valid,
    output wire [`BLL_LB_IDX_W-1:0] lb_rd_lb,
    output wire [       BEAT_W-1:0] lb_rd_beat,
    input  wire [       DATA_W-1:0] lb_rd_data,

    // checked hit line
    output wire                      ret_valid,
    output wire [ `BLL_HANDLE_W-1:0] ret_handle,
    output wire                      ret_err,
    output wire [`BLL_LINE_BITS-1:0] ret_line,
    input  wire                      ret_done,

    // results
    output wire                     err_valid,
    input  wire                     err_ready,
    output wire [        ERR_W-1:0] err_data,
    output wire                     iop_valid,
    input  wire                     iop_ready,
    output wire [        IOP_W-1:0] iop_data,
    output wire                     wres_valid,
    input  wire                     wres_ready,
    output wire [       WRES_W-1:0] wres_data,
    output wire                     fill_done_valid,
    input  wire                     fill_done_ready,
    output wire [`BLL_LB_IDX_W-1:0] fill_done_lb
);

  localparam integer SET_HI_W = SET_W - `BLL_BANK_W;
  localparam integer ROW_BYTES = DATA_W / 8;
  localparam integer CHECK_W = `BLL_WORD_ECC_W;
  localparam integer LINE_WORDS = `BLL_WORDS;

  // Operation queue. The tagpipe stops at T0 on afull, and up to five
  // operations (T0 to T4) can still arrive after the flag rises.
  localparam integer QUEUE_DEPTH = `BLL_DATA_Q_DEPTH;
  localparam integer QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam integer LATE_OPS = 5;
  localparam integer AFULL_ABOVE = QUEUE_DEPTH - LATE_OPS;
  localparam integer OP_W = `BLL_DOP_W + SET_W + `BLL_WAY_W + `BLL_LINE_W + PARTID_W +
      `BLL_HANDLE_W + `BLL_LINE_BYTES + `BLL_LINE_BITS + 1 + `BLL_LB_IDX_W + `BLL_WBB_IDX_W + 1 +
      `BLL_LINE_W + PARTID_W;

  // Result queues
  localparam integer ERR_DEPTH = 4;
  localparam integer IOP_DEPTH = 2;
  localparam integer WRES_DEPTH = 2;
  localparam integer FILL_DONE_DEPTH = 2;
  localparam integer ERR_COUNT_W = $clog2(ERR_DEPTH + 1);
  localparam integer IOP_COUNT_W = $clog2(IOP_DEPTH + 1);
  localparam integer WRES_COUNT_W = $clog2(WRES_DEPTH + 1);
  localparam integer FILL_DONE_COUNT_W = $clog2(FILL_DONE_DEPTH + 1);
  localparam integer OPEN_W = 2;

  // Sequencer states
  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_READ = 3'd1;
  localparam [2:0] S_WAIT = 3'd2;
  localparam [2:0] S_WRITE = 3'd3;
  localparam [2:0] S_VICTIM = 3'd4;
  localparam [2:0] S_LB_WAIT = 3'd5;
  localparam [2:0] S_FILL = 3'd6;

  // Kinds of row read
  localparam [1:0] K_READ = 2'd0;
  localparam [1:0] K_SCRUB = 2'd1;
  localparam [1:0] K_WRITE = 2'd2;
  localparam [1:0] K_VICTIM = 2'd3;

  localparam [BEATS-1:0] ALL_ROWS = {BEATS{1'b1}};
  localparam integer LAST_ROW_VALUE = BEATS - 1;
  localparam [BEAT_W-1:0] LAST_ROW = LAST_ROW_VALUE[BEAT_W-1:0];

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

  // The queues' s_ready outputs are only read by the bound checker, which
  // shows that the start conditions keep every queue from overflowing.
  /* verilator lint_off UNUSEDSIGNAL */
  wire queue_ready;
  wire err_ready_in;
  wire iop_ready_in;
  wire wres_ready_in;
  wire fill_done_ready_in;
  /* verilator lint_on UNUSEDSIGNAL */

  // Queue
  wire [QUEUE_COUNT_W-1:0] queue_count;
  wire head_valid;
  wire head_pop;
  wire [OP_W-1:0] head_data;

  wire [`BLL_DOP_W-1:0] head_op;
  wire [SET_W-1:0] head_set;
  wire [`BLL_WAY_W-1:0] head_way;
  wire [`BLL_LINE_W-1:0] head_line;
  wire [PARTID_W-1:0] head_partid;
  wire [`BLL_HANDLE_W-1:0] head_handle;
  wire [`BLL_LINE_BYTES-1:0] head_mask;
  wire [`BLL_LINE_BITS-1:0] head_wdata;
  wire head_clean;
  wire [`BLL_LB_IDX_W-1:0] head_lb;
  wire [`BLL_WBB_IDX_W-1:0] head_wbb;
  wire head_victim_dirty;
  wire [`BLL_LINE_W-1:0] head_victim_line;
  wire [PARTID_W-1:0] head_victim_partid;

  bll_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(OP_W)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(op_valid),
      .s_ready(queue_ready),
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
      .m_valid(head_valid),
      .m_ready(head_pop),
      .m_data(head_data),
      .count(queue_count)
  );

  assign {head_op, head_set, head_way, head_line, head_partid, head_handle, head_mask, head_wdata,
          head_clean, head_lb, head_wbb, head_victim_dirty, head_victim_line,
          head_victim_partid} = head_data;

  assign afull = (queue_count > AFULL_ABOVE[QUEUE_COUNT_W-1:0]);

  wire [SET_HI_W-1:0] head_set_hi = head_set[SET_W-1:`BLL_BANK_W];

  // Write mask shape
  reg [LINE_WORDS-1:0] word_partial;
  reg [LINE_WORDS-1:0] word_full;
  reg [BEATS-1:0] rows_written;
  reg [BEATS-1:0] rows_merged;
  integer word_index;
  integer row_index;

  always @(*) begin
    for (word_index = 0; word_index < LINE_WORDS; word_index = word_index + 1) begin
      word_full[word_index] = &head_mask[word_index*8+:8];
      word_partial[word_index] = |head_mask[word_index*8+:8] && !word_full[word_index];
    end
    for (row_index = 0; row_index < BEATS; row_index = row_index + 1) begin
      rows_written[row_index] = |head_mask[row_index*ROW_BYTES+:ROW_BYTES];
      rows_merged[row_index] = rows_written[row_index] && !(&head_mask[row_index*ROW_BYTES+:ROW_BYTES]);
    end
  end

  wire head_has_partial = |word_partial;

  // Sequencer and result state
  reg [2:0] state_reg;
  reg [2:0] state_next;
  reg [BEATS-1:0] todo_reg;
  reg [BEATS-1:0] todo_next;
  reg [1:0] kind_reg;
  reg [1:0] kind_next;
  reg op_slot_reg;
  reg op_slot_next;
  reg [BEAT_W-1:0] fill_row_reg;
  reg [BEAT_W-1:0] fill_row_next;
  reg abort_reg;
  reg [OPEN_W-1:0] open_ops_reg;

  reg [BEATS-1:0] fix_pending_reg;
  reg [ROW_W-1:0] fix_addr_reg[0:BEATS-1];
  reg [DATA_W-1:0] saved_data_reg[0:BEATS-1];
  reg [WORDS_BEAT*CHECK_W-1:0] saved_check_reg[0:BEATS-1];
  reg [WORDS_BEAT-1:0] saved_bad_reg[0:BEATS-1];

  // Decode context, one row read in flight
  reg ctx_valid_reg;
  reg [1:0] ctx_kind_reg;
  reg [BEAT_W-1:0] ctx_row_reg;
  reg ctx_first_reg;
  reg ctx_last_reg;
  reg ctx_slot_reg;
  reg [`BLL_HANDLE_W-1:0] ctx_handle_reg;
  reg [`BLL_LINE_W-1:0] ctx_line_reg;
  reg [PARTID_W-1:0] ctx_partid_reg;
  reg [SET_W-1:0] ctx_set_reg;
  reg [`BLL_WAY_W-1:0] ctx_way_reg;
  reg ctx_clean_reg;
  reg ctx_has_partial_reg;
  reg [WORDS_BEAT-1:0] ctx_checked_reg;
  reg [`BLL_WBB_IDX_W-1:0] ctx_wbb_reg;

  reg acc_single_reg;
  reg acc_double_reg;
  reg acc_found_reg;
  reg [CHECK_W-1:0] acc_syndrome_reg;

  // Result queue levels
  wire [ERR_COUNT_W-1:0] err_count;
  wire [IOP_COUNT_W-1:0] iop_count;
  wire [WRES_COUNT_W-1:0] wres_count;
  wire [FILL_DONE_COUNT_W-1:0] fill_done_count;

  // A started operation can still push one entry into each result queue, so
  // an operation starts only if the queues hold room for every open one.
  wire err_room = ({{(32 - ERR_COUNT_W) {1'b0}}, err_count} +
                   {{(32 - OPEN_W) {1'b0}}, open_ops_reg}) < ERR_DEPTH;
  wire iop_room = ({{(32 - IOP_COUNT_W) {1'b0}}, iop_count} +
                   {{(32 - OPEN_W) {1'b0}}, open_ops_reg}) < IOP_DEPTH;
  wire wres_room = ({{(32 - WRES_COUNT_W) {1'b0}}, wres_count} +
                    {{(32 - OPEN_W) {1'b0}}, open_ops_reg}) < WRES_DEPTH;
  wire fill_done_room = ({{(32 - FILL_DONE_COUNT_W) {1'b0}}, fill_done_count} < FILL_DONE_DEPTH);
  wire slot_free;
  wire alloc_slot;

  // Fix write-back goes first. An operation that writes rows or reads a
  // victim waits until no fix is pending or can still appear, so a fix never
  // lands on top of newer data.
  wire drain = |fix_pending_reg;
  wire [BEAT_W-1:0] drain_row = lowest_row(fix_pending_reg);
  wire fix_in_flight = ctx_valid_reg && (ctx_kind_reg == K_READ || ctx_kind_reg == K_SCRUB);
  wire quiet = !drain && !fix_in_flight;

  wire head_read = (head_op == `BLL_DOP_READ);
  wire head_scrub = (head_op == `BLL_DOP_SCRUB);
  wire head_write = (head_op == `BLL_DOP_WRITE);
  wire head_fill = (head_op == `BLL_DOP_FILL);
  wire head_evict = (head_op == `BLL_DOP_EVICT);
  wire head_needs_victim = head_evict || (head_fill && head_victim_dirty);

  wire idle_victim = (state_reg == S_IDLE) && head_valid && head_needs_victim;
  wire idle_fill = (state_reg == S_IDLE) && head_valid && head_fill && !head_victim_dirty;

  assign victim_request = idle_victim && quiet && err_room && !victim_busy_any;
  assign lb_request = (idle_fill || state_reg == S_LB_WAIT) && quiet && fill_done_room &&
      !lb_busy_any;
  assign victim_busy = (state_reg == S_VICTIM);
  assign lb_busy = (state_reg == S_FILL) && (fill_row_reg != LAST_ROW);

  reg seq_read;
  reg seq_write;
  reg [BEAT_W-1:0] seq_row;
  reg seq_first;
  reg seq_last;
  reg [1:0] seq_kind;
  reg start_op;
  reg pop;
  reg slot_alloc;
  reg lb_issue;
  reg [BEAT_W-1:0] lb_row;
  reg fill_done_push;
  reg abort_clear;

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
    pop = 1'b0;
    slot_alloc = 1'b0;
    lb_issue = 1'b0;
    lb_row = {BEAT_W{1'b0}};
    fill_done_push = 1'b0;
    abort_clear = 1'b0;

    case (state_reg)
      S_IDLE: begin
        if (head_valid && (head_read || head_scrub)) begin
          if (!drain && err_room && iop_room && (head_scrub || slot_free)) begin
            // hit read or scrub, every row
            seq_read = 1'b1;
            seq_row = {BEAT_W{1'b0}};
            seq_first = 1'b1;
            seq_last = 1'b0;
            seq_kind = head_read ? K_READ : K_SCRUB;
            kind_next = seq_kind;
            start_op = 1'b1;
            slot_alloc = head_read;
            op_slot_next = alloc_slot;
            todo_next = ALL_ROWS & ~row_bit({BEAT_W{1'b0}});
            state_next = S_READ;
          end
        end else if (head_valid && head_write && rows_merged != {BEATS{1'b0}}) begin
          // merged rows are read first
          if (!drain && err_room && wres_room) begin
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
            todo_next = ALL_ROWS & ~row_bit({BEAT_W{1'b0}});
            state_next = S_VICTIM;
          end
        end else if (head_valid && head_fill) begin
          if (lb_grant) begin
            lb_issue = 1'b1;
            fill_row_next = {BEAT_W{1'b0}};
            state_next = S_FILL;
          end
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

      S_WAIT: begin
        todo_next  = rows_written;
        state_next = S_WRITE;
      end

      S_WRITE: begin
        if (abort_reg) begin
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

  assign head_pop = pop;

  assign lb_rd_valid = lb_issue;
  assign lb_rd_lb = head_lb;
  assign lb_rd_beat = lb_row;

  // Row write data
  reg [DATA_W-1:0] write_plain;
  reg [WORDS_BEAT*CHECK_W-1:0] write_check;
  reg [WORDS_BEAT-1:0] write_keep;
  reg [ROW_W-1:0] write_addr;
  reg [ROW_BYTES-1:0] row_mask;
  reg [DATA_W-1:0] row_new;
  integer byte_index;
  integer lane;

  always @(*) begin
    row_mask = head_mask[seq_row*ROW_BYTES+:ROW_BYTES];
    row_new = head_wdata[seq_row*DATA_W+:DATA_W];
    write_check = saved_check_reg[seq_row];
    write_keep = {WORDS_BEAT{1'b0}};
    write_addr = {head_set_hi, head_way, seq_row};
    if (drain) begin
      write_plain = saved_data_reg[drain_row];
      write_check = saved_check_reg[drain_row];
      write_keep  = saved_bad_reg[drain_row];
      write_addr  = fix_addr_reg[drain_row];
    end else if (state_reg == S_FILL) begin
      write_plain = lb_rd_data;
    end else begin
      // Merge new bytes over the checked old row. A bad old word stays as
      // stored unless the write covers it whole.
      if (rows_merged[seq_row]) begin
        for (lane = 0; lane < WORDS_BEAT; lane = lane + 1) begin
          write_keep[lane] = saved_bad_reg[seq_row][lane] && !(&row_mask[lane*8+:8]);
        end
      end
      write_plain = saved_data_reg[seq_row];
      for (byte_index = 0; byte_index < ROW_BYTES; byte_index = byte_index + 1) begin
        if (row_mask[byte_index] && !write_keep[byte_index>>3]) begin
          write_plain[byte_index*8+:8] = row_new[byte_index*8+:8];
        end
      end
    end
  end

  // Row codewords and check. The check shares the RAM output cycle because
  // the macros' clock-to-output is about 0.22 ns, which leaves the rest of
  // the cycle to the decoder and saves a cycle of hit latency.
  wire [CODE_W-1:0] write_code;
  wire [DATA_W-1:0] check_data;
  wire [WORDS_BEAT*CHECK_W-1:0] check_stored;
  wire [WORDS_BEAT-1:0] check_single;
  wire [WORDS_BEAT-1:0] check_double;
  wire row_found;
  wire [CHECK_W-1:0] row_syndrome;

  bll_data_codec #(
      .WORDS_BEAT(WORDS_BEAT)
  ) u_codec (
      .write_plain(write_plain),
      .write_check(write_check),
      .write_keep(write_keep),
      .write_code(write_code),
      .read_code(ram_rdata),
      .read_checked(ctx_checked_reg),
      .read_data(check_data),
      .read_stored_check(check_stored),
      .read_single(check_single),
      .read_double(check_double),
      .read_found(row_found),
      .read_syndrome(row_syndrome)
  );

  assign ram_en = drain || seq_read || seq_write;
  assign ram_we = drain || seq_write;
  assign ram_addr = write_addr;
  assign ram_wdata = write_code;

  // Row and operation verdict
  wire row_single = |(check_single & ctx_checked_reg);
  wire row_double = |(check_double & ctx_checked_reg);
  wire row_fix = |check_single;
  wire op_single = row_single || (!ctx_first_reg && acc_single_reg);
  wire op_double = row_double || (!ctx_first_reg && acc_double_reg);
  wire use_acc_syndrome = !ctx_first_reg && acc_found_reg;
  wire [CHECK_W-1:0] op_syndrome = use_acc_syndrome ? acc_syndrome_reg : row_syndrome;

  wire decide = ctx_valid_reg && ctx_last_reg;
  wire decide_read = decide && (ctx_kind_reg == K_READ);
  wire decide_write = decide && (ctx_kind_reg == K_WRITE);
  wire read_killed = op_double && ctx_clean_reg;

  // Log entry of the operation
  reg err_push;
  reg [`BLL_ERR_W-1:0] err_kind;

  always @(*) begin
    err_push = 1'b0;
    err_kind = `BLL_ERR_DATA_CORR;
    if (decide) begin
      if (op_double) begin
        err_push = 1'b1;
        if (ctx_kind_reg == K_VICTIM) begin
          err_kind = `BLL_ERR_VICTIM;
        end else if (ctx_clean_reg) begin
          err_kind = `BLL_ERR_DATA_CLEAN;
        end else begin
          err_kind = `BLL_ERR_DATA_DIRTY;
        end
      end else if (op_single) begin
        err_push = 1'b1;
      end
    end
  end

  wire decide_scrub = decide && (ctx_kind_reg == K_SCRUB);
  wire scrub_killed = decide_scrub && op_double && ctx_clean_reg;
  wire iop_push = (decide_read && read_killed) || scrub_killed;
  wire wres_push = decide_write && ctx_has_partial_reg;


  bll_fifo #(
      .DEPTH(ERR_DEPTH),
      .WIDTH(ERR_W)
  ) u_err_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(err_push),
      .s_ready(err_ready_in),
      .s_data({err_kind, ctx_line_reg, ctx_partid_reg, ctx_way_reg, op_syndrome}),
      .m_valid(err_valid),
      .m_ready(err_ready),
      .m_data(err_data),
      .count(err_count)
  );

  bll_fifo #(
      .DEPTH(IOP_DEPTH),
      .WIDTH(IOP_W)
  ) u_iop_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(iop_push),
      .s_ready(iop_ready_in),
      .s_data({decide_scrub, ctx_line_reg, ctx_way_reg, ctx_handle_reg}),
      .m_valid(iop_valid),
      .m_ready(iop_ready),
      .m_data(iop_data),
      .count(iop_count)
  );

  // Clean line: dt_rmw, and dt_wdone only when the merge was written.
  // Dirty line: dt_wdone, with an error when a bad word was kept.
  wire wres_rmw = ctx_clean_reg;
  wire wres_bad = op_double;
  wire wres_done = !(ctx_clean_reg && op_double);
  wire wres_err = !ctx_clean_reg && op_double;

  bll_fifo #(
      .DEPTH(WRES_DEPTH),
      .WIDTH(WRES_W)
  ) u_wres_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(wres_push),
      .s_ready(wres_ready_in),
      .s_data({wres_rmw, wres_bad, wres_done, wres_err, ctx_handle_reg, ctx_set_reg, ctx_way_reg}),
      .m_valid(wres_valid),
      .m_ready(wres_ready),
      .m_data(wres_data),
      .count(wres_count)
  );

  bll_fifo #(
      .DEPTH(FILL_DONE_DEPTH),
      .WIDTH(`BLL_LB_IDX_W)
  ) u_fill_done_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(fill_done_push),
      .s_ready(fill_done_ready_in),
      .s_data(head_lb),
      .m_valid(fill_done_valid),
      .m_ready(fill_done_ready),
      .m_data(fill_done_lb),
      .count(fill_done_count)
  );

  // Victim rows
  assign victim_valid = ctx_valid_reg && (ctx_kind_reg == K_VICTIM);
  assign victim_wbb = ctx_wbb_reg;
  assign victim_beat = ctx_row_reg;
  assign victim_data = check_data;
  assign victim_poison = check_double;
  assign victim_last = ctx_last_reg;

  // Return slots
  wire read_row = ctx_valid_reg && (ctx_kind_reg == K_READ);
  wire read_err = op_double && !ctx_clean_reg;

  bll_data_slots #(
      .DATA_W(DATA_W),
      .BEATS (BEATS),
      .BEAT_W(BEAT_W)
  ) u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_free(slot_free),
      .alloc_slot(alloc_slot),
      .alloc(slot_alloc),
      .alloc_handle(head_handle),
      .fill_valid(read_row),
      .fill_slot(ctx_slot_reg),
      .fill_row(ctx_row_reg),
      .fill_data(check_data),
      .decide(decide_read),
      .decide_drop(read_killed),
      .decide_err(read_err),
      .ret_valid(ret_valid),
      .ret_handle(ret_handle),
      .ret_err(ret_err),
      .ret_line(ret_line),
      .ret_done(ret_done)
  );

  // Control registers
  wire open_inc = start_op;
  wire open_dec = decide;
  wire save_row = ctx_valid_reg && (ctx_kind_reg != K_VICTIM);
  wire fix_set = ctx_valid_reg && (ctx_kind_reg == K_READ || ctx_kind_reg == K_SCRUB) && row_fix;
  integer fix_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= S_IDLE;
      todo_reg <= {BEATS{1'b0}};
      kind_reg <= K_READ;
      op_slot_reg <= 1'b0;
      fill_row_reg <= {BEAT_W{1'b0}};
      abort_reg <= 1'b0;
      open_ops_reg <= {OPEN_W{1'b0}};
      fix_pending_reg <= {BEATS{1'b0}};
      ctx_valid_reg <= 1'b0;
      acc_single_reg <= 1'b0;
      acc_double_reg <= 1'b0;
      acc_found_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      todo_reg <= todo_next;
      kind_reg <= kind_next;
      op_slot_reg <= op_slot_next;
      fill_row_reg <= fill_row_next;
      ctx_valid_reg <= seq_read;
      open_ops_reg <= open_ops_reg + {{(OPEN_W - 1) {1'b0}}, open_inc} -
          {{(OPEN_W - 1) {1'b0}}, open_dec};

      if (abort_clear) begin
        abort_reg <= 1'b0;
      end else if (decide_write) begin
        abort_reg <= ctx_clean_reg && op_double;
      end

      // Fix rows, a new one wins over its own drain
      for (fix_index = 0; fix_index < BEATS; fix_index = fix_index + 1) begin
        if (fix_set && ctx_row_reg == fix_index[BEAT_W-1:0]) begin
          fix_pending_reg[fix_index] <= 1'b1;
        end else if (drain && drain_row == fix_index[BEAT_W-1:0]) begin
          fix_pending_reg[fix_index] <= 1'b0;
        end
      end

      if (ctx_valid_reg) begin
        acc_single_reg <= op_single;
        acc_double_reg <= op_double;
        acc_found_reg  <= use_acc_syndrome || row_found;
      end
    end
  end

  // Data registers
  always @(posedge clk) begin
    if (seq_read) begin
      ctx_kind_reg <= seq_kind;
      ctx_row_reg <= seq_row;
      ctx_first_reg <= seq_first;
      ctx_last_reg <= seq_last;
      ctx_slot_reg <= start_op ? alloc_slot : op_slot_reg;
      ctx_handle_reg <= head_handle;
      ctx_line_reg <= (seq_kind == K_VICTIM) ? head_victim_line : head_line;
      ctx_partid_reg <= (seq_kind == K_VICTIM) ? head_victim_partid : head_partid;
      ctx_set_reg <= head_set;
      ctx_way_reg <= head_way;
      ctx_clean_reg <= head_clean;
      ctx_has_partial_reg <= head_has_partial;
      ctx_checked_reg <= (seq_kind == K_WRITE) ?
          word_partial[seq_row*WORDS_BEAT+:WORDS_BEAT] : {WORDS_BEAT{1'b1}};
      ctx_wbb_reg <= head_wbb;
    end

    if (ctx_valid_reg) begin
      acc_syndrome_reg <= op_syndrome;
    end

    if (save_row) begin
      saved_data_reg[ctx_row_reg] <= check_data;
      saved_check_reg[ctx_row_reg] <= check_stored;
      saved_bad_reg[ctx_row_reg] <= check_double;
      fix_addr_reg[ctx_row_reg] <= {ctx_set_reg[SET_W-1:`BLL_BANK_W], ctx_way_reg, ctx_row_reg};
    end

  end

endmodule
