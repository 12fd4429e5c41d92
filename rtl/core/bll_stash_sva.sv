// Checkers for the stash counts
module bll_stash_sva #(
    parameter integer PARTID_W    = 5,
    parameter integer NUM_PARTIDS = 1 << PARTID_W
) (
    input wire clk,
    input wire rst_n,
    input wire stash_inc_valid,
    input wire [PARTID_W-1:0] stash_inc_partid,
    input wire stash_dec_valid,
    input wire [PARTID_W-1:0] stash_dec_partid,
    input wire [NUM_PARTIDS*16-1:0] act_stash_quota,
    input wire [NUM_PARTIDS*5-1:0] stash_room,
    input wire [NUM_PARTIDS*16-1:0] stash_occ
);

  wire same = stash_inc_valid && stash_dec_valid && (stash_inc_partid == stash_dec_partid);
  wire [15:0] dec_count = stash_occ[stash_dec_partid*16+:16];
  wire [15:0] inc_count = stash_occ[stash_inc_partid*16+:16];

  // a mark never goes from an empty count, and a count never wraps
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      stash_dec_valid && !same |-> dec_count != 16'd0);
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      stash_inc_valid && !same |-> inc_count != 16'hffff);

  // room flags follow the count and quota of the cycle before
  genvar part;
  generate
    for (part = 0; part < NUM_PARTIDS; part = part + 1) begin : g_part
      wire [17:0] quota_wide = {2'b0, act_stash_quota[part*16+:16]};
      wire signed [17:0] left = quota_wide - {2'b0, stash_occ[part*16+:16]};
      wire [4:0] expected = {
        left > 18'sd2, left > 18'sd1, left > 18'sd0, left > -18'sd1, left > -18'sd2
      };
      reg [4:0] expected_reg;
      reg armed_reg;

      // last cycle's expectation, checked only when that cycle was out of reset
      always @(posedge clk) begin
        expected_reg <= expected;
        armed_reg <= rst_n;
      end

      assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
          armed_reg |-> stash_room[part*5+:5] == expected_reg);
    end
  endgenerate

endmodule

bind bll_stash bll_stash_sva #(
    .PARTID_W(PARTID_W),
    .NUM_PARTIDS(NUM_PARTIDS)
) u_stash_sva (
    .clk(clk),
    .rst_n(rst_n),
    .stash_inc_valid(stash_inc_valid),
    .stash_inc_partid(stash_inc_partid),
    .stash_dec_valid(stash_dec_valid),
    .stash_dec_partid(stash_dec_partid),
    .act_stash_quota(act_stash_quota),
    .stash_room(stash_room),
    .stash_occ(stash_occ)
);
