`include "bll_defs.vh"

// Data side of the writeback buffer. Victim rows are kept by beat with their
// poison bits, and whole lines from the tagpipe and the line buffers in a
// line-wide RAM. One read port serves the egress first and the copy engine
// in the gaps, and the copy engine moves a buffered line into a line buffer
// one beat at a time.
module bll_mshr_wbb_data #(
    parameter integer DATA_W     = 256,
    parameter integer BEATS      = `BLL_LINE_BITS / DATA_W,
    parameter integer BEAT_W     = (BEATS > 2) ? 2 : 1,
    parameter integer WORDS_BEAT = DATA_W / 64
) (
    input wire clk,
    input wire rst_n,

    // where the data of a new entry will come from
    input wire                      mop_entry_valid,
    input wire [`BLL_WBB_IDX_W-1:0] mop_entry_wbb,
    input wire                      mop_entry_from_line,
    input wire                      conv_entry_valid,
    input wire [`BLL_WBB_IDX_W-1:0] conv_entry_wbb,
    input wire                      conv_entry_from_line,

    // whole lines, the tagpipe's before the line buffers'
    input wire                      mop_line_valid,
    input wire [`BLL_WBB_IDX_W-1:0] mop_line_wbb,
    input wire [`BLL_LINE_BITS-1:0] mop_line_data,
    input wire                      wt_wr_valid,
    input wire [`BLL_WBB_IDX_W-1:0] wt_wr_wbb,
    input wire [`BLL_LINE_BITS-1:0] wt_wr_data,

    // victim rows from the data unit
    input wire                      wbb_wr_valid,
    input wire [`BLL_WBB_IDX_W-1:0] wbb_wr_idx,
    input wire [        BEAT_W-1:0] wbb_wr_beat,
    input wire [        DATA_W-1:0] wbb_wr_data,
    input wire [    WORDS_BEAT-1:0] wbb_wr_poison,

    // W data for the egress
    input  wire                      wbb_rd_valid,
    input  wire [`BLL_WBB_IDX_W-1:0] wbb_rd_idx,
    input  wire [        BEAT_W-1:0] wbb_rd_beat,
    output wire [        DATA_W-1:0] wbb_rd_data,
    output wire [    WORDS_BEAT-1:0] wbb_rd_poison,

    // copies into the line buffers
    input  wire                       copy_req_valid,
    output wire                       copy_req_ready,
    input  wire [`BLL_MSHR_IDX_W-1:0] copy_req_mshr,
    input  wire [  `BLL_LB_IDX_W-1:0] copy_req_lb,
    input  wire [ `BLL_WBB_IDX_W-1:0] copy_req_wbb,
    output wire                       copy_done_valid,
    output wire [`BLL_MSHR_IDX_W-1:0] copy_done_mshr,
    output wire [  `BLL_LB_IDX_W-1:0] copy_done_lb,
    output wire [ `BLL_WBB_IDX_W-1:0] copy_done_wbb,
    output wire                       copy_wr_valid,
    input  wire                       copy_wr_ready,
    output wire [  `BLL_LB_IDX_W-1:0] copy_wr_lb,
    output wire [         BEAT_W-1:0] copy_wr_beat,
    output wire [         DATA_W-1:0] copy_wr_data,
    output wire [     WORDS_BEAT-1:0] copy_wr_poison
);

  localparam integer NumWbb = `BLL_NUM_WBB;
  localparam integer WbbW = `BLL_WBB_IDX_W;
  localparam integer MshrW = `BLL_MSHR_IDX_W;
  localparam integer LbW = `BLL_LB_IDX_W;
  localparam integer LineBits = `BLL_LINE_BITS;
  localparam integer VictimW = DATA_W + WORDS_BEAT;
  localparam integer LastBeatValue = BEATS - 1;
  localparam [BEAT_W-1:0] LastBeat = LastBeatValue[BEAT_W-1:0];

  reg [NumWbb-1:0] wbb_from_line_reg;
  reg read_from_line_reg;
  reg [BEAT_W-1:0] read_beat_reg;

  reg copy_busy_reg;
  reg copy_wait_reg;
  reg copy_hold_reg;
  reg copy_done_reg;
  reg [BEAT_W-1:0] copy_beat_reg;
  reg [MshrW-1:0] copy_mshr_reg;
  reg [LbW-1:0] copy_lb_reg;
  reg [WbbW-1:0] copy_wbb_reg;
  reg [DATA_W-1:0] copy_data_reg;
  reg [WORDS_BEAT-1:0] copy_poison_reg;

  // Entry source
  always @(posedge clk) begin
    if (mop_entry_valid) begin
      wbb_from_line_reg[mop_entry_wbb] <= mop_entry_from_line;
    end
    if (conv_entry_valid) begin
      wbb_from_line_reg[conv_entry_wbb] <= conv_entry_from_line;
    end
  end

  // Read port
  wire copy_read = copy_busy_reg && !copy_wait_reg && !copy_hold_reg && !wbb_rd_valid;
  wire read_valid = wbb_rd_valid || copy_read;
  wire [WbbW-1:0] read_wbb = wbb_rd_valid ? wbb_rd_idx : copy_wbb_reg;
  wire [BEAT_W-1:0] read_beat = wbb_rd_valid ? wbb_rd_beat : copy_beat_reg;
  wire [VictimW-1:0] victim_rdata;
  wire [LineBits-1:0] line_rdata;
  wire line_wt_write = wt_wr_valid && !mop_line_valid;

  always @(posedge clk) begin
    if (read_valid) begin
      read_from_line_reg <= wbb_from_line_reg[read_wbb];
      read_beat_reg <= read_beat;
    end
  end

  bll_ram_1r1w #(
      .DEPTH(NumWbb * BEATS),
      .WIDTH(VictimW)
  ) u_victim_ram (
      .clk  (clk),
      .we   (wbb_wr_valid),
      .waddr({wbb_wr_idx, wbb_wr_beat}),
      .wdata({wbb_wr_poison, wbb_wr_data}),
      .re   (read_valid),
      .raddr({read_wbb, read_beat}),
      .rdata(victim_rdata)
  );

  bll_ram_1r1w #(
      .DEPTH(NumWbb),
      .WIDTH(LineBits)
  ) u_line_ram (
      .clk  (clk),
      .we   (mop_line_valid || line_wt_write),
      .waddr(mop_line_valid ? mop_line_wbb : wt_wr_wbb),
      .wdata(mop_line_valid ? mop_line_data : wt_wr_data),
      .re   (read_valid),
      .raddr(read_wbb),
      .rdata(line_rdata)
  );

  wire [DATA_W-1:0] read_data = read_from_line_reg ? line_rdata[read_beat_reg*DATA_W+:DATA_W]
      : victim_rdata[DATA_W-1:0];
  wire [WORDS_BEAT-1:0] read_poison = read_from_line_reg ? {WORDS_BEAT{1'b0}}
      : victim_rdata[DATA_W+:WORDS_BEAT];

  assign wbb_rd_data = read_data;
  assign wbb_rd_poison = read_poison;

  // Copy engine: one beat at a time, read, then write into the line buffer
  assign copy_req_ready = !copy_busy_reg;
  wire copy_start = copy_req_valid && !copy_busy_reg;
  wire copy_write_done = copy_hold_reg && copy_wr_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      copy_busy_reg <= 1'b0;
      copy_wait_reg <= 1'b0;
      copy_hold_reg <= 1'b0;
      copy_done_reg <= 1'b0;
      copy_beat_reg <= {BEAT_W{1'b0}};
    end else begin
      copy_done_reg <= 1'b0;
      if (copy_start) begin
        copy_busy_reg <= 1'b1;
        copy_beat_reg <= {BEAT_W{1'b0}};
      end
      copy_wait_reg <= copy_read;
      if (copy_wait_reg) begin
        copy_hold_reg <= 1'b1;
      end
      if (copy_write_done) begin
        copy_hold_reg <= 1'b0;
        copy_beat_reg <= copy_beat_reg + 1'b1;
        if (copy_beat_reg == LastBeat) begin
          copy_busy_reg <= 1'b0;
          copy_done_reg <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (copy_start) begin
      copy_mshr_reg <= copy_req_mshr;
      copy_lb_reg   <= copy_req_lb;
      copy_wbb_reg  <= copy_req_wbb;
    end
    if (copy_wait_reg) begin
      copy_data_reg   <= read_data;
      copy_poison_reg <= read_poison;
    end
  end

  assign copy_wr_valid = copy_hold_reg;
  assign copy_wr_lb = copy_lb_reg;
  assign copy_wr_beat = copy_beat_reg;
  assign copy_wr_data = copy_data_reg;
  assign copy_wr_poison = copy_poison_reg;
  assign copy_done_valid = copy_done_reg;
  assign copy_done_mshr = copy_mshr_reg;
  assign copy_done_lb = copy_lb_reg;
  assign copy_done_wbb = copy_wbb_reg;

endmodule
