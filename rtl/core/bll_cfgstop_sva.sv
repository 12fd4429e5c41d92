// Checkers for the configuration stop
module bll_cfgstop_sva #(
    parameter integer SET_W       = 11,
    parameter integer PARTID_W    = 5,
    parameter integer NUM_PARTIDS = 1 << PARTID_W
) (
    input wire clk,
    input wire rst_n,
    input wire [2:0] slice_id,
    input wire cfg_rd_valid,
    input wire [2:0] cfg_rd_slice,
    input wire [19:0] cfg_rd_addr,
    input wire cfg_rd_ack,
    input wire occ_inc_valid,
    input wire [PARTID_W-1:0] occ_inc_partid,
    input wire occ_dec_valid,
    input wire [PARTID_W-1:0] occ_dec_partid,
    input wire [NUM_PARTIDS*16-1:0] occupancy
);

  localparam integer SliceLines = (1 << SET_W) * 16;

  wire unused_offset = &{1'b0, cfg_rd_addr[11:0]};

  wire own_read = cfg_rd_valid && (cfg_rd_slice == slice_id) &&
      (cfg_rd_addr[19:12] == {5'h02, slice_id});

  // a read of this slice is answered two cycles later, and only then
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) own_read |=> ##1 cfg_rd_ack);
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) cfg_rd_ack |-> $past(
      own_read, 2
  ));

  // occupancy never wraps and never exceeds the slice
  genvar part;
  generate
    for (part = 0; part < NUM_PARTIDS; part = part + 1) begin : g_part
      wire down = occ_dec_valid && (occ_dec_partid == part) &&
          !(occ_inc_valid && (occ_inc_partid == part));
      wire up = occ_inc_valid && (occ_inc_partid == part) &&
          !(occ_dec_valid && (occ_dec_partid == part));
      assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
          down |-> occupancy[part*16+:16] != 16'd0);
      assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
          up |-> {16'd0, occupancy[part*16+:16]} < SliceLines);
    end
  endgenerate

endmodule

bind bll_cfgstop bll_cfgstop_sva #(
    .SET_W(SET_W),
    .PARTID_W(PARTID_W)
) u_cfgstop_sva (
    .clk(clk),
    .rst_n(rst_n),
    .slice_id(slice_id),
    .cfg_rd_valid(cfg_rd_valid),
    .cfg_rd_slice(cfg_rd_slice),
    .cfg_rd_addr(cfg_rd_addr),
    .cfg_rd_ack(cfg_rd_ack),
    .occ_inc_valid(occ_inc_valid),
    .occ_inc_partid(occ_inc_partid),
    .occ_dec_valid(occ_dec_valid),
    .occ_dec_partid(occ_dec_partid),
    .occupancy(occupancy)
);
