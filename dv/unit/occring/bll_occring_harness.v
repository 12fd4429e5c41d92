`include "bll_defs.vh"

// Ring stops of all slices, wired as in bll_top
module bll_occring_harness #(
    parameter integer NUM_SLICES  = 8,
    parameter integer PARTID_W    = 5,
    parameter integer NUM_PARTIDS = 1 << PARTID_W
) (
    input wire clk,
    input wire rst_n,

    input wire [         NUM_SLICES-1:0] occ_inc_valid,
    input wire [NUM_SLICES*PARTID_W-1:0] occ_inc_partid,
    input wire [         NUM_SLICES-1:0] occ_dec_valid,
    input wire [NUM_SLICES*PARTID_W-1:0] occ_dec_partid,

    input wire                      cfg_apply,
    input wire [NUM_PARTIDS*19-1:0] act_guarantee,
    input wire [NUM_PARTIDS*19-1:0] act_ceiling,

    output wire [               NUM_SLICES-1:0] ring_valid,
    output wire [             NUM_SLICES*3-1:0] ring_origin,
    output wire [      NUM_SLICES*PARTID_W-1:0] ring_partid,
    output wire [            NUM_SLICES*16-1:0] ring_count,
    output wire [            NUM_SLICES*16-1:0] ring_base,
    output wire [   NUM_SLICES*NUM_PARTIDS-1:0] q_at_ceiling,
    output wire [   NUM_SLICES*NUM_PARTIDS-1:0] q_over_ceiling,
    output wire [   NUM_SLICES*NUM_PARTIDS-1:0] q_over_guarantee,
    output wire [   NUM_SLICES*NUM_PARTIDS-1:0] q_alloc_blocked,
    output wire [   NUM_SLICES*NUM_PARTIDS-1:0] q_evict_blocked,
    output wire [NUM_SLICES*NUM_PARTIDS*16-1:0] occupancy,
    output wire [NUM_SLICES*NUM_PARTIDS*19-1:0] view
);

  genvar slice;
  generate
    for (slice = 0; slice < NUM_SLICES; slice = slice + 1) begin : g_stop
      localparam [2:0] SliceId = slice;
      localparam integer Previous = (slice + NUM_SLICES - 1) % NUM_SLICES;

      bll_occring #(
          .NUM_SLICES(NUM_SLICES),
          .PARTID_W  (PARTID_W)
      ) u_occring (
          .clk(clk),
          .rst_n(rst_n),
          .slice_id(SliceId),
          .occ_inc_valid(occ_inc_valid[slice]),
          .occ_inc_partid(occ_inc_partid[slice*PARTID_W+:PARTID_W]),
          .occ_dec_valid(occ_dec_valid[slice]),
          .occ_dec_partid(occ_dec_partid[slice*PARTID_W+:PARTID_W]),
          .cfg_apply(cfg_apply),
          .act_guarantee(act_guarantee),
          .act_ceiling(act_ceiling),
          .ring_in_valid(ring_valid[Previous]),
          .ring_in_origin(ring_origin[Previous*3+:3]),
          .ring_in_partid(ring_partid[Previous*PARTID_W+:PARTID_W]),
          .ring_in_count(ring_count[Previous*16+:16]),
          .ring_in_base(ring_base[Previous*16+:16]),
          .ring_out_valid(ring_valid[slice]),
          .ring_out_origin(ring_origin[slice*3+:3]),
          .ring_out_partid(ring_partid[slice*PARTID_W+:PARTID_W]),
          .ring_out_count(ring_count[slice*16+:16]),
          .ring_out_base(ring_base[slice*16+:16]),
          .q_at_ceiling(q_at_ceiling[slice*NUM_PARTIDS+:NUM_PARTIDS]),
          .q_over_ceiling(q_over_ceiling[slice*NUM_PARTIDS+:NUM_PARTIDS]),
          .q_over_guarantee(q_over_guarantee[slice*NUM_PARTIDS+:NUM_PARTIDS]),
          .q_alloc_blocked(q_alloc_blocked[slice*NUM_PARTIDS+:NUM_PARTIDS]),
          .q_evict_blocked(q_evict_blocked[slice*NUM_PARTIDS+:NUM_PARTIDS]),
          .occupancy(occupancy[slice*NUM_PARTIDS*16+:NUM_PARTIDS*16]),
          .view(view[slice*NUM_PARTIDS*19+:NUM_PARTIDS*19])
      );
    end
  endgenerate

endmodule
