`include "bll_defs.vh"

// Port-level checks for bll_data
module bll_data_sva #(
    parameter integer SET_W      = 11,
    parameter integer DATA_W     = 256,
    parameter integer PARTID_W   = 5,
    parameter integer BEATS      = `BLL_LINE_BITS / DATA_W,
    parameter integer BEAT_W     = (BEATS > 2) ? 2 : 1,
    parameter integer WORDS_BEAT = DATA_W / 64
)
// The checker takes every port of the unit, and some are not checked
/* verilator lint_off UNUSEDSIGNAL */
(
    input wire                       clk,
    input wire                       rst_n,
    input wire [     `BLL_BANKS-1:0] dt_bank_afull,
    input wire                       dop_valid,
    input wire [     `BLL_DOP_W-1:0] dop_op,
    input wire [          SET_W-1:0] dop_set,
    input wire [     `BLL_WAY_W-1:0] dop_way,
    input wire [    `BLL_LINE_W-1:0] dop_line,
    input wire [       PARTID_W-1:0] dop_partid,
    input wire [  `BLL_HANDLE_W-1:0] dop_handle,
    input wire [`BLL_LINE_BYTES-1:0] dop_mask,
    input wire [ `BLL_LINE_BITS-1:0] dop_wdata,
    input wire                       dop_clean,
    input wire [  `BLL_LB_IDX_W-1:0] dop_lb,
    input wire [ `BLL_WBB_IDX_W-1:0] dop_wbb,
    input wire                       dop_victim_dirty,
    input wire [    `BLL_LINE_W-1:0] dop_victim_line,
    input wire [       PARTID_W-1:0] dop_victim_partid,
    input wire                       dt_rd_valid,
    input wire [  `BLL_HANDLE_W-1:0] dt_rd_handle,
    input wire [         BEAT_W-1:0] dt_rd_beat,
    input wire [         DATA_W-1:0] dt_rd_data,
    input wire                       dt_rd_err,
    input wire                       dt_wdone_valid,
    input wire [  `BLL_HANDLE_W-1:0] dt_wdone_handle,
    input wire                       dt_wdone_err,
    input wire                       dt_rmw_valid,
    input wire [          SET_W-1:0] dt_rmw_set,
    input wire [     `BLL_WAY_W-1:0] dt_rmw_way,
    input wire                       dt_rmw_bad,
    input wire                       dt_iop_valid,
    input wire                       dt_iop_ready,
    input wire [     `BLL_IOP_W-1:0] dt_iop_op,
    input wire [    `BLL_LINE_W-1:0] dt_iop_line,
    input wire [     `BLL_WAY_W-1:0] dt_iop_way,
    input wire [  `BLL_HANDLE_W-1:0] dt_iop_handle,
    input wire                       dt_iop_write,
    input wire                       lb_rd_valid,
    input wire [  `BLL_LB_IDX_W-1:0] lb_rd_lb,
    input wire [         BEAT_W-1:0] lb_rd_beat,
    input wire [         DATA_W-1:0] lb_rd_data,
    input wire                       dt_fill_done_valid,
    input wire [  `BLL_LB_IDX_W-1:0] dt_fill_done_lb,
    input wire                       wbb_wr_valid,
    input wire [ `BLL_WBB_IDX_W-1:0] wbb_wr_idx,
    input wire [         BEAT_W-1:0] wbb_wr_beat,
    input wire [         DATA_W-1:0] wbb_wr_data,
    input wire [     WORDS_BEAT-1:0] wbb_wr_poison,
    input wire                       wbb_wr_last,
    input wire                       err_valid,
    input wire [     `BLL_ERR_W-1:0] err_type,
    input wire [    `BLL_LINE_W-1:0] err_line,
    input wire [       PARTID_W-1:0] err_partid,
    input wire [     `BLL_WAY_W-1:0] err_way,
    input wire [                7:0] err_syndrome
);
  /* verilator lint_on UNUSEDSIGNAL */

  // Checks start after time zero. The simulator's random start state can
  // show a clock edge there with rst_n high, before any reset was applied.
  wire checking = rst_n && ($time != 0);

  localparam integer LAST_BEAT_VALUE = BEATS - 1;
  localparam [BEAT_W-1:0] LAST_BEAT = LAST_BEAT_VALUE[BEAT_W-1:0];
  localparam integer OPEN_W = 10;

  // Partly written words of a write
  function automatic logic has_partial(input logic [`BLL_LINE_BYTES-1:0] mask);
    has_partial = 1'b0;
    for (int word = 0; word < `BLL_WORDS; word++) begin
      if (mask[word*8+:8] != 8'h00 && mask[word*8+:8] != 8'hff) has_partial = 1'b1;
    end
  endfunction

  // Operations still owed an answer. A killed read answers with its
  // ECC_INVAL handshake, which can come later than the kill, so these
  // counts never fall below the true number.
  logic [OPEN_W-1:0] reads_open_reg;
  logic [OPEN_W-1:0] writes_open_reg;
  logic [OPEN_W-1:0] fills_open_reg;

  wire read_in = dop_valid && dop_op == `BLL_DOP_READ;
  wire read_out = (dt_rd_valid && dt_rd_beat == '0) ||
      (dt_iop_valid && dt_iop_ready && dt_iop_op == `BLL_IOP_ECC_INVAL);
  wire write_in = dop_valid && dop_op == `BLL_DOP_WRITE && has_partial(dop_mask);
  wire write_out = dt_wdone_valid || (dt_rmw_valid && dt_rmw_bad);
  wire fill_in = dop_valid && dop_op == `BLL_DOP_FILL;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_open_reg  <= '0;
      writes_open_reg <= '0;
      fills_open_reg  <= '0;
    end else begin
      reads_open_reg  <= reads_open_reg + OPEN_W'(read_in) - OPEN_W'(read_out);
      writes_open_reg <= writes_open_reg + OPEN_W'(write_in) - OPEN_W'(write_out);
      fills_open_reg  <= fills_open_reg + OPEN_W'(fill_in) - OPEN_W'(dt_fill_done_valid);
    end
  end

  a_read_answer_owed :
  assert property (@(posedge clk) disable iff (!checking) read_out |-> reads_open_reg != '0);

  a_write_answer_owed :
  assert property (@(posedge clk) disable iff (!checking) write_out |-> writes_open_reg != '0);

  a_fill_answer_owed :
  assert property (@(posedge clk) disable iff (!checking) dt_fill_done_valid |-> fills_open_reg != '0);

  // Hit lines go out whole, in beat order, one beat a cycle
  a_rd_next_beat :
  assert property (@(posedge clk) disable iff (!checking)
      dt_rd_valid && dt_rd_beat != LAST_BEAT |=>
      dt_rd_valid && dt_rd_beat == $past(
      dt_rd_beat
  ) + 1'b1 && $stable(
      dt_rd_handle
  ) && $stable(
      dt_rd_err
  ));

  a_rd_starts_at_zero :
  assert property (@(posedge clk) disable iff (!checking) dt_rd_valid && dt_rd_beat != '0 |-> $past(
      rst_n && dt_rd_valid
  ) && $past(
      dt_rd_beat
  ) == dt_rd_beat - 1'b1);

  // Victim rows and line-buffer reads stream a whole line
  a_wbb_next_row :
  assert property (@(posedge clk) disable iff (!checking)
      wbb_wr_valid && !wbb_wr_last |=>
      wbb_wr_valid && wbb_wr_beat == $past(
      wbb_wr_beat
  ) + 1'b1 && $stable(
      wbb_wr_idx
  ));

  a_wbb_last_row :
  assert property (@(posedge clk) disable iff (!checking)
      wbb_wr_valid |-> wbb_wr_last == (wbb_wr_beat == LAST_BEAT));

  a_lb_next_beat :
  assert property (@(posedge clk) disable iff (!checking)
      lb_rd_valid && lb_rd_beat != LAST_BEAT |=>
      lb_rd_valid && lb_rd_beat == $past(
      lb_rd_beat
  ) + 1'b1 && $stable(
      lb_rd_lb
  ));

  a_lb_starts_at_zero :
  assert property (@(posedge clk) disable iff (!checking) lb_rd_valid && lb_rd_beat != '0 |-> $past(
      rst_n && lb_rd_valid
  ));

  // ECC_INVAL channel
  a_iop_held :
  assert property (@(posedge clk) disable iff (!checking)
      dt_iop_valid && !dt_iop_ready |=> dt_iop_valid && $stable(
      dt_iop_line
  ) && $stable(
      dt_iop_way
  ) && $stable(
      dt_iop_handle
  ));

  a_iop_kind :
  assert property (@(posedge clk) disable iff (!checking)
      dt_iop_valid |-> (dt_iop_op == `BLL_IOP_ECC_INVAL || dt_iop_op == `BLL_IOP_SCRUB) &&
      !dt_iop_write);

  // A bad clean merge writes nothing and completes nothing
  a_rmw_bad_no_done :
  assert property (@(posedge clk) disable iff (!checking)
      dt_rmw_valid && dt_rmw_bad |-> !dt_wdone_valid);

  a_rmw_good_done :
  assert property (@(posedge clk) disable iff (!checking)
      dt_rmw_valid && !dt_rmw_bad |-> dt_wdone_valid && !dt_wdone_err);

endmodule

bind bll_data bll_data_sva #(
    .SET_W(SET_W),
    .DATA_W(DATA_W),
    .PARTID_W(PARTID_W),
    .BEATS(BEATS),
    .BEAT_W(BEAT_W),
    .WORDS_BEAT(WORDS_BEAT)
) u_bll_data_sva (
    .clk(clk),
    .rst_n(rst_n),
    .dt_bank_afull(dt_bank_afull),
    .dop_valid(dop_valid),
    .dop_op(dop_op),
    .dop_set(dop_set),
    .dop_way(dop_way),
    .dop_line(dop_line),
    .dop_partid(dop_partid),
    .dop_handle(dop_handle),
    .dop_mask(dop_mask),
    .dop_wdata(dop_wdata),
    .dop_clean(dop_clean),
    .dop_lb(dop_lb),
    .dop_wbb(dop_wbb),
    .dop_victim_dirty(dop_victim_dirty),
    .dop_victim_line(dop_victim_line),
    .dop_victim_partid(dop_victim_partid),
    .dt_rd_valid(dt_rd_valid),
    .dt_rd_handle(dt_rd_handle),
    .dt_rd_beat(dt_rd_beat),
    .dt_rd_data(dt_rd_data),
    .dt_rd_err(dt_rd_err),
    .dt_wdone_valid(dt_wdone_valid),
    .dt_wdone_handle(dt_wdone_handle),
    .dt_wdone_err(dt_wdone_err),
    .dt_rmw_valid(dt_rmw_valid),
    .dt_rmw_set(dt_rmw_set),
    .dt_rmw_way(dt_rmw_way),
    .dt_rmw_bad(dt_rmw_bad),
    .dt_iop_valid(dt_iop_valid),
    .dt_iop_ready(dt_iop_ready),
    .dt_iop_op(dt_iop_op),
    .dt_iop_line(dt_iop_line),
    .dt_iop_way(dt_iop_way),
    .dt_iop_handle(dt_iop_handle),
    .dt_iop_write(dt_iop_write),
    .lb_rd_valid(lb_rd_valid),
    .lb_rd_lb(lb_rd_lb),
    .lb_rd_beat(lb_rd_beat),
    .lb_rd_data(lb_rd_data),
    .dt_fill_done_valid(dt_fill_done_valid),
    .dt_fill_done_lb(dt_fill_done_lb),
    .wbb_wr_valid(wbb_wr_valid),
    .wbb_wr_idx(wbb_wr_idx),
    .wbb_wr_beat(wbb_wr_beat),
    .wbb_wr_data(wbb_wr_data),
    .wbb_wr_poison(wbb_wr_poison),
    .wbb_wr_last(wbb_wr_last),
    .err_valid(err_valid),
    .err_type(err_type),
    .err_line(err_line),
    .err_partid(err_partid),
    .err_way(err_way),
    .err_syndrome(err_syndrome)
);
