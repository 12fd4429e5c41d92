// Restoring divider, 64-bit dividend by 32-bit divisor, one quotient bit a
// cycle. A zero divisor or a quotient that does not fit in 32 bits returns
// 0xFFFFFFFF in the cycle after start, any other division 33 cycles after it.
// A short division is for results that are clipped at 0xFFFFFF. It returns
// 0xFFFFFFFF at once when the quotient does not fit in 24 bits, and otherwise
// skips the eight upper quotient bits, which are 0, and answers 25 cycles
// after start.
module bll_pctl_div (
    input wire clk,
    input wire rst_n,

    input  wire        start,
    input  wire        short,
    input  wire [63:0] dividend,
    input  wire [31:0] divisor,
    output wire        busy,
    output wire        done,
    output wire [31:0] quotient
);

  reg running_reg;
  reg done_reg;
  reg [4:0] count_reg;
  reg [31:0] rest_reg;
  reg [31:0] low_reg;
  reg [31:0] divisor_reg;
  reg [31:0] quotient_reg;

  wire saturate = (divisor == 32'd0) ||
      (short ? (dividend[63:24] >= {8'd0, divisor}) : (dividend[63:32] >= divisor));

  // Trial subtraction on the remainder shifted by one bit
  wire [32:0] shifted = {rest_reg, low_reg[31]};
  wire [32:0] trial = shifted - {1'b0, divisor_reg};
  wire fits = !trial[32];

  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg <= 1'b0;
      done_reg <= 1'b0;
      count_reg <= 5'd0;
    end else begin
      done_reg <= 1'b0;
      if (start) begin
        running_reg <= !saturate;
        done_reg <= saturate;
        count_reg <= short ? 5'd8 : 5'd0;
      end else if (running_reg) begin
        count_reg <= count_reg + 5'd1;
        if (count_reg == 5'd31) begin
          running_reg <= 1'b0;
          done_reg <= 1'b1;
        end
      end
    end
  end

  // Datapath, where a short division starts 24 bits down the dividend
  always @(posedge clk) begin
    if (start) begin
      rest_reg <= short ? dividend[55:24] : dividend[63:32];
      low_reg <= short ? {dividend[23:0], 8'd0} : dividend[31:0];
      divisor_reg <= divisor;
      quotient_reg <= saturate ? 32'hFFFF_FFFF : 32'd0;
    end else if (running_reg) begin
      rest_reg <= fits ? trial[31:0] : shifted[31:0];
      low_reg <= {low_reg[30:0], 1'b0};
      quotient_reg <= {quotient_reg[30:0], fits};
    end
  end

  assign busy = running_reg;
  assign done = done_reg;
  assign quotient = quotient_reg;

endmodule
