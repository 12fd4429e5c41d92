`include "bll_defs.vh"

// The 72 line buffers with their byte masks and read-target lists. Memory and
// copy data go to a fill RAM by beat, merged writes to a line-wide merge RAM,
// and every read picks each byte from one of them by the mask. The merge RAM is
// kept three times so that the merge read-modify-write, the data unit port and
// the target and write-through port each own a read port. Each target keeps
// the rows its burst reads, and the target service sends only those rows.
// A waiting miss that joins an allocation is written beside its first target.
module bll_mshr_lb #(
    parameter integer DATA_W     = 256,
    parameter integer BEATS      = `BLL_LINE_BITS / DATA_W,
    parameter integer BEAT_W     = (BEATS > 2) ? 2 : 1,
    parameter integer WORDS_BEAT = DATA_W / 64
) (
    input wire clk,
    input wire rst_n,

    // T4 operations
    input wire                       alloc_read_valid,
    input wire                       alloc_line_valid,
    input wire [  `BLL_LB_IDX_W-1:0] alloc_lb,
    input wire [  `BLL_HANDLE_W-1:0] alloc_handle,
    input wire [          BEATS-1:0] alloc_rows,
    input wire                       handover_valid,
    input wire [  `BLL_LB_IDX_W-1:0] handover_lb,
    input wire [  `BLL_HANDLE_W-1:0] handover_handle,
    input wire [          BEATS-1:0] handover_rows,
    input wire                       adopt_valid,
    input wire [  `BLL_HANDLE_W-1:0] adopt_handle,
    input wire [          BEATS-1:0] adopt_rows,
    input wire                       add_read_valid,
    input wire                       merge_valid,
    input wire [  `BLL_LB_IDX_W-1:0] mop_lb,
    input wire [  `BLL_HANDLE_W-1:0] mop_handle,
    input wire [          BEATS-1:0] mop_rows,
    input wire [`BLL_LINE_BYTES-1:0] mop_mask,
    input wire [ `BLL_LINE_BITS-1:0] mop_wdata,

    // state of one line buffer for the fill pass and for FILL_DONE
    input  wire [  `BLL_LB_IDX_W-1:0] req_lb,
    output wire                       req_dirty,
    output wire                       req_full,
    output wire                       req_err,
    output wire                       fd_dirty,
    output wire                       fd_full,
    output wire                       fd_err,
    output wire [`BLL_LINE_BYTES-1:0] fd_mask,
    output wire [    `BLL_NUM_LB-1:0] lb_tgt_full,
    output wire [    `BLL_NUM_LB-1:0] lb_tgt_empty,
    input  wire [  `BLL_LB_IDX_W-1:0] poison_lb,
    output wire                       poison_seen,

    // memory R beats
    input  wire                     mem_r_valid,
    input  wire [`BLL_LB_IDX_W-1:0] r_lb,
    input  wire [       BEAT_W-1:0] mem_r_beat,
    input  wire [       DATA_W-1:0] mem_r_data,
    input  wire [   WORDS_BEAT-1:0] mem_r_poison,
    input  wire                     mem_r_err,
    output wire                     r_read_err,
    output wire                     r_poison,

    // copy data from the writeback buffer
    input  wire                     copy_wr_valid,
    output wire                     copy_wr_ready,
    input  wire [`BLL_LB_IDX_W-1:0] copy_wr_lb,
    input  wire [       BEAT_W-1:0] copy_wr_beat,
    input  wire [       DATA_W-1:0] copy_wr_data,
    input  wire [   WORDS_BEAT-1:0] copy_wr_poison,

    // data unit port
    input  wire                     lb_rd_valid,
    input  wire [`BLL_LB_IDX_W-1:0] lb_rd_lb,
    input  wire [       BEAT_W-1:0] lb_rd_beat,
    output wire [       DATA_W-1:0] lb_rd_data,

    // read targets
    input  wire [              `BLL_NUM_FQ-1:0] fq_serve,
    input  wire [`BLL_NUM_FQ*`BLL_LB_IDX_W-1:0] fq_lb_flat,
    output wire                                 fq_rd_valid,
    input  wire                                 fq_rd_ready,
    output wire [            `BLL_HANDLE_W-1:0] fq_rd_handle,
    output wire [                   BEAT_W-1:0] fq_rd_beat,
    output wire [                   DATA_W-1:0] fq_rd_data,
    output wire                                 fq_rd_err,
    output wire                                 target_event,

    // write-through copies into the writeback buffer
    input  wire                      wt_req_valid,
    output wire                      wt_req_ready,
    input  wire [ `BLL_LB_IDX_W-1:0] wt_req_lb,
    input  wire [`BLL_WBB_IDX_W-1:0] wt_req_wbb,
    input  wire [ `BLL_FQ_IDX_W-1:0] wt_req_fq,
    output wire                      wt_wr_valid,
    input  wire                      wt_wr_ready,
    output wire [`BLL_WBB_IDX_W-1:0] wt_wr_wbb,
    output wire [`BLL_LINE_BITS-1:0] wt_wr_data,
    output wire                      wt_done_valid,
    output wire [ `BLL_FQ_IDX_W-1:0] wt_done_fq
);

  localparam integer NumLb = `BLL_NUM_LB;
  localparam integer NumFq = `BLL_NUM_FQ;
  localparam integer NumTargets = `BLL_NUM_TARGETS;
  localparam integer LbW = `BLL_LB_IDX_W;
  localparam integer FqW = `BLL_FQ_IDX_W;
  localparam integer HandleW = `BLL_HANDLE_W;
  localparam integer WbbW = `BLL_WBB_IDX_W;
  localparam integer LineBits = `BLL_LINE_BITS;
  localparam integer LineBytes = `BLL_LINE_BYTES;
  localparam integer BeatBytes = DATA_W / 8;
  localparam integer CountW = 4;
  localparam integer RowW = LbW + BEAT_W;
  localparam integer FifoDepth = 4;
  localparam integer FifoW = HandleW + BEAT_W + DATA_W + 1;
  localparam integer FifoCountW = $clog2(FifoDepth + 1);
  localparam [FifoCountW:0] FifoLimit = FifoDepth[FifoCountW:0];
  localparam [CountW-1:0] FullCount = NumTargets[CountW-1:0];
  localparam integer LastBeatValue = BEATS - 1;
  localparam [BEAT_W-1:0] LastBeat = LastBeatValue[BEAT_W-1:0];

  // Per line buffer state
  reg [LineBytes-1:0] mask_reg[0:NumLb-1];
  reg [HandleW-1:0] target_reg[0:NumLb*NumTargets-1];
  reg [BEATS-1:0] target_rows_reg[0:NumLb*NumTargets-1];
  reg [CountW-1:0] count_reg[0:NumLb-1];
  reg [NumLb-1:0] read_err_reg;
  reg [NumLb-1:0] poison_reg;
  reg [NumLb-1:0] dirty_reg;
  reg [NumLb-1:0] full_reg;


  function automatic [DATA_W-1:0] pick_bytes;
    input [BeatBytes-1:0] select;
    input [DATA_W-1:0] when_set;
    input [DATA_W-1:0] when_clear;
    integer byte_index;
    begin
      for (byte_index = 0; byte_index < BeatBytes; byte_index = byte_index + 1) begin
        pick_bytes[byte_index*8+:8] = select[byte_index] ? when_set[byte_index*8+:8]
            : when_clear[byte_index*8+:8];
      end
    end
  endfunction

  function automatic [LineBits-1:0] merge_line;
    input [LineBytes-1:0] select;
    input [LineBits-1:0] when_set;
    input [LineBits-1:0] when_clear;
    integer byte_index;
    begin
      for (byte_index = 0; byte_index < LineBytes; byte_index = byte_index + 1) begin
        merge_line[byte_index*8+:8] = select[byte_index] ? when_set[byte_index*8+:8]
            : when_clear[byte_index*8+:8];
      end
    end
  endfunction

  // Flags. A buffer whose target sits in the service register is not empty
  // until that target has read its last row.
  reg service_valid_reg;
  reg [LbW-1:0] service_lb_reg;

  genvar lb_index;
  generate
    for (lb_index = 0; lb_index < NumLb; lb_index = lb_index + 1) begin : g_flags
      assign lb_tgt_full[lb_index] = (count_reg[lb_index] == FullCount);
      assign lb_tgt_empty[lb_index] = (count_reg[lb_index] == {CountW{1'b0}}) &&
          !(service_valid_reg && (service_lb_reg == lb_index[LbW-1:0]));
    end
  endgenerate

  assign req_dirty = dirty_reg[req_lb];
  assign req_full = full_reg[req_lb];
  assign req_err = read_err_reg[req_lb] || poison_reg[req_lb];

  assign fd_mask = mask_reg[mop_lb];
  assign fd_dirty = dirty_reg[mop_lb];
  assign fd_full = full_reg[mop_lb];
  assign fd_err = read_err_reg[mop_lb] || poison_reg[mop_lb];
  assign poison_seen = poison_reg[poison_lb];

  assign r_read_err = read_err_reg[r_lb] || mem_r_err;
  assign r_poison = poison_reg[r_lb] || (|mem_r_poison);

  // Merge pipeline. The merge RAM is read in the operation's cycle and
  // written one cycle later, so a merge right behind another one to the same
  // buffer takes the line from the forwarding register.
  reg merge_s1_reg;
  reg merge_s1_alloc_reg;
  reg [LbW-1:0] merge_s1_lb_reg;
  reg [LineBytes-1:0] merge_s1_mask_reg;
  reg [LineBits-1:0] merge_s1_data_reg;
  reg last_valid_reg;
  reg [LbW-1:0] last_lb_reg;
  reg [LineBits-1:0] last_line_reg;

  // RAM enables from internal state are gated by reset, because the RAM
  // wrapper checkers also run while reset is asserted.
  wire merge_write = rst_n && merge_s1_reg;
  wire [LineBits-1:0] merge_old_data;
  wire use_last = last_valid_reg && (last_lb_reg == merge_s1_lb_reg);
  wire [LineBits-1:0] merge_base = use_last ? last_line_reg : merge_old_data;
  wire [LineBits-1:0] merge_result = merge_s1_alloc_reg ? merge_s1_data_reg : merge_line(
      merge_s1_mask_reg, merge_s1_data_reg, merge_base
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      merge_s1_reg   <= 1'b0;
      last_valid_reg <= 1'b0;
    end else begin
      merge_s1_reg   <= merge_valid || alloc_line_valid;
      last_valid_reg <= merge_s1_reg;
    end
  end

  always @(posedge clk) begin
    merge_s1_alloc_reg <= alloc_line_valid;
    merge_s1_lb_reg <= alloc_line_valid ? alloc_lb : mop_lb;
    merge_s1_mask_reg <= mop_mask;
    merge_s1_data_reg <= mop_wdata;
    last_lb_reg <= merge_s1_lb_reg;
    last_line_reg <= merge_result;
  end

  bll_ram_1r1w #(
      .DEPTH(NumLb),
      .WIDTH(LineBits)
  ) u_merge_ram (
      .clk  (clk),
      .we   (merge_write),
      .waddr(merge_s1_lb_reg),
      .wdata(merge_result),
      .re   (merge_valid),
      .raddr(mop_lb),
      .rdata(merge_old_data)
  );

  // Line buffer state updates
  wire copy_write = rst_n && copy_wr_valid && !mem_r_valid;
  wire service_load;
  wire [CountW-1:0] pick_count;
  wire [LbW-1:0] serve_pick_lb;

  always @(posedge clk) begin : b_counts
    integer index;

    if (!rst_n) begin
      for (index = 0; index < NumLb; index = index + 1) begin
        count_reg[index] <= {CountW{1'b0}};
      end
    end else begin
      if (alloc_read_valid) begin
        count_reg[alloc_lb] <= {{(CountW - 2) {1'b0}}, adopt_valid, !adopt_valid};
      end
      if (handover_valid) begin
        count_reg[handover_lb] <= {{(CountW - 1) {1'b0}}, 1'b1};
      end
      if (alloc_line_valid) begin
        count_reg[alloc_lb] <= {{(CountW - 1) {1'b0}}, adopt_valid};
      end
      if (add_read_valid) begin
        count_reg[mop_lb] <= count_reg[mop_lb] + 1'b1;
      end
      if (service_load) begin
        count_reg[serve_pick_lb] <= pick_count - 1'b1;
      end
    end
  end

  // A joining waiting miss is the second target of a read and the first of a
  // whole-line write
  wire [`BLL_TARGET_IDX_W-1:0] adopt_slot = {{(`BLL_TARGET_IDX_W - 1) {1'b0}}, !alloc_line_valid};

  // The dirty and full flags follow the mask, so that FILL_DONE reads two
  // bits instead of reducing 64.
  wire [LineBytes-1:0] merge_s1_new_mask = mask_reg[merge_s1_lb_reg] | merge_s1_mask_reg;

  always @(posedge clk) begin
    if (alloc_read_valid) begin
      target_reg[{alloc_lb, {`BLL_TARGET_IDX_W{1'b0}}}] <= alloc_handle;
      target_rows_reg[{alloc_lb, {`BLL_TARGET_IDX_W{1'b0}}}] <= alloc_rows;
      mask_reg[alloc_lb] <= {LineBytes{1'b0}};
      dirty_reg[alloc_lb] <= 1'b0;
      full_reg[alloc_lb] <= 1'b0;
      read_err_reg[alloc_lb] <= 1'b0;
      poison_reg[alloc_lb] <= 1'b0;
    end
    if (handover_valid) begin
      target_reg[{handover_lb, {`BLL_TARGET_IDX_W{1'b0}}}] <= handover_handle;
      target_rows_reg[{handover_lb, {`BLL_TARGET_IDX_W{1'b0}}}] <= handover_rows;
      mask_reg[handover_lb] <= {LineBytes{1'b0}};
      dirty_reg[handover_lb] <= 1'b0;
      full_reg[handover_lb] <= 1'b0;
      read_err_reg[handover_lb] <= 1'b0;
      poison_reg[handover_lb] <= 1'b0;
    end
    if (alloc_line_valid) begin
      read_err_reg[alloc_lb] <= 1'b0;
      poison_reg[alloc_lb]   <= 1'b0;
    end
    if (adopt_valid) begin
      target_reg[{alloc_lb, adopt_slot}] <= adopt_handle;
      target_rows_reg[{alloc_lb, adopt_slot}] <= adopt_rows;
    end
    if (add_read_valid) begin
      target_reg[{mop_lb, count_reg[mop_lb][`BLL_TARGET_IDX_W-1:0]}] <= mop_handle;
      target_rows_reg[{mop_lb, count_reg[mop_lb][`BLL_TARGET_IDX_W-1:0]}] <= mop_rows;
    end
    if (merge_s1_reg) begin
      mask_reg[merge_s1_lb_reg]  <= merge_s1_alloc_reg ? {LineBytes{1'b1}} : merge_s1_new_mask;
      dirty_reg[merge_s1_lb_reg] <= merge_s1_alloc_reg || (|merge_s1_new_mask);
      full_reg[merge_s1_lb_reg]  <= merge_s1_alloc_reg || (&merge_s1_new_mask);
    end
    if (mem_r_valid) begin
      read_err_reg[r_lb] <= r_read_err;
      poison_reg[r_lb]   <= r_poison;
    end
    if (copy_write) begin
      poison_reg[copy_wr_lb] <= poison_reg[copy_wr_lb] || (|copy_wr_poison);
    end
  end

  // Fill RAM writes, memory beats first
  wire fill_we = mem_r_valid || copy_write;
  wire [RowW-1:0] fill_waddr = mem_r_valid ? {r_lb, mem_r_beat} : {copy_wr_lb, copy_wr_beat};
  wire [DATA_W-1:0] fill_wdata = mem_r_valid ? mem_r_data : copy_wr_data;

  assign copy_wr_ready = !mem_r_valid;

  // Data unit port
  // The mask is looked up in the data cycle from the registered index, which
  // keeps the 72-way mask mux off the late read address. The data unit reads
  // a buffer only after its FILL_DONE, when no merge or allocation can change
  // the mask between the two cycles.
  wire [DATA_W-1:0] port_l_fill;
  wire [LineBits-1:0] port_l_merge;
  reg [BEAT_W-1:0] port_l_beat_reg;
  reg [LbW-1:0] port_l_lb_reg;
  wire [LineBytes-1:0] port_l_line_mask = mask_reg[port_l_lb_reg];
  wire [BeatBytes-1:0] port_l_mask = port_l_line_mask[port_l_beat_reg*BeatBytes+:BeatBytes];

  always @(posedge clk) begin
    if (lb_rd_valid) begin
      port_l_beat_reg <= lb_rd_beat;
      port_l_lb_reg   <= lb_rd_lb;
    end
  end

  bll_ram_1r1w #(
      .DEPTH(NumLb * BEATS),
      .WIDTH(DATA_W)
  ) u_fill_ram_l (
      .clk  (clk),
      .we   (fill_we),
      .waddr(fill_waddr),
      .wdata(fill_wdata),
      .re   (lb_rd_valid),
      .raddr({lb_rd_lb, lb_rd_beat}),
      .rdata(port_l_fill)
  );

  bll_ram_1r1w #(
      .DEPTH(NumLb),
      .WIDTH(LineBits)
  ) u_merge_ram_l (
      .clk  (clk),
      .we   (merge_write),
      .waddr(merge_s1_lb_reg),
      .wdata(merge_result),
      .re   (lb_rd_valid),
      .raddr(lb_rd_lb),
      .rdata(port_l_merge)
  );

  assign lb_rd_data = pick_bytes(
      port_l_mask, port_l_merge[port_l_beat_reg*DATA_W+:DATA_W], port_l_fill
  );

  // Target and write-through port. A write-through copy reads every beat of
  // its line and then writes the assembled line in one go.
  reg wt_busy_reg;
  reg wt_read_done_reg;
  reg wt_writing_reg;
  reg [BEAT_W-1:0] wt_beat_reg;
  reg [LbW-1:0] wt_lb_reg;
  reg [WbbW-1:0] wt_wbb_reg;
  reg [FqW-1:0] wt_fq_reg;
  reg [LineBits-1:0] wt_line_reg;
  reg wt_done_reg;

  reg [HandleW-1:0] service_handle_reg;
  reg [BEATS-1:0] service_rows_reg;

  reg q_valid_reg;
  reg q_serve_reg;
  reg q_last_reg;
  reg [BEAT_W-1:0] q_beat_reg;
  reg [HandleW-1:0] q_handle_reg;
  reg q_err_reg;
  reg [BeatBytes-1:0] q_mask_reg;

  wire [DATA_W-1:0] port_q_fill;
  wire [LineBits-1:0] port_q_merge;
  wire [DATA_W-1:0] port_q_data = pick_bytes(
      q_mask_reg, port_q_merge[q_beat_reg*DATA_W+:DATA_W], port_q_fill
  );

  wire [FifoCountW-1:0] fifo_count;
  wire fifo_ready;
  wire [FifoCountW:0] fifo_used = {1'b0, fifo_count} + {{FifoCountW{1'b0}}, q_valid_reg};
  wire fifo_room = (fifo_used < FifoLimit) && fifo_ready;

  // Serve closed entries that still have targets round-robin, one target at a
  // time. A fixed order by entry left the top entries unserved for thousands
  // of cycles under a miss stream, and their lines held the fill queue.
  reg [NumFq-1:0] serve_request;
  wire [NumFq-1:0] serve_grant;
  reg [LbW-1:0] pick_lb;

  // The buffer is taken from the one-hot grant, so the index stays unread
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FqW-1:0] serve_grant_index;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin : b_serve_request
    integer index;

    pick_lb = {LbW{1'b0}};
    for (index = 0; index < NumFq; index = index + 1) begin
      serve_request[index] = fq_serve[index]
          && (count_reg[fq_lb_flat[index*LbW+:LbW]] != {CountW{1'b0}});
      pick_lb = pick_lb | ({LbW{serve_grant[index]}} & fq_lb_flat[index*LbW+:LbW]);
    end
  end

  assign serve_pick_lb = pick_lb;

  bll_rr_arb #(
      .N(NumFq)
  ) u_serve_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(serve_request),
      .advance(service_load),
      .grant(serve_grant),
      .grant_index(serve_grant_index)
  );

  // Service register. It reads the lowest row still set, one a cycle, and
  // takes the next target in the cycle of its last row.
  wire wt_read = wt_busy_reg && !wt_read_done_reg;
  wire serve_read = service_valid_reg && !wt_read && fifo_room;
  wire [BEATS-1:0] service_rows_left = service_rows_reg & (service_rows_reg - 1'b1);
  wire [BEATS-1:0] service_row_bit = service_rows_reg & ~service_rows_left;
  wire service_last = serve_read && (service_rows_left == {BEATS{1'b0}});
  reg [BEAT_W-1:0] service_row;

  always @(*) begin : b_service_row
    integer row;

    service_row = {BEAT_W{1'b0}};
    for (row = 0; row < BEATS; row = row + 1) begin
      service_row = service_row | ({BEAT_W{service_row_bit[row]}} & row[BEAT_W-1:0]);
    end
  end

  assign pick_count   = count_reg[serve_pick_lb];
  assign service_load = (|serve_request) && (!service_valid_reg || service_last);
  wire [`BLL_TARGET_IDX_W-1:0] pick_slot = pick_count[`BLL_TARGET_IDX_W-1:0] - 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      service_valid_reg <= 1'b0;
    end else if (service_load) begin
      service_valid_reg <= 1'b1;
    end else if (service_last) begin
      service_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (service_load) begin
      service_lb_reg <= serve_pick_lb;
      service_handle_reg <= target_reg[{serve_pick_lb, pick_slot}];
      service_rows_reg <= target_rows_reg[{serve_pick_lb, pick_slot}];
    end else if (serve_read) begin
      service_rows_reg <= service_rows_left;
    end
  end

  wire [LineBytes-1:0] serve_mask = mask_reg[service_lb_reg];
  wire [LineBytes-1:0] wt_mask = mask_reg[wt_lb_reg];
  wire [LbW-1:0] port_q_lb = wt_read ? wt_lb_reg : service_lb_reg;
  wire [BEAT_W-1:0] port_q_beat = wt_read ? wt_beat_reg : service_row;
  wire port_q_read = rst_n && (wt_read || serve_read);
  wire [LineBytes-1:0] port_q_mask = wt_read ? wt_mask : serve_mask;

  always @(posedge clk) begin
    if (!rst_n) begin
      q_valid_reg <= 1'b0;
    end else begin
      q_valid_reg <= port_q_read;
    end
  end

  always @(posedge clk) begin
    if (port_q_read) begin
      q_serve_reg <= !wt_read;
      q_beat_reg <= port_q_beat;
      q_last_reg <= (port_q_beat == LastBeat);
      q_handle_reg <= service_handle_reg;
      q_err_reg <= read_err_reg[service_lb_reg] || poison_reg[service_lb_reg];
      q_mask_reg <= port_q_mask[port_q_beat*BeatBytes+:BeatBytes];
    end
  end

  bll_ram_1r1w #(
      .DEPTH(NumLb * BEATS),
      .WIDTH(DATA_W)
  ) u_fill_ram_q (
      .clk  (clk),
      .we   (fill_we),
      .waddr(fill_waddr),
      .wdata(fill_wdata),
      .re   (port_q_read),
      .raddr({port_q_lb, port_q_beat}),
      .rdata(port_q_fill)
  );

  bll_ram_1r1w #(
      .DEPTH(NumLb),
      .WIDTH(LineBits)
  ) u_merge_ram_q (
      .clk  (clk),
      .we   (merge_write),
      .waddr(merge_s1_lb_reg),
      .wdata(merge_result),
      .re   (port_q_read),
      .raddr(port_q_lb),
      .rdata(port_q_merge)
  );

  // Read target beats
  wire fifo_push = q_valid_reg && q_serve_reg;
  wire [FifoW-1:0] fifo_out;

  bll_fifo #(
      .DEPTH(FifoDepth),
      .WIDTH(FifoW)
  ) u_rd_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(fifo_push),
      .s_ready(fifo_ready),
      .s_data({q_handle_reg, q_beat_reg, q_err_reg, port_q_data}),
      .m_valid(fq_rd_valid),
      .m_ready(fq_rd_ready),
      .m_data(fifo_out),
      .count(fifo_count)
  );

  assign fq_rd_handle = fifo_out[FifoW-1-:HandleW];
  assign fq_rd_beat = fifo_out[DATA_W+1+:BEAT_W];
  assign fq_rd_err = fifo_out[DATA_W];
  assign fq_rd_data = fifo_out[DATA_W-1:0];
  assign target_event = service_last;

  // Write-through copy
  wire wt_capture = q_valid_reg && !q_serve_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wt_busy_reg <= 1'b0;
      wt_read_done_reg <= 1'b0;
      wt_writing_reg <= 1'b0;
      wt_beat_reg <= {BEAT_W{1'b0}};
      wt_done_reg <= 1'b0;
    end else begin
      wt_done_reg <= 1'b0;
      if (wt_req_valid && !wt_busy_reg) begin
        wt_busy_reg <= 1'b1;
        wt_read_done_reg <= 1'b0;
        wt_writing_reg <= 1'b0;
        wt_beat_reg <= {BEAT_W{1'b0}};
      end
      if (wt_read) begin
        wt_beat_reg <= wt_beat_reg + 1'b1;
        wt_read_done_reg <= (wt_beat_reg == LastBeat);
      end
      if (wt_capture && q_last_reg) begin
        wt_writing_reg <= 1'b1;
      end
      if (wt_writing_reg && wt_wr_ready) begin
        wt_busy_reg <= 1'b0;
        wt_writing_reg <= 1'b0;
        wt_done_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (wt_req_valid && !wt_busy_reg) begin
      wt_lb_reg  <= wt_req_lb;
      wt_wbb_reg <= wt_req_wbb;
      wt_fq_reg  <= wt_req_fq;
    end
    if (wt_capture) begin
      wt_line_reg[q_beat_reg*DATA_W+:DATA_W] <= port_q_data;
    end
  end

  assign wt_req_ready = !wt_busy_reg;
  assign wt_wr_valid = wt_writing_reg;
  assign wt_wr_wbb = wt_wbb_reg;
  assign wt_wr_data = wt_line_reg;
  assign wt_done_valid = wt_done_reg;
  assign wt_done_fq = wt_fq_reg;

endmodule
