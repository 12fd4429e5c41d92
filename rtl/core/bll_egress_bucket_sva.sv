// Checks for one token bucket
module bll_egress_bucket_sva (
    input wire        clk,
    input wire        rst_n,
    input wire [31:0] bw_config,
    input wire        charge,
    input wire        charge_more,
    input wire        ready,
    input wire        ready_two,
    input wire [23:0] level_reg,
    input wire        token_reg,
    input wire        two_reg
);

  wire checking = rst_n && ($time != 0);
  wire unused_bits = &{1'b0, bw_config[30:24]};
  wire unlimited = bw_config[31];
  wire [23:0] full = {bw_config[23:16], 16'h0000};
  wire [24:0] raised = {1'b0, level_reg} + {9'd0, bw_config[15:0]};

  // The token bit is the level's integer part
  a_token_bit :
  assert property (@(posedge clk) disable iff (!checking) token_reg == (level_reg[23:16] != 8'd0));

  a_charge_with_token :
  assert property (@(posedge clk) disable iff (!checking) charge |-> ready);

  a_second_charge :
  assert property (@(posedge clk) disable iff (!checking) charge_more |-> charge && ready_two);

  a_two_bit :
  assert property (@(posedge clk) disable iff (!checking) two_reg == (level_reg[23:17] != 7'd0));

  // The level never passes the burst it was clipped at
  a_level_clipped :
  assert property (@(posedge clk) disable iff (!checking) ##1 level_reg <= $past(full));

  a_unlimited_full :
  assert property (@(posedge clk) disable iff (!checking) unlimited |=> level_reg == $past(full));

  // A regulated level rises by at most the rate and falls by at most one token
  a_level_rise :
  assert property (@(posedge clk) disable iff (!checking) !unlimited |=> {1'b0, level_reg} <= $past(
      raised
  ));

  a_level_fall :
  assert property (@(posedge clk) disable iff (!checking)
      !unlimited && {1'b0, level_reg} <= {1'b0, full} && !charge |=> level_reg >= $past(
      level_reg
  ));

  a_level_spend :
  assert property (@(posedge clk) disable iff (!checking)
      !unlimited && charge && raised <= {1'b0, full} |=>
      {1'b0, level_reg} == $past(
      raised
  ) - (($past(
      charge_more
  )) ? 25'h02_0000 : 25'h01_0000));

endmodule

bind bll_egress_bucket bll_egress_bucket_sva u_bll_egress_bucket_sva (
    .clk(clk),
    .rst_n(rst_n),
    .bw_config(bw_config),
    .charge(charge),
    .ready(ready),
    .level_reg(level_reg),
    .charge_more(charge_more),
    .ready_two(ready_two),
    .token_reg(token_reg),
    .two_reg(two_reg)
);
