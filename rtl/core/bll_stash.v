`include "bll_defs.vh"

// Stash occupancy of one slice. Each PARTID has a count of the marked lines it
// owns here, moved by T4 and read as counter slot 15. From the counts and the
// active stash quotas we register five room flags per PARTID, so that T4 can
// make an exact quota check after allowing for its own last two decisions.
module bll_stash #(
    parameter integer PARTID_W    = 5,
    parameter integer NUM_PARTIDS = 1 << PARTID_W
) (
    input wire clk,
    input wire rst_n,

    // count changes decided at T4
    input wire                stash_inc_valid,
    input wire [PARTID_W-1:0] stash_inc_partid,
    input wire                stash_dec_valid,
    input wire [PARTID_W-1:0] stash_dec_partid,

    // active configuration
    input wire [NUM_PARTIDS*16-1:0] act_stash_quota,

    // to the tagpipe and the configuration stop
    output wire [ NUM_PARTIDS*5-1:0] stash_room,
    output wire [NUM_PARTIDS*16-1:0] stash_occ
);

  genvar part;
  generate
    for (part = 0; part < NUM_PARTIDS; part = part + 1) begin : g_part
      localparam [PARTID_W-1:0] PartId = part;

      reg [15:0] count_reg;
      reg [4:0] room_reg;
      wire up = stash_inc_valid && (stash_inc_partid == PartId);
      wire down = stash_dec_valid && (stash_dec_partid == PartId);

      // room left, as a signed 17-bit value
      wire [16:0] quota_wide = {1'b0, act_stash_quota[part*16+:16]};
      wire [16:0] count_wide = {1'b0, count_reg};
      wire signed [16:0] room_left = quota_wide - count_wide;

      always @(posedge clk) begin
        if (!rst_n) begin
          count_reg <= 16'd0;
          room_reg  <= 5'd0;
        end else begin
          if (up && !down) begin
            count_reg <= count_reg + 16'd1;
          end else if (down && !up) begin
            count_reg <= count_reg - 16'd1;
          end

          // room[k]: count + k - 2 < quota
          room_reg[0] <= room_left > -17'sd2;
          room_reg[1] <= room_left > -17'sd1;
          room_reg[2] <= room_left > 17'sd0;
          room_reg[3] <= room_left > 17'sd1;
          room_reg[4] <= room_left > 17'sd2;
        end
      end

      assign stash_room[part*5+:5]  = room_reg;
      assign stash_occ[part*16+:16] = count_reg;
    end
  endgenerate

endmodule
