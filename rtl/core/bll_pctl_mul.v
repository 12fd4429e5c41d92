// 32 by 16 unsigned multiplier in two stages. The product of the operands
// given in cycle t is on product in cycle t + 2.
module bll_pctl_mul (
    input wire clk,

    input  wire [31:0] a,
    input  wire [15:0] b,
    output wire [47:0] product
);

  reg [31:0] low_reg;
  reg [31:0] high_reg;
  reg [47:0] product_reg;

  // Half products
  always @(posedge clk) begin
    low_reg  <= a[15:0] * b;
    high_reg <= a[31:16] * b;
  end

  // Recombine with one 32-bit add
  always @(posedge clk) begin
    product_reg <= {high_reg + {16'd0, low_reg[31:16]}, low_reg[15:0]};
  end

  assign product = product_reg;

endmodule
