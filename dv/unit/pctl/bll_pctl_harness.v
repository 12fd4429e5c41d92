`include "bll_defs.vh"

// Partition controller with a model of the slices' monitor read-out. The test
// loads each slice's snapshot table through tbl_wr_*, and every slice answers
// a request UMON_RD_LAT cycles later from that table. Entries 18 to 31 read 0.
// A second divider instance lets the tests drive the divider directly.
module bll_pctl_harness #(
    parameter integer NUM_SLICES  = 8,
    parameter integer PARTID_W    = 5,
    parameter integer UMON_RD_LAT = `BLL_UMON_RD_LAT
) (
    input wire clk,
    input wire rst_n,

    // register port
    input  wire        pctl_reg_valid,
    input  wire        pctl_reg_write,
    input  wire [ 7:0] pctl_reg_addr,
    input  wire [31:0] pctl_reg_wdata,
    input  wire [ 3:0] pctl_reg_strb,
    output wire [31:0] pctl_reg_rdata,
    output wire        pctl_reg_err,

    // inputs from the register block
    input wire                          epoch_boundary,
    input wire [(1 << PARTID_W)*32-1:0] inst_count,
    input wire [ (1 << PARTID_W)*8-1:0] part_weight,
    input wire [                  47:0] umon_bind_active,

    // snapshot table load, one 32-bit counter of one slice a cycle
    input wire        tbl_wr_valid,
    input wire [ 2:0] tbl_wr_slice,
    input wire [ 2:0] tbl_wr_monitor,
    input wire [ 4:0] tbl_wr_entry,
    input wire [31:0] tbl_wr_data,

    // read-out requests, for observation
    output wire       umon_rd_valid,
    output wire [2:0] umon_rd_monitor,
    output wire [4:0] umon_rd_entry,

    // updates, with the register block's side driven by the test
    output wire                       upd_req,
    input  wire                       upd_grant,
    output wire                       upd_wr_valid,
    output wire [`BLL_APB_ADDR_W-1:0] upd_wr_addr,
    output wire [               31:0] upd_wr_data,
    output wire                       upd_go,
    input  wire                       commit_pending,
    input  wire                       commit_rejected,
    input  wire                       cfg_apply,

    output wire pctl_enable,
    output wire pctl_done,

    // a second divider for the divider's own tests
    input  wire        div_start,
    input  wire        div_short,
    input  wire [63:0] div_dividend,
    input  wire [31:0] div_divisor,
    output wire        div_busy,
    output wire        div_done,
    output wire [31:0] div_quotient
);

  localparam integer Entries = 18;

  reg [31:0] table_reg[0:NUM_SLICES*8*Entries-1];
  reg [UMON_RD_LAT-1:0] pipe_valid_reg;
  reg [UMON_RD_LAT*8-1:0] pipe_addr_reg;
  wire [NUM_SLICES*32-1:0] umon_rd_data;

  // Table load
  always @(posedge clk) begin
    if (tbl_wr_valid && tbl_wr_entry < Entries && {1'b0, tbl_wr_slice} < NUM_SLICES) begin
      table_reg[(tbl_wr_slice*8+tbl_wr_monitor)*Entries+tbl_wr_entry] <= tbl_wr_data;
    end
  end

  // Request delay line
  always @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid_reg <= {UMON_RD_LAT{1'b0}};
      pipe_addr_reg  <= {UMON_RD_LAT * 8{1'b0}};
    end else begin
      pipe_valid_reg <= (pipe_valid_reg << 1) | {{(UMON_RD_LAT - 1) {1'b0}}, umon_rd_valid};
      pipe_addr_reg <= (pipe_addr_reg << 8) | {{(UMON_RD_LAT * 8 - 8) {1'b0}}, umon_rd_monitor, umon_rd_entry};
    end
  end

  // Answers, with a fill pattern in cycles that answer nothing
  wire answer_valid = pipe_valid_reg[UMON_RD_LAT-1];
  wire [7:0] answer_addr = pipe_addr_reg[(UMON_RD_LAT-1)*8+:8];
  genvar slice;
  generate
    for (slice = 0; slice < NUM_SLICES; slice = slice + 1) begin : g_answer
      assign umon_rd_data[slice*32+:32] = !answer_valid ? 32'hA5A5_A5A5 :
          (answer_addr[4:0] < Entries) ?
          table_reg[(slice*8+answer_addr[7:5])*Entries+answer_addr[4:0]] : 32'd0;
    end
  endgenerate

  bll_pctl #(
      .NUM_SLICES (NUM_SLICES),
      .PARTID_W   (PARTID_W),
      .UMON_RD_LAT(UMON_RD_LAT)
  ) u_pctl (
      .clk(clk),
      .rst_n(rst_n),
      .pctl_reg_valid(pctl_reg_valid),
      .pctl_reg_write(pctl_reg_write),
      .pctl_reg_addr(pctl_reg_addr),
      .pctl_reg_wdata(pctl_reg_wdata),
      .pctl_reg_strb(pctl_reg_strb),
      .pctl_reg_rdata(pctl_reg_rdata),
      .pctl_reg_err(pctl_reg_err),
      .epoch_boundary(epoch_boundary),
      .inst_count(inst_count),
      .part_weight(part_weight),
      .umon_bind_active(umon_bind_active),
      .umon_rd_valid(umon_rd_valid),
      .umon_rd_monitor(umon_rd_monitor),
      .umon_rd_entry(umon_rd_entry),
      .umon_rd_data(umon_rd_data),
      .upd_req(upd_req),
      .upd_grant(upd_grant),
      .upd_wr_valid(upd_wr_valid),
      .upd_wr_addr(upd_wr_addr),
      .upd_wr_data(upd_wr_data),
      .upd_go(upd_go),
      .commit_pending(commit_pending),
      .commit_rejected(commit_rejected),
      .cfg_apply(cfg_apply),
      .pctl_enable(pctl_enable),
      .pctl_done(pctl_done)
  );

  bll_pctl_div u_div_probe (
      .clk(clk),
      .rst_n(rst_n),
      .start(div_start),
      .short(div_short),
      .dividend(div_dividend),
      .divisor(div_divisor),
      .busy(div_busy),
      .done(div_done),
      .quotient(div_quotient)
  );

endmodule
