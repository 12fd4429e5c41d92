// Three-stage search for the PARTID with the largest difference
module bll_occring_pick #(
    parameter integer PARTID_W    = 5,
    parameter integer NUM_PARTIDS = 1 << PARTID_W,
    parameter integer DIFF_W      = 5
) (
    input wire clk,
    input wire rst_n,
    input wire [NUM_PARTIDS*DIFF_W-1:0] diff,
    output wire [PARTID_W-1:0] best_partid
);

  localparam integer Groups = 4;
  localparam integer GroupSize = NUM_PARTIDS / Groups;

  reg [NUM_PARTIDS*DIFF_W-1:0] diff_reg;
  reg [Groups*DIFF_W-1:0] group_value_reg;
  reg [Groups*PARTID_W-1:0] group_partid_reg;
  reg [PARTID_W-1:0] best_reg;

  // Group winners, lowest PARTID on ties
  reg [Groups*DIFF_W-1:0] group_value;
  reg [Groups*PARTID_W-1:0] group_partid;
  integer group;
  integer member;
  integer part;
  always @(*) begin
    group_value  = {Groups * DIFF_W{1'b0}};
    group_partid = {Groups * PARTID_W{1'b0}};
    for (group = 0; group < Groups; group = group + 1) begin
      part = group * GroupSize;
      group_value[group*DIFF_W+:DIFF_W] = diff_reg[part*DIFF_W+:DIFF_W];
      group_partid[group*PARTID_W+:PARTID_W] = part[PARTID_W-1:0];
      for (member = 1; member < GroupSize; member = member + 1) begin
        part = group * GroupSize + member;
        if (diff_reg[part*DIFF_W+:DIFF_W] > group_value[group*DIFF_W+:DIFF_W]) begin
          group_value[group*DIFF_W+:DIFF_W] = diff_reg[part*DIFF_W+:DIFF_W];
          group_partid[group*PARTID_W+:PARTID_W] = part[PARTID_W-1:0];
        end
      end
    end
  end

  // Final winner
  reg [DIFF_W-1:0] best_value;
  reg [PARTID_W-1:0] best_next;
  integer final_group;
  always @(*) begin
    best_value = group_value_reg[DIFF_W-1:0];
    best_next  = group_partid_reg[PARTID_W-1:0];
    for (final_group = 1; final_group < Groups; final_group = final_group + 1) begin
      if (group_value_reg[final_group*DIFF_W+:DIFF_W] > best_value) begin
        best_value = group_value_reg[final_group*DIFF_W+:DIFF_W];
        best_next  = group_partid_reg[final_group*PARTID_W+:PARTID_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      diff_reg <= {NUM_PARTIDS * DIFF_W{1'b0}};
      group_value_reg <= {Groups * DIFF_W{1'b0}};
      group_partid_reg <= {Groups * PARTID_W{1'b0}};
      best_reg <= {PARTID_W{1'b0}};
    end else begin
      diff_reg <= diff;
      group_value_reg <= group_value;
      group_partid_reg <= group_partid;
      best_reg <= best_next;
    end
  end

  assign best_partid = best_reg;

endmodule
