`include "bll_defs.vh"

// Checkers for the occupancy ring stop
module bll_occring_sva #(
    parameter integer NUM_SLICES  = 8,
    parameter integer PARTID_W    = 5,
    parameter integer NUM_PARTIDS = 1 << PARTID_W
) (
    input wire clk,
    input wire rst_n,
    input wire [2:0] slice_id,
    input wire occ_inc_valid,
    input wire [PARTID_W-1:0] occ_inc_partid,
    input wire occ_dec_valid,
    input wire [PARTID_W-1:0] occ_dec_partid,
    input wire cfg_apply,
    input wire ring_in_valid,
    input wire [2:0] ring_in_origin,
    input wire [PARTID_W-1:0] ring_in_partid,
    input wire [15:0] ring_in_count,
    input wire [15:0] ring_in_base,
    input wire ring_out_valid,
    input wire [2:0] ring_out_origin,
    input wire [PARTID_W-1:0] ring_out_partid,
    input wire [15:0] ring_out_count,
    input wire [15:0] ring_out_base,
    input wire [NUM_PARTIDS-1:0] q_over_ceiling,
    input wire [NUM_PARTIDS-1:0] q_over_guarantee,
    input wire [NUM_PARTIDS*16-1:0] occupancy,
    input wire [PARTID_W-1:0] holder
);

  localparam integer Slack = `BLL_RING_SLACK;
  localparam integer WaivedSlack = 32;

  // Waiver holders of the last three cycles. The history starts afresh at
  // reset, because a holder from before the reset waives nothing after it.
  reg [PARTID_W-1:0] holder_one_reg;
  reg [PARTID_W-1:0] holder_two_reg;
  reg holder_one_valid_reg;
  reg holder_two_valid_reg;
  always @(posedge clk) begin
    holder_one_reg <= holder;
    holder_two_reg <= holder_one_reg;
    if (!rst_n) begin
      holder_one_valid_reg <= 1'b0;
      holder_two_valid_reg <= 1'b0;
    end else begin
      holder_one_valid_reg <= 1'b1;
      holder_two_valid_reg <= holder_one_valid_reg;
    end
  end

  wire own_return = ring_in_valid && (ring_in_origin == slice_id);
  wire passing = ring_in_valid && !own_return;

  // Our own message as sent, its age and the acknowledged counts
  reg [7:0] age_reg;
  reg sent_pending_reg;
  reg [PARTID_W-1:0] sent_partid_reg;
  reg [15:0] sent_count_reg;
  reg [15:0] acked_reg[0:NUM_PARTIDS-1];
  reg [NUM_PARTIDS*16-1:0] occupancy_before_reg;
  integer part;

  always @(posedge clk) begin
    if (!rst_n) begin
      age_reg <= 8'd1;
      sent_pending_reg <= 1'b0;
      sent_partid_reg <= {PARTID_W{1'b0}};
      sent_count_reg <= 16'd0;
      for (part = 0; part < NUM_PARTIDS; part = part + 1) begin
        acked_reg[part] <= 16'd0;
      end
    end else begin
      age_reg <= own_return ? 8'd1 : age_reg + 8'd1;
      sent_pending_reg <= own_return;
      if (sent_pending_reg) begin
        sent_partid_reg <= ring_out_partid;
        sent_count_reg  <= ring_out_count;
      end
      if (own_return) begin
        acked_reg[ring_in_partid] <= ring_in_count;
      end
    end
    occupancy_before_reg <= occupancy;
  end

  // Ring handshake
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) ring_out_valid);
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) ring_in_valid);
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      own_return |-> {24'd0, age_reg} == NUM_SLICES);
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      {24'd0, age_reg} <= NUM_SLICES);
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      own_return && !sent_pending_reg |->
      ring_in_partid == sent_partid_reg && ring_in_count == sent_count_reg);
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      passing |=> ring_out_origin == $past(
      ring_in_origin
  ) && ring_out_partid == $past(
      ring_in_partid
  ) && ring_out_count == $past(
      ring_in_count
  ) && ring_out_base == $past(
      ring_in_base
  ));

  // A message's base is the count last sent for its PARTID, which has come back
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      sent_pending_reg |-> ring_out_base == acked_reg[ring_out_partid]);
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      sent_pending_reg |-> ring_out_origin == slice_id &&
      ring_out_count == occupancy_before_reg[ring_out_partid*16+:16]);

  // The over flags stay low while old thresholds can reach T4
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      cfg_apply |-> q_over_ceiling == '0 && q_over_guarantee == '0 ##1
      q_over_ceiling == '0 && q_over_guarantee == '0 ##1
      q_over_ceiling == '0 && q_over_guarantee == '0);

  // Count range and the upward slack. Invalidations after errors are not held
  // back by the slack, so the downward bound is checked by the testbench only.
  genvar index;
  generate
    for (index = 0; index < NUM_PARTIDS; index = index + 1) begin : g_part
      wire [15:0] count = occupancy[index*16+:16];
      wire in_flight = sent_partid_reg == index;
      wire [15:0] low = (in_flight && sent_count_reg < acked_reg[index]) ? sent_count_reg :
          acked_reg[index];
      wire up = occ_inc_valid && (occ_inc_partid == index) &&
          !(occ_dec_valid && (occ_dec_partid == index));
      wire down = occ_dec_valid && (occ_dec_partid == index) &&
          !(occ_inc_valid && (occ_inc_partid == index));
      assert property (@(posedge clk) disable iff (!rst_n || $time == 0) down |-> count != 16'd0);
      assert property (@(posedge clk) disable iff (!rst_n || $time == 0) up |-> count != 16'hFFFF);
      wire held = (holder == index) || (holder_one_valid_reg && holder_one_reg == index) ||
          (holder_two_valid_reg && holder_two_reg == index);
      assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
          {16'd0, count} <= {16'd0, low} + WaivedSlack);
      assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
          {16'd0, count} > {16'd0, low} + Slack |-> held);
      assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
          q_over_ceiling[index] |-> q_over_guarantee[index]);
    end
  endgenerate

endmodule

bind bll_occring bll_occring_sva #(
    .NUM_SLICES(NUM_SLICES),
    .PARTID_W  (PARTID_W)
) u_occring_sva (
    .clk(clk),
    .rst_n(rst_n),
    .slice_id(slice_id),
    .occ_inc_valid(occ_inc_valid),
    .occ_inc_partid(occ_inc_partid),
    .occ_dec_valid(occ_dec_valid),
    .occ_dec_partid(occ_dec_partid),
    .cfg_apply(cfg_apply),
    .ring_in_valid(ring_in_valid),
    .ring_in_origin(ring_in_origin),
    .ring_in_partid(ring_in_partid),
    .ring_in_count(ring_in_count),
    .ring_in_base(ring_in_base),
    .ring_out_valid(ring_out_valid),
    .ring_out_origin(ring_out_origin),
    .ring_out_partid(ring_out_partid),
    .ring_out_count(ring_out_count),
    .ring_out_base(ring_out_base),
    .q_over_ceiling(q_over_ceiling),
    .q_over_guarantee(q_over_guarantee),
    .occupancy(occupancy),
    .holder(holder_reg)
);
