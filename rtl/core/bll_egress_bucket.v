`include "bll_defs.vh"

// Token bucket of one PARTID in one direction. The level is 8.16 lines and
// moves once a cycle by the charge, the rate and the clip at the burst. The
// token bit is registered with the level, so the arbiter sees a flop and the
// add and compare run beside the arbitration rather than behind it. A second
// charge in one cycle is taken only with two tokens.
module bll_egress_bucket (
    input wire clk,
    input wire rst_n,

    // active FILL_BW or WB_BW word
    input wire [31:0] bw_config,

    input  wire charge,
    input  wire charge_more,
    output wire ready,
    output wire ready_two
);

  localparam integer LEVEL_W = 24;
  localparam [LEVEL_W:0] ONE_TOKEN = 25'h01_0000;
  localparam [LEVEL_W:0] TWO_TOKENS = 25'h02_0000;
  localparam [LEVEL_W-1:0] RESET_LEVEL = {`BLL_RST_BURST, 16'h0000};

  wire unlimited = bw_config[31];
  wire [7:0] burst = bw_config[23:16];
  wire [15:0] rate = bw_config[15:0];

  reg [LEVEL_W-1:0] level_reg;
  reg token_reg;
  reg two_reg;

  // Both outcomes of the charge are ready before the grant arrives
  wire [LEVEL_W:0] full = {1'b0, burst, 16'h0000};
  wire [LEVEL_W:0] gained = {1'b0, level_reg} + {9'd0, rate};
  wire [LEVEL_W:0] spent = gained - ONE_TOKEN;
  wire [LEVEL_W:0] spent_two = gained - TWO_TOKENS;
  wire [LEVEL_W:0] kept_level = (gained > full) ? full : gained;
  wire [LEVEL_W:0] spent_level = (spent > full) ? full : spent;
  wire [LEVEL_W:0] spent_two_level = (spent_two > full) ? full : spent_two;

  // The token bits of both outcomes are ready too, so the charge only steers
  // muxes. A charge only follows a token, so spent never wraps.
  wire [LEVEL_W:0] idle_level = unlimited ? full : kept_level;
  wire idle_token = (idle_level[LEVEL_W:16] != 9'd0);
  wire spent_token = (spent_level[LEVEL_W:16] != 9'd0);
  wire spent_two_token = (spent_two_level[LEVEL_W:16] != 9'd0);
  wire idle_two = (idle_level[LEVEL_W:17] != 8'd0);
  wire spent_two_bit = (spent_level[LEVEL_W:17] != 8'd0);
  wire spent_two_two = (spent_two_level[LEVEL_W:17] != 8'd0);
  wire charge_one = charge && !charge_more && !unlimited;
  wire charge_two = charge && charge_more && !unlimited;
  wire [LEVEL_W:0] next_level = charge_two ? spent_two_level : (charge_one ? spent_level : idle_level);

  always @(posedge clk) begin
    if (!rst_n) begin
      level_reg <= RESET_LEVEL;
      token_reg <= 1'b1;
      two_reg <= (`BLL_RST_BURST >= 2);
    end else begin
      level_reg <= next_level[LEVEL_W-1:0];
      token_reg <= charge_two ? spent_two_token : (charge_one ? spent_token : idle_token);
      two_reg <= charge_two ? spent_two_two : (charge_one ? spent_two_bit : idle_two);
    end
  end

  assign ready = unlimited || token_reg;
  assign ready_two = unlimited || two_reg;

  // Bits 30:24 of the word are reserved, and the level stays below 256
  wire unused_bits = &{1'b0, bw_config[30:24], next_level[LEVEL_W]};

endmodule
