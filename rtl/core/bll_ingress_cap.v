// Per-PARTID count of held entries against each PARTID's cap
module bll_ingress_cap #(
    parameter integer PARTID_W    = 5,
    parameter integer NUM_PARTIDS = 1 << PARTID_W,
    parameter integer COUNT_W     = 8
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire [NUM_PARTIDS*COUNT_W-1:0] cap,
    input  wire                           take,
    input  wire [           PARTID_W-1:0] take_partid,
    input  wire                           release_valid,
    input  wire [           PARTID_W-1:0] release_partid,
    output wire [        NUM_PARTIDS-1:0] at_cap
);

  reg [COUNT_W-1:0] count_reg[0:NUM_PARTIDS-1];
  reg [COUNT_W-1:0] count_next[0:NUM_PARTIDS-1];
  reg [NUM_PARTIDS-1:0] at_cap_reg;
  reg [NUM_PARTIDS-1:0] at_cap_next;
  integer part;
  integer slot;

  always @(*) begin
    for (part = 0; part < NUM_PARTIDS; part = part + 1) begin
      count_next[part] = count_reg[part];
      if (take && (take_partid == part[PARTID_W-1:0])) begin
        count_next[part] = count_next[part] + 1'b1;
      end
      if (release_valid && (release_partid == part[PARTID_W-1:0])) begin
        count_next[part] = count_next[part] - 1'b1;
      end
      at_cap_next[part] = (count_next[part] >= cap[part*COUNT_W+:COUNT_W]);
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < NUM_PARTIDS; slot = slot + 1) begin
      if (!rst_n) begin
        count_reg[slot] <= {COUNT_W{1'b0}};
      end else begin
        count_reg[slot] <= count_next[slot];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      at_cap_reg <= {NUM_PARTIDS{1'b0}};
    end else begin
      at_cap_reg <= at_cap_next;
    end
  end

  assign at_cap = at_cap_reg;

endmodule
