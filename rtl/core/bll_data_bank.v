`include "bll_defs.vh"

// One data bank with its read and update queues, row sequencer and SECDED
// check. Hit reads go ahead of fills, writes and victim read-outs, while the
// operations of one set and way keep their arrival order. Every row read is
// checked in the cycle its data leaves the RAM, hit reads collect their beats
// in return slots, and rows with a corrected word are written back from the
// row store before any later write of the bank.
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

  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_VICTIM = 3'd4;
  localparam [2:0] S_LB_WAIT = 3'd5;
  localparam [2:0] S_FILL = 3'd6;

  localparam [1:0] K_READ = 2'd0;
  localparam [1:0] K_SCRUB = 2'd1;
  localparam [1:0] K_WRITE = 2'd2;
  localparam [1:0] K_VICTIM = 2'd3;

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

  // Read and update queues
  wire [2:0] state_reg;
  wire head_valid;
  wire head_pop;
  wire head_from_read;
  wire read_empty;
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
  wire queue_read_room;
  wire queue_hit_room;
  wire start_op;
  wire read_ready;
  wire give_way;
  wire fill_started;

  bll_data_queues #(
      .SET_W(SET_W),
      .PARTID_W(PARTID_W)
  ) u_queues (
      .clk(clk),
      .rst_n(rst_n),
      .afull(afull),
      .op_valid(op_valid),
      .op_op(op_op),
      .op_set(op_set),
      .op_way(op_way),
      .op_line(op_line),
      .op_partid(op_partid),
      .op_handle(op_handle),
      .op_mask(op_mask),
      .op_wdata(op_wdata),
      .op_clean(op_clean),
      .op_lb(op_lb),
      .op_wbb(op_wbb),
      .op_victim_dirty(op_victim_dirty),
      .op_victim_line(op_victim_line),
      .op_victim_partid(op_victim_partid),
      .idle(state_reg == S_IDLE),
      .read_room(queue_read_room),
      .hit_room(queue_hit_room),
      .start(start_op),
      .pop(head_pop),
      .give_way(give_way),
      .read_ready(read_ready),
      .read_empty(read_empty),
      .head_from_read(head_from_read),
      .head_valid(head_valid),
      .head_op(head_op),
      .head_set(head_set),
      .head_way(head_way),
      .head_line(head_line),
      .head_partid(head_partid),
      .head_handle(head_handle),
      .head_mask(head_mask),
      .head_wdata(head_wdata),
      .head_clean(head_clean),
      .head_lb(head_lb),
      .head_wbb(head_wbb),
      .head_victim_dirty(head_victim_dirty),
      .head_victim_line(head_victim_line),
      .head_victim_partid(head_victim_partid)
  );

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

  // Row store and fix rows
  reg abort_reg;
  reg [BEATS-1:0] fix_pending_reg;
  reg [ROW_W-1:0] fix_addr_reg[0:BEATS-1];
  reg [DATA_W-1:0] saved_data_reg[0:BEATS-1];
  reg [WORDS_BEAT*CHECK_W-1:0] saved_check_reg[0:BEATS-1];
  reg [WORDS_BEAT-1:0] saved_bad_reg[0:BEATS-1];

  // Issue stage, the access on the RAM pins
  reg iss_en_reg;
  reg iss_we_reg;
  reg [ROW_W-1:0] iss_addr_reg;
  reg [CODE_W-1:0] iss_wdata_reg;
  reg iss_read_reg;
  reg spec_reg;
  reg [1:0] iss_kind_reg;
  reg [BEAT_W-1:0] iss_row_reg;
  reg iss_first_reg;
  reg iss_last_reg;
  reg iss_slot_reg;
  reg [`BLL_HANDLE_W-1:0] iss_handle_reg;
  reg [`BLL_LINE_W-1:0] iss_line_reg;
  reg [PARTID_W-1:0] iss_partid_reg;
  reg [SET_W-1:0] iss_set_reg;
  reg [`BLL_WAY_W-1:0] iss_way_reg;
  reg iss_clean_reg;
  reg iss_has_partial_reg;
  reg [WORDS_BEAT-1:0] iss_checked_reg;
  reg [`BLL_WBB_IDX_W-1:0] iss_wbb_reg;

  // Decode context, the row leaving the RAM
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

  wire err_room;
  wire iop_room;
  wire wres_room;
  wire fill_done_room;
  wire slot_free;
  wire alloc_slot;

  // Fix write-back goes first. An operation that writes rows or reads a
  // victim waits until no fix is pending or can still appear, so a fix never
  // lands on top of newer data. Rows in the issue stage count as well.
  wire drain = |fix_pending_reg;
  wire [BEAT_W-1:0] drain_row = lowest_row(fix_pending_reg);
  wire iss_fix_kind = (iss_kind_reg == K_READ || iss_kind_reg == K_SCRUB);
  wire ctx_fix_kind = (ctx_kind_reg == K_READ || ctx_kind_reg == K_SCRUB);
  wire fix_in_flight = (ctx_valid_reg && ctx_fix_kind) || (iss_read_reg && iss_fix_kind);
  wire quiet = !drain && !fix_in_flight;

  // A row read of the line at the head that is still in the issue or check
  // stage may yet find a fix, so a read or merge of that line waits for it
  // to be checked. The fix is then pending and goes first.
  wire iss_same_line = (iss_set_reg[SET_W-1:`BLL_BANK_W] == head_set_hi) &&
      (iss_way_reg == head_way);
  wire ctx_same_line = (ctx_set_reg[SET_W-1:`BLL_BANK_W] == head_set_hi) &&
      (ctx_way_reg == head_way);
  wire line_busy = (iss_read_reg && iss_fix_kind && iss_same_line) ||
      (ctx_valid_reg && ctx_fix_kind && ctx_same_line);

  assign queue_read_room = !drain && err_room;
  assign queue_hit_room  = iop_room && slot_free;

  wire head_read = (head_op == `BLL_DOP_READ);
  wire head_scrub = (head_op == `BLL_DOP_SCRUB);
  wire head_write = (head_op == `BLL_DOP_WRITE);
  wire head_fill = (head_op == `BLL_DOP_FILL);
  wire head_evict = (head_op == `BLL_DOP_EVICT);
  wire head_needs_victim = head_evict || (head_fill && head_victim_dirty && !fill_started);

  wire idle_victim = (state_reg == S_IDLE) && head_valid && head_needs_victim;
  wire fill_row_last;

  assign victim_request = idle_victim && quiet && err_room && !victim_busy_any;
  assign lb_request = (state_reg == S_LB_WAIT) && !give_way && quiet && fill_done_room &&
      !lb_busy_any;
  assign victim_busy = (state_reg == S_VICTIM);
  assign lb_busy = (state_reg == S_FILL) && !fill_row_last;

  // Sequencer
  wire seq_read;
  wire seq_write;
  wire [BEAT_W-1:0] seq_row;
  wire seq_first;
  wire seq_last;
  wire [1:0] seq_kind;
  wire spec_take;
  wire slot_alloc;
  wire lb_issue;
  wire [BEAT_W-1:0] lb_row;
  wire fill_done_push;
  wire abort_clear;
  wire op_slot;
  wire [BEAT_W-1:0] write_row;

  bll_data_seq #(
      .BEATS (BEATS),
      .BEAT_W(BEAT_W)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .head_valid(head_valid),
      .head_read(head_read),
      .head_scrub(head_scrub),
      .head_write(head_write),
      .head_fill(head_fill),
      .head_evict(head_evict),
      .head_needs_victim(head_needs_victim),
      .rows_merged(rows_merged),
      .rows_written(rows_written),
      .spec_ready(spec_reg && head_from_read),
      .read_ready(read_ready),
      .drain(drain),
      .quiet(quiet),
      .line_busy(line_busy),
      .err_room(err_room),
      .iop_room(iop_room),
      .wres_room(wres_room),
      .slot_free(slot_free),
      .alloc_slot(alloc_slot),
      .victim_grant(victim_grant),
      .lb_grant(lb_grant),
      .abort(abort_reg),
      .seq_read(seq_read),
      .seq_write(seq_write),
      .seq_row(seq_row),
      .seq_first(seq_first),
      .seq_last(seq_last),
      .seq_kind(seq_kind),
      .start_op(start_op),
      .spec_take(spec_take),
      .pop(head_pop),
      .slot_alloc(slot_alloc),
      .lb_issue(lb_issue),
      .lb_row(lb_row),
      .fill_done_push(fill_done_push),
      .abort_clear(abort_clear),
      .state_reg(state_reg),
      .op_slot(op_slot),
      .give_way(give_way),
      .fill_started(fill_started),
      .fill_row_last(fill_row_last),
      .write_row(write_row)
  );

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
    row_mask = head_mask[write_row*ROW_BYTES+:ROW_BYTES];
    row_new = head_wdata[write_row*DATA_W+:DATA_W];
    write_check = saved_check_reg[write_row];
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
      if (rows_merged[write_row]) begin
        for (lane = 0; lane < WORDS_BEAT; lane = lane + 1) begin
          write_keep[lane] = saved_bad_reg[write_row][lane] && !(&row_mask[lane*8+:8]);
        end
      end
      write_plain = saved_data_reg[write_row];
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

  // Issue stage. The RAM pins are driven straight from these flops, because
  // one control net reaches every macro of the bank and a gate in front of
  // it would not make the cycle. In a cycle without an access, a hit read
  // or scrub arriving at an empty read queue reads its first row at once
  // (spec_reg), and the sequencer takes that row if it starts the read in
  // the next cycle. Otherwise the row is dropped.
  wire access = drain || seq_read || seq_write;
  wire op_is_read = (op_op == `BLL_DOP_READ) || (op_op == `BLL_DOP_SCRUB);
  wire spec_start = !access && op_valid && op_is_read && read_empty;
  wire [ROW_W-1:0] spec_addr = {op_set[SET_W-1:`BLL_BANK_W], op_way, {BEAT_W{1'b0}}};
  wire spec_last = (BEATS == 1);

  always @(posedge clk) begin
    if (!rst_n) begin
      iss_en_reg <= 1'b0;
      iss_we_reg <= 1'b0;
      iss_read_reg <= 1'b0;
      spec_reg <= 1'b0;
    end else begin
      iss_en_reg <= access || spec_start;
      iss_we_reg <= drain || seq_write;
      iss_read_reg <= seq_read;
      spec_reg <= spec_start;
    end
  end

  always @(posedge clk) begin
    iss_addr_reg  <= access ? write_addr : spec_addr;
    iss_wdata_reg <= write_code;
    if (seq_read) begin
      iss_kind_reg <= seq_kind;
      iss_row_reg <= seq_row;
      iss_first_reg <= seq_first;
      iss_last_reg <= seq_last;
      iss_slot_reg <= start_op ? alloc_slot : op_slot;
      iss_handle_reg <= head_handle;
      iss_line_reg <= (seq_kind == K_VICTIM) ? head_victim_line : head_line;
      iss_partid_reg <= (seq_kind == K_VICTIM) ? head_victim_partid : head_partid;
      iss_set_reg <= head_set;
      iss_way_reg <= head_way;
      iss_clean_reg <= head_clean;
      iss_has_partial_reg <= head_has_partial;
      iss_checked_reg <= (seq_kind == K_WRITE) ?
          word_partial[seq_row*WORDS_BEAT+:WORDS_BEAT] : {WORDS_BEAT{1'b1}};
      iss_wbb_reg <= head_wbb;
    end else begin
      iss_kind_reg <= (op_op == `BLL_DOP_SCRUB) ? K_SCRUB : K_READ;
      iss_row_reg <= {BEAT_W{1'b0}};
      iss_first_reg <= 1'b1;
      iss_last_reg <= spec_last;
      iss_slot_reg <= 1'b0;
      iss_handle_reg <= op_handle;
      iss_line_reg <= op_line;
      iss_partid_reg <= op_partid;
      iss_set_reg <= op_set;
      iss_way_reg <= op_way;
      iss_clean_reg <= op_clean;
      iss_has_partial_reg <= 1'b0;
      iss_checked_reg <= {WORDS_BEAT{1'b1}};
      iss_wbb_reg <= op_wbb;
    end
  end

  assign ram_en = iss_en_reg;
  assign ram_we = iss_we_reg;
  assign ram_addr = iss_addr_reg;
  assign ram_wdata = iss_wdata_reg;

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

  // Clean line: dt_rmw, and dt_wdone only when the merge was written.
  // Dirty line: dt_wdone, with an error when a bad word was kept.
  wire wres_rmw = ctx_clean_reg;
  wire wres_bad = op_double;
  wire wres_done = !(ctx_clean_reg && op_double);
  wire wres_err = !ctx_clean_reg && op_double;

  bll_data_results #(
      .ERR_W (ERR_W),
      .IOP_W (IOP_W),
      .WRES_W(WRES_W)
  ) u_results (
      .clk(clk),
      .rst_n(rst_n),
      .start_op(start_op),
      .decide(decide),
      .err_room(err_room),
      .iop_room(iop_room),
      .wres_room(wres_room),
      .fill_done_room(fill_done_room),
      .err_push(err_push),
      .err_push_data({err_kind, ctx_line_reg, ctx_partid_reg, ctx_way_reg, op_syndrome}),
      .iop_push(iop_push),
      .iop_push_data({decide_scrub, ctx_line_reg, ctx_way_reg, ctx_handle_reg}),
      .wres_push(wres_push),
      .wres_push_data({
        wres_rmw, wres_bad, wres_done, wres_err, ctx_handle_reg, ctx_set_reg, ctx_way_reg
      }),
      .fill_done_push(fill_done_push),
      .fill_done_push_lb(head_lb),
      .err_valid(err_valid),
      .err_ready(err_ready),
      .err_data(err_data),
      .iop_valid(iop_valid),
      .iop_ready(iop_ready),
      .iop_data(iop_data),
      .wres_valid(wres_valid),
      .wres_ready(wres_ready),
      .wres_data(wres_data),
      .fill_done_valid(fill_done_valid),
      .fill_done_ready(fill_done_ready),
      .fill_done_lb(fill_done_lb)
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
  wire save_row = ctx_valid_reg && (ctx_kind_reg != K_VICTIM);
  wire fix_set = ctx_valid_reg && ctx_fix_kind && row_fix;
  integer fix_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      abort_reg <= 1'b0;
      fix_pending_reg <= {BEATS{1'b0}};
      ctx_valid_reg <= 1'b0;
      acc_single_reg <= 1'b0;
      acc_double_reg <= 1'b0;
      acc_found_reg <= 1'b0;
    end else begin
      ctx_valid_reg <= iss_read_reg || spec_take;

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
    ctx_kind_reg <= iss_kind_reg;
    ctx_row_reg <= iss_row_reg;
    ctx_first_reg <= iss_first_reg;
    ctx_last_reg <= iss_last_reg;
    ctx_slot_reg <= spec_take ? alloc_slot : iss_slot_reg;
    ctx_handle_reg <= iss_handle_reg;
    ctx_line_reg <= iss_line_reg;
    ctx_partid_reg <= iss_partid_reg;
    ctx_set_reg <= iss_set_reg;
    ctx_way_reg <= iss_way_reg;
    ctx_clean_reg <= iss_clean_reg;
    ctx_has_partial_reg <= iss_has_partial_reg;
    ctx_checked_reg <= iss_checked_reg;
    ctx_wbb_reg <= iss_wbb_reg;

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
