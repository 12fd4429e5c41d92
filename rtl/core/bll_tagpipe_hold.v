// Two-entry holder for ingress requests in front of T0. Either entry can
// leave, the older one keeps its place, and the ready is registered: it is
// high while at most one entry will be held after the current cycle.
module bll_tagpipe_hold #(
    parameter integer WIDTH = 8
) (
    input wire clk,
    input wire rst_n,

    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,

    output wire             old_valid,
    output wire [WIDTH-1:0] old_data,
    input  wire             old_take,
    output wire             young_valid,
    output wire [WIDTH-1:0] young_data,
    input  wire             young_take
);

  reg old_valid_reg;
  reg young_valid_reg;
  reg ready_reg;
  reg [WIDTH-1:0] old_data_reg;
  reg [WIDTH-1:0] young_data_reg;

  // Entries that stay, with the younger moving up when the older leaves
  reg keep_old_valid;
  reg keep_young_valid;
  reg [WIDTH-1:0] keep_old_data;
  wire push = s_valid && ready_reg;

  always @(*) begin
    keep_old_valid = old_valid_reg;
    keep_old_data = old_data_reg;
    keep_young_valid = young_valid_reg;
    if (old_take) begin
      keep_old_valid = young_valid_reg;
      keep_old_data = young_data_reg;
      keep_young_valid = 1'b0;
    end else if (young_take) begin
      keep_young_valid = 1'b0;
    end
  end

  wire old_valid_next = keep_old_valid || push;
  wire young_valid_next = keep_young_valid || (push && keep_old_valid);

  always @(posedge clk) begin
    if (!rst_n) begin
      old_valid_reg <= 1'b0;
      young_valid_reg <= 1'b0;
      ready_reg <= 1'b1;
    end else begin
      old_valid_reg <= old_valid_next;
      young_valid_reg <= young_valid_next;
      ready_reg <= !young_valid_next;
    end
  end

  always @(posedge clk) begin
    old_data_reg <= keep_old_valid ? keep_old_data : s_data;
    if (push && keep_old_valid) begin
      young_data_reg <= s_data;
    end
  end

  assign s_ready = ready_reg;
  assign old_valid = old_valid_reg;
  assign old_data = old_data_reg;
  assign young_valid = young_valid_reg;
  assign young_data = young_data_reg;

endmodule
