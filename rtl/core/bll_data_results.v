`include "bll_defs.vh"

// Result queues of one data bank: log entries, internal operations, write
// results and fill completions. An operation starts only if every queue it
// can still push into holds room for it and for every other open operation.
module bll_data_results #(
    parameter integer ERR_W  = 8,
    parameter integer IOP_W  = 8,
    parameter integer WRES_W = 8
) (
    input wire clk,
    input wire rst_n,

    // open operations
    input wire start_op,
    input wire decide,

    // room for a new operation
    output wire err_room,
    output wire iop_room,
    output wire wres_room,
    output wire fill_done_room,

    // pushes
    input wire                     err_push,
    input wire [        ERR_W-1:0] err_push_data,
    input wire                     iop_push,
    input wire [        IOP_W-1:0] iop_push_data,
    input wire                     wres_push,
    input wire [       WRES_W-1:0] wres_push_data,
    input wire                     fill_done_push,
    input wire [`BLL_LB_IDX_W-1:0] fill_done_push_lb,

    // queue heads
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

  localparam integer ERR_DEPTH = 4;
  localparam integer IOP_DEPTH = 2;
  localparam integer WRES_DEPTH = 2;
  localparam integer FILL_DONE_DEPTH = 2;
  localparam integer ERR_COUNT_W = $clog2(ERR_DEPTH + 1);
  localparam integer IOP_COUNT_W = $clog2(IOP_DEPTH + 1);
  localparam integer WRES_COUNT_W = $clog2(WRES_DEPTH + 1);
  localparam integer FILL_DONE_COUNT_W = $clog2(FILL_DONE_DEPTH + 1);
  localparam integer OPEN_W = 2;

  // The queues' s_ready outputs are only read by the bound checker, which
  // shows that the start conditions keep every queue from overflowing.
  /* verilator lint_off UNUSEDSIGNAL */
  wire err_ready_in;
  wire iop_ready_in;
  wire wres_ready_in;
  wire fill_done_ready_in;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [ERR_COUNT_W-1:0] err_count;
  wire [IOP_COUNT_W-1:0] iop_count;
  wire [WRES_COUNT_W-1:0] wres_count;
  wire [FILL_DONE_COUNT_W-1:0] fill_done_count;
  reg [OPEN_W-1:0] open_ops_reg;

  // Room for every open operation
  assign err_room = ({{(32 - ERR_COUNT_W) {1'b0}}, err_count} +
                     {{(32 - OPEN_W) {1'b0}}, open_ops_reg}) < ERR_DEPTH;
  assign iop_room = ({{(32 - IOP_COUNT_W) {1'b0}}, iop_count} +
                     {{(32 - OPEN_W) {1'b0}}, open_ops_reg}) < IOP_DEPTH;
  assign wres_room = ({{(32 - WRES_COUNT_W) {1'b0}}, wres_count} +
                      {{(32 - OPEN_W) {1'b0}}, open_ops_reg}) < WRES_DEPTH;
  assign fill_done_room = ({{(32 - FILL_DONE_COUNT_W) {1'b0}}, fill_done_count} < FILL_DONE_DEPTH);

  always @(posedge clk) begin
    if (!rst_n) begin
      open_ops_reg <= {OPEN_W{1'b0}};
    end else begin
      open_ops_reg <= open_ops_reg + {{(OPEN_W - 1) {1'b0}}, start_op} -
          {{(OPEN_W - 1) {1'b0}}, decide};
    end
  end

  bll_fifo #(
      .DEPTH(ERR_DEPTH),
      .WIDTH(ERR_W)
  ) u_err_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(err_push),
      .s_ready(err_ready_in),
      .s_data(err_push_data),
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
      .s_data(iop_push_data),
      .m_valid(iop_valid),
      .m_ready(iop_ready),
      .m_data(iop_data),
      .count(iop_count)
  );

  bll_fifo #(
      .DEPTH(WRES_DEPTH),
      .WIDTH(WRES_W)
  ) u_wres_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(wres_push),
      .s_ready(wres_ready_in),
      .s_data(wres_push_data),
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
      .s_data(fill_done_push_lb),
      .m_valid(fill_done_valid),
      .m_ready(fill_done_ready),
      .m_data(fill_done_lb),
      .count(fill_done_count)
  );

endmodule
