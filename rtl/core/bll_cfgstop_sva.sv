// Checkers for the configuration stop
module bll_cfgstop_sva (
    input wire clk,
    input wire rst_n,
    input wire [2:0] slice_id,
    input wire cfg_rd_valid,
    input wire [2:0] cfg_rd_slice,
    input wire [19:0] cfg_rd_addr,
    input wire cfg_rd_ack
);

  wire unused_offset = &{1'b0, cfg_rd_addr[11:0]};

  wire own_read = cfg_rd_valid && (cfg_rd_slice == slice_id) &&
      (cfg_rd_addr[19:12] == {5'h02, slice_id});

  // a read of this slice is answered two cycles later, and only then
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) own_read |=> ##1 cfg_rd_ack);
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) cfg_rd_ack |-> $past(
      own_read, 2
  ));

endmodule

bind bll_cfgstop bll_cfgstop_sva u_cfgstop_sva (
    .clk(clk),
    .rst_n(rst_n),
    .slice_id(slice_id),
    .cfg_rd_valid(cfg_rd_valid),
    .cfg_rd_slice(cfg_rd_slice),
    .cfg_rd_addr(cfg_rd_addr),
    .cfg_rd_ack(cfg_rd_ack)
);
