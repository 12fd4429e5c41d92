`include "bll_defs.vh"

// Checkers for the configuration stop
module bll_cfgstop_sva #(
    parameter integer PARTID_W = 5
) (
    input wire clk,
    input wire rst_n,
    input wire [2:0] slice_id,
    input wire [`BLL_NUM_CNT-1:0] ev_valid,
    input wire [`BLL_NUM_CNT*PARTID_W-1:0] ev_partid,
    input wire cfg_rd_valid,
    input wire [2:0] cfg_rd_slice,
    input wire [19:0] cfg_rd_addr,
    input wire cfg_rd_ack
);

  wire unused_offset = &{1'b0, cfg_rd_addr[11:0]};

  wire own_read = cfg_rd_valid && (cfg_rd_slice == slice_id) &&
      (cfg_rd_addr[19:12] == {5'h02, slice_id});

  // a read of this slice is answered two cycles later, and only then. A
  // reset in between drops the read.
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) own_read |=> ##1 cfg_rd_ack);
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) cfg_rd_ack |-> $past(
      rst_n
  ) && $past(
      rst_n && own_read, 2
  ));

  // The requester kinds of one cycle name one PARTID, because they share a row update
  reg same_requester;
  reg found;
  reg [PARTID_W-1:0] first_partid;
  integer kind;
  always @(*) begin
    same_requester = 1'b1;
    found = 1'b0;
    first_partid = {PARTID_W{1'b0}};
    for (kind = 1; kind <= 12; kind = kind + 1) begin
      if ((kind <= 6 || kind == 8 || kind == 12) && ev_valid[kind]) begin
        if (!found) begin
          found = 1'b1;
          first_partid = ev_partid[kind*PARTID_W+:PARTID_W];
        end else if (ev_partid[kind*PARTID_W+:PARTID_W] != first_partid) begin
          same_requester = 1'b0;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) same_requester);

endmodule

bind bll_cfgstop bll_cfgstop_sva #(
    .PARTID_W(PARTID_W)
) u_cfgstop_sva (
    .clk(clk),
    .rst_n(rst_n),
    .slice_id(slice_id),
    .ev_valid(ev_valid),
    .ev_partid(ev_partid),
    .cfg_rd_valid(cfg_rd_valid),
    .cfg_rd_slice(cfg_rd_slice),
    .cfg_rd_addr(cfg_rd_addr),
    .cfg_rd_ack(cfg_rd_ack)
);
