`include "bll_defs.vh"

// Per-way work of T2 and T3. In T2 every entry of the row read from the tag
// bank is corrected, and an entry with a double error reads as invalid. In T3
// the corrected row is compared with the request's tag and the owners are
// looked up in the quota flags, and the results are registered for T4.
module bll_tagpipe_compare #(
    parameter integer SET_W       = 11,
    parameter integer PARTID_W    = 5,
    parameter integer NUM_PARTIDS = 1 << PARTID_W
) (
    input wire clk,

    // T2 row from the tag bank
    input wire [`BLL_WAYS*`BLL_TAG_CODE_W-1:0] t2_tag_row,

    // T3 request
    input wire [`BLL_LINE_W-SET_W-1:0] t3_tag,
    input wire [         PARTID_W-1:0] t3_partid,

    // quota status per PARTID
    input wire [NUM_PARTIDS-1:0] q_over_ceiling,
    input wire [NUM_PARTIDS-1:0] q_over_guarantee,
    input wire [NUM_PARTIDS-1:0] q_evict_blocked,

    // T3 row and hits
    output wire [`BLL_WAYS*`BLL_TAG_ENTRY_W-1:0] t3_entries,
    output reg  [                 `BLL_WAYS-1:0] t3_hit_mask,

    // T4 row and flags
    output wire [`BLL_WAYS*`BLL_TAG_ENTRY_W-1:0] t4_entries,
    output wire                                  t4_hit,
    output wire [                `BLL_WAY_W-1:0] t4_hit_way,
    output wire [                 `BLL_WAYS-1:0] t4_own_mask,
    output wire [                 `BLL_WAYS-1:0] t4_over_ceiling_mask,
    output wire [                 `BLL_WAYS-1:0] t4_over_guarantee_mask,
    output wire [                 `BLL_WAYS-1:0] t4_evict_blocked_mask,
    output wire                                  t4_row_err,
    output wire                                  t4_err_fatal,
    output wire [                `BLL_WAY_W-1:0] t4_err_way,
    output wire [            `BLL_TAG_ECC_W-1:0] t4_err_syndrome
);

  localparam integer TAG_W = `BLL_LINE_W - SET_W;
  localparam integer WAYS = `BLL_WAYS;
  localparam integer WAY_W = `BLL_WAY_W;
  localparam integer ENTRY_W = `BLL_TAG_ENTRY_W;
  localparam integer ECC_W = `BLL_TAG_ECC_W;
  localparam integer CODE_W = `BLL_TAG_CODE_W;
  localparam integer ENTRY_ROW_W = WAYS * ENTRY_W;
  localparam integer VALID_BIT = 30;

  // T2 correction
  wire [ENTRY_ROW_W-1:0] t2_entries;
  wire [WAYS-1:0] t2_fatal;
  wire [WAYS-1:0] t2_corr;
  wire [WAYS*ECC_W-1:0] t2_syndromes;

  genvar way;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_decode
      wire [ENTRY_W-1:0] corrected;

      bll_secded_dec #(
          .DATA_W(ENTRY_W)
      ) u_dec (
          .data(t2_tag_row[way*CODE_W+:ENTRY_W]),
          .check(t2_tag_row[way*CODE_W+ENTRY_W+:ECC_W]),
          .corrected_data(corrected),
          .syndrome(t2_syndromes[way*ECC_W+:ECC_W]),
          .single_error(t2_corr[way]),
          .double_error(t2_fatal[way])
      );

      assign t2_entries[way*ENTRY_W+:ENTRY_W] = t2_fatal[way] ? {ENTRY_W{1'b0}} : corrected;
    end
  endgenerate

  // T3 registers
  reg [ENTRY_ROW_W-1:0] t3_entries_reg;
  reg [WAYS-1:0] t3_fatal_reg;
  reg [WAYS-1:0] t3_corr_reg;
  reg [WAYS*ECC_W-1:0] t3_syndrome_reg;

  always @(posedge clk) begin
    t3_entries_reg <= t2_entries;
    t3_fatal_reg <= t2_fatal;
    t3_corr_reg <= t2_corr;
    t3_syndrome_reg <= t2_syndromes;
  end

  assign t3_entries = t3_entries_reg;

  // T3 compare and quota flags per way
  reg [WAY_W-1:0] t3_hit_way;
  reg [WAYS-1:0] t3_own_mask;
  reg [WAYS-1:0] t3_over_ceiling_mask;
  reg [WAYS-1:0] t3_over_guarantee_mask;
  reg [WAYS-1:0] t3_evict_blocked_mask;
  reg [WAY_W-1:0] t3_err_way;
  reg [ENTRY_W-1:0] entry;
  reg [PARTID_W-1:0] owner;
  integer index;

  always @(*) begin
    t3_hit_way = {WAY_W{1'b0}};
    t3_err_way = {WAY_W{1'b0}};
    for (index = WAYS - 1; index >= 0; index = index - 1) begin
      entry = t3_entries_reg[index*ENTRY_W+:ENTRY_W];
      owner = entry[TAG_W+:PARTID_W];
      t3_hit_mask[index] = entry[VALID_BIT] && (entry[TAG_W-1:0] == t3_tag);
      t3_own_mask[index] = entry[VALID_BIT] && (owner == t3_partid);
      t3_over_ceiling_mask[index] = entry[VALID_BIT] && q_over_ceiling[owner] &&
          !q_evict_blocked[owner];
      t3_over_guarantee_mask[index] = entry[VALID_BIT] && q_over_guarantee[owner] &&
          !q_evict_blocked[owner];
      t3_evict_blocked_mask[index] = q_evict_blocked[owner];
      if (t3_hit_mask[index]) begin
        t3_hit_way = index[WAY_W-1:0];
      end
      if (t3_corr_reg[index] && !(|t3_fatal_reg)) begin
        t3_err_way = index[WAY_W-1:0];
      end
    end
    for (index = WAYS - 1; index >= 0; index = index - 1) begin
      if (t3_fatal_reg[index]) begin
        t3_err_way = index[WAY_W-1:0];
      end
    end
  end

  // T4 registers
  reg [ENTRY_ROW_W-1:0] t4_entries_reg;
  reg t4_hit_reg;
  reg [WAY_W-1:0] t4_hit_way_reg;
  reg [WAYS-1:0] t4_own_mask_reg;
  reg [WAYS-1:0] t4_over_ceiling_mask_reg;
  reg [WAYS-1:0] t4_over_guarantee_mask_reg;
  reg [WAYS-1:0] t4_evict_blocked_mask_reg;
  reg t4_row_err_reg;
  reg t4_err_fatal_reg;
  reg [WAY_W-1:0] t4_err_way_reg;
  reg [ECC_W-1:0] t4_err_syndrome_reg;

  always @(posedge clk) begin
    t4_entries_reg <= t3_entries_reg;
    t4_hit_reg <= |t3_hit_mask;
    t4_hit_way_reg <= t3_hit_way;
    t4_own_mask_reg <= t3_own_mask;
    t4_over_ceiling_mask_reg <= t3_over_ceiling_mask;
    t4_over_guarantee_mask_reg <= t3_over_guarantee_mask;
    t4_evict_blocked_mask_reg <= t3_evict_blocked_mask;
    t4_row_err_reg <= |{t3_fatal_reg, t3_corr_reg};
    t4_err_fatal_reg <= |t3_fatal_reg;
    t4_err_way_reg <= t3_err_way;
    t4_err_syndrome_reg <= t3_syndrome_reg[t3_err_way*ECC_W+:ECC_W];
  end

  assign t4_entries = t4_entries_reg;
  assign t4_hit = t4_hit_reg;
  assign t4_hit_way = t4_hit_way_reg;
  assign t4_own_mask = t4_own_mask_reg;
  assign t4_over_ceiling_mask = t4_over_ceiling_mask_reg;
  assign t4_over_guarantee_mask = t4_over_guarantee_mask_reg;
  assign t4_evict_blocked_mask = t4_evict_blocked_mask_reg;
  assign t4_row_err = t4_row_err_reg;
  assign t4_err_fatal = t4_err_fatal_reg;
  assign t4_err_way = t4_err_way_reg;
  assign t4_err_syndrome = t4_err_syndrome_reg;

endmodule
