`include "bll_defs.vh"

// Checkers for the maintenance engine
module bll_maint_sva #(
    parameter integer SET_W    = 11,
    parameter integer PARTID_W = 5
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   mt_go,
    input wire                   mt_done,
    input wire                   mt_iop_valid,
    input wire                   mt_iop_ready,
    input wire [ `BLL_IOP_W-1:0] mt_iop_op,
    input wire [`BLL_LINE_W-1:0] mt_iop_line,
    input wire [ `BLL_WAY_W-1:0] mt_iop_way,
    input wire [   PARTID_W-1:0] mt_iop_partid,
    input wire                   mt_rsp_valid,
    input wire                   mt_cmd_busy,
    input wire [            1:0] mt_cmd_op,
    input wire [            1:0] mt_cmd_scope,
    input wire [`BLL_USER_PARTID_W-1:0] mt_cmd_partid,
    input wire [ `BLL_WAY_W-1:0] mt_cmd_way,
    input wire [`BLL_LINE_W-1:0] mt_cmd_lo_line,
    input wire [`BLL_LINE_W-1:0] mt_cmd_hi_line,
    input wire                   mt_snap
);

  // Operations in flight and the command's progress
  reg in_flight_reg;
  reg snapped_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_flight_reg <= 1'b0;
      snapped_reg   <= 1'b0;
    end else begin
      if (mt_iop_valid && mt_iop_ready) begin
        in_flight_reg <= 1'b1;
      end else if (mt_rsp_valid) begin
        in_flight_reg <= 1'b0;
      end
      if (mt_go) begin
        snapped_reg <= 1'b0;
      end else if (mt_snap) begin
        snapped_reg <= 1'b1;
      end
    end
  end

  // One operation at a time, and an answer only for one
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      !(mt_iop_valid && in_flight_reg));
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      mt_rsp_valid |-> in_flight_reg);

  // An offered operation stays until it is taken
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      mt_iop_valid && !mt_iop_ready |=>
      mt_iop_valid && $stable(
      mt_iop_op
  ) && $stable(
      mt_iop_line
  ) && $stable(
      mt_iop_way
  ) && $stable(
      mt_iop_partid
  ));

  // A set address only, and a PARTID only with RECLAIM
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) mt_iop_valid |->
      (mt_iop_line[`BLL_LINE_W-1:SET_W] == {(`BLL_LINE_W - SET_W) {1'b0}}));
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) mt_iop_valid &&
      (mt_iop_op != `BLL_IOP_RECLAIM) |-> (mt_iop_partid == {PARTID_W{1'b0}}));
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) mt_iop_valid |->
      (mt_iop_op != `BLL_IOP_ECC_INVAL));

  // The scope holds still while the command runs
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) mt_cmd_busy && $past(
      rst_n && mt_cmd_busy
  ) |-> $stable(
      mt_cmd_op
  ) && $stable(
      mt_cmd_scope
  ) && $stable(
      mt_cmd_partid
  ) && $stable(
      mt_cmd_way
  ) && $stable(
      mt_cmd_lo_line
  ) && $stable(
      mt_cmd_hi_line
  ));

  // Done comes once per command, after the snapshot
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) mt_done |=> !mt_done);
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) mt_done |-> snapped_reg);
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) mt_snap |=> !mt_snap);

endmodule

bind bll_maint bll_maint_sva #(
    .SET_W   (SET_W),
    .PARTID_W(PARTID_W)
) u_maint_sva (
    .clk(clk),
    .rst_n(rst_n),
    .mt_go(mt_go),
    .mt_done(mt_done),
    .mt_iop_valid(mt_iop_valid),
    .mt_iop_ready(mt_iop_ready),
    .mt_iop_op(mt_iop_op),
    .mt_iop_line(mt_iop_line),
    .mt_iop_way(mt_iop_way),
    .mt_iop_partid(mt_iop_partid),
    .mt_rsp_valid(mt_rsp_valid),
    .mt_cmd_busy(mt_cmd_busy),
    .mt_cmd_op(mt_cmd_op),
    .mt_cmd_scope(mt_cmd_scope),
    .mt_cmd_partid(mt_cmd_partid),
    .mt_cmd_way(mt_cmd_way),
    .mt_cmd_lo_line(mt_cmd_lo_line),
    .mt_cmd_hi_line(mt_cmd_hi_line),
    .mt_snap(mt_snap)
);
