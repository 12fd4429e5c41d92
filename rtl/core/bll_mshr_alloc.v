`include "bll_defs.vh"

// MSHR counts per PARTID against the reservation and cap rule. We keep the
// total of unused reservations incrementally, since at most one MSHR is taken
// and one freed per cycle. After an apply the total is rebuilt one PARTID a
// cycle, and until it is whole we keep deciding with the previous reservations
// and their own running total, and with the smaller of the two caps.
module bll_mshr_alloc #(
    parameter integer PARTID_W    = 5,
    parameter integer NUM_PARTIDS = 1 << PARTID_W
) (
    input wire clk,
    input wire rst_n,

    input wire [NUM_PARTIDS*7-1:0] cfg_mshr_reserve,
    input wire [NUM_PARTIDS*7-1:0] cfg_mshr_cap,
    input wire                     cfg_apply,

    input wire                alloc_valid,
    input wire [PARTID_W-1:0] alloc_partid,
    input wire                free_valid,
    input wire [PARTID_W-1:0] free_partid,

    output wire [  NUM_PARTIDS-1:0] alloc_ok,
    output wire [NUM_PARTIDS*3-1:0] alloc_avail
);

  localparam integer CountW = 7;
  localparam integer UnusedW = 12;
  localparam [CountW-1:0] NumMshr = `BLL_NUM_MSHR;
  localparam integer LastPartidValue = NUM_PARTIDS - 1;
  localparam [PARTID_W-1:0] LastPartid = LastPartidValue[PARTID_W-1:0];

  reg [NUM_PARTIDS*CountW-1:0] used_reg;
  reg [NUM_PARTIDS*CountW-1:0] used_next;
  reg [CountW-1:0] total_reg;
  reg [CountW-1:0] total_next;
  reg [UnusedW-1:0] unused_reg;
  reg [UnusedW-1:0] unused_next;
  reg scan_reg;
  reg scan_next;
  reg [PARTID_W-1:0] scan_index_reg;
  reg [PARTID_W-1:0] scan_index_next;
  reg [UnusedW-1:0] scan_sum_reg;
  reg [UnusedW-1:0] scan_sum_next;
  reg [NUM_PARTIDS-1:0] alloc_ok_reg;
  reg [NUM_PARTIDS-1:0] alloc_ok_next;
  reg [NUM_PARTIDS*CountW-1:0] prior_reserve_reg;
  reg [NUM_PARTIDS*CountW-1:0] prior_cap_reg;
  reg [UnusedW-1:0] prior_unused_reg;
  reg [UnusedW-1:0] prior_unused_next;

  wire [CountW-1:0] alloc_used = used_reg[alloc_partid*CountW+:CountW];
  wire [CountW-1:0] alloc_reserve = cfg_mshr_reserve[alloc_partid*CountW+:CountW];
  wire [CountW-1:0] free_used = used_reg[free_partid*CountW+:CountW];
  wire [CountW-1:0] free_reserve = cfg_mshr_reserve[free_partid*CountW+:CountW];
  wire same_partid = alloc_valid && free_valid && (alloc_partid == free_partid);
  wire [CountW-1:0] alloc_prior_reserve = prior_reserve_reg[alloc_partid*CountW+:CountW];
  wire [CountW-1:0] free_prior_reserve = prior_reserve_reg[free_partid*CountW+:CountW];

  // Taking an MSHR inside the reservation uses up one reserved entry, and
  // freeing one at or below it gives one back.
  wire alloc_takes_reserved = alloc_valid && !same_partid && (alloc_used < alloc_reserve);
  wire free_returns_reserved = free_valid && !same_partid && (free_used <= free_reserve);

  // During a rebuild only PARTIDs already summed may move the partial sum
  wire alloc_counts = alloc_takes_reserved && (!scan_reg || (alloc_partid < scan_index_reg));
  wire free_counts = free_returns_reserved && (!scan_reg || (free_partid < scan_index_reg));

  wire [CountW-1:0] scan_used = used_next[scan_index_reg*CountW+:CountW];
  wire [CountW-1:0] scan_reserve = cfg_mshr_reserve[scan_index_reg*CountW+:CountW];
  wire [CountW-1:0] scan_unused = (scan_reserve > scan_used) ? scan_reserve - scan_used : {CountW{1'b0}};

  wire [CountW:0] free_next = {1'b0, NumMshr} - {1'b0, total_next};
  wire pool_open = {{(UnusedW - CountW - 1) {1'b0}}, free_next} > unused_next;
  wire prior_pool_open = {{(UnusedW - CountW - 1) {1'b0}}, free_next} > prior_unused_next;

  // The active values change with the apply pulse, so the copy taken in the
  // cycle before it is the previous configuration.
  wire prior_track = !scan_reg && !cfg_apply;
  wire prior_alloc_counts = alloc_valid && !same_partid && (alloc_used < alloc_prior_reserve);
  wire prior_free_counts = free_valid && !same_partid && (free_used <= free_prior_reserve);

  always @(*) begin
    prior_unused_next = prior_unused_reg;
    if (prior_track) begin
      prior_unused_next = unused_next;
    end else begin
      if (prior_alloc_counts) begin
        prior_unused_next = prior_unused_next - 1'b1;
      end
      if (prior_free_counts) begin
        prior_unused_next = prior_unused_next + 1'b1;
      end
    end
  end


  // Counts
  always @(*) begin
    used_next  = used_reg;
    total_next = total_reg;
    if (alloc_valid) begin
      used_next[alloc_partid*CountW+:CountW] = alloc_used + 1'b1;
      total_next = total_next + 1'b1;
    end
    if (free_valid) begin
      used_next[free_partid*CountW+:CountW] = used_next[free_partid*CountW+:CountW] - 1'b1;
      total_next = total_next - 1'b1;
    end
  end

  // Unused reservations and the rebuild after an apply
  always @(*) begin
    unused_next = unused_reg;
    scan_next = scan_reg;
    scan_index_next = scan_index_reg;
    scan_sum_next = scan_sum_reg;
    if (alloc_counts) begin
      unused_next = unused_next - 1'b1;
    end
    if (free_counts) begin
      unused_next = unused_next + 1'b1;
    end

    if (cfg_apply) begin
      scan_next = 1'b1;
      scan_index_next = {PARTID_W{1'b0}};
      scan_sum_next = {UnusedW{1'b0}};
    end else if (scan_reg) begin
      scan_sum_next = scan_sum_reg + {{(UnusedW - CountW) {1'b0}}, scan_unused};
      if (alloc_counts) begin
        scan_sum_next = scan_sum_next - 1'b1;
      end
      if (free_counts) begin
        scan_sum_next = scan_sum_next + 1'b1;
      end
      scan_index_next = scan_index_reg + 1'b1;
      if (scan_index_reg == LastPartid) begin
        scan_next   = 1'b0;
        unused_next = scan_sum_next;
      end
    end
  end

  // Flags for the next cycle
  always @(*) begin : b_flags
    integer partid;

    for (partid = 0; partid < NUM_PARTIDS; partid = partid + 1) begin
      // A lowered cap holds from the apply on, so the rebuild takes both caps
      if (scan_next) begin
        alloc_ok_next[partid] = (total_next < NumMshr)
            && (used_next[partid*CountW+:CountW] < prior_cap_reg[partid*CountW+:CountW])
            && (used_next[partid*CountW+:CountW] < cfg_mshr_cap[partid*CountW+:CountW])
            && ((used_next[partid*CountW+:CountW] < prior_reserve_reg[partid*CountW+:CountW])
                || prior_pool_open);
      end else begin
        alloc_ok_next[partid] = (total_next < NumMshr)
            && (used_next[partid*CountW+:CountW] < cfg_mshr_cap[partid*CountW+:CountW])
            && ((used_next[partid*CountW+:CountW] < cfg_mshr_reserve[partid*CountW+:CountW])
                || pool_open);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      used_reg <= {(NUM_PARTIDS * CountW) {1'b0}};
      total_reg <= {CountW{1'b0}};
      unused_reg <= {UnusedW{1'b0}};
      scan_reg <= 1'b0;
      scan_index_reg <= {PARTID_W{1'b0}};
      scan_sum_reg <= {UnusedW{1'b0}};
      alloc_ok_reg <= {NUM_PARTIDS{1'b0}};
      prior_unused_reg <= {UnusedW{1'b0}};
    end else begin
      used_reg <= used_next;
      total_reg <= total_next;
      unused_reg <= unused_next;
      scan_reg <= scan_next;
      scan_index_reg <= scan_index_next;
      scan_sum_reg <= scan_sum_next;
      alloc_ok_reg <= alloc_ok_next;
      prior_unused_reg <= prior_unused_next;
    end
  end

  always @(posedge clk) begin
    if (prior_track) begin
      prior_reserve_reg <= cfg_mshr_reserve;
      prior_cap_reg <= cfg_mshr_cap;
    end
  end

  // MSHRs each PARTID may still take, saturating at 7: the least of its cap
  // room, its unused reservation plus the pool beyond all unused
  // reservations, and the free MSHRs. It is taken from registered counts, so
  // it trails alloc_ok by a cycle.
  localparam [2:0] AvailMax = 3'd7;
  reg [NUM_PARTIDS*3-1:0] alloc_avail_reg;
  reg [NUM_PARTIDS*3-1:0] alloc_avail_next;

  function [2:0] saturate;
    input [CountW-1:0] value;
    begin
      saturate = (value > {{(CountW - 3) {1'b0}}, AvailMax}) ? AvailMax : value[2:0];
    end
  endfunction

  function [CountW-1:0] room;
    input [CountW-1:0] limit;
    input [CountW-1:0] used;
    begin
      room = (limit > used) ? limit - used : {CountW{1'b0}};
    end
  endfunction

  wire [CountW-1:0] free_now = NumMshr - total_reg;
  wire [UnusedW-1:0] unused_now = scan_reg ? prior_unused_reg : unused_reg;
  wire [2:0] free_sat = saturate(free_now);
  wire [2:0] pool_sat = ({{(UnusedW - CountW) {1'b0}}, free_now} > unused_now) ? saturate(
      free_now - unused_now[CountW-1:0]
  ) : 3'd0;

  always @(*) begin : b_avail
    integer partid;
    reg [CountW-1:0] used;
    reg [2:0] cap_room;
    reg [2:0] own_room;
    reg [3:0] reserve_room;
    reg [2:0] avail;

    for (partid = 0; partid < NUM_PARTIDS; partid = partid + 1) begin
      used = used_reg[partid*CountW+:CountW];
      if (scan_reg) begin
        cap_room = saturate(room(prior_cap_reg[partid*CountW+:CountW], used));
        own_room = saturate(room(prior_reserve_reg[partid*CountW+:CountW], used));
      end else begin
        cap_room = saturate(room(cfg_mshr_cap[partid*CountW+:CountW], used));
        own_room = saturate(room(cfg_mshr_reserve[partid*CountW+:CountW], used));
      end
      reserve_room = {1'b0, own_room} + {1'b0, pool_sat};
      avail = (reserve_room > {1'b0, AvailMax}) ? AvailMax : reserve_room[2:0];
      if (cap_room < avail) begin
        avail = cap_room;
      end
      if (free_sat < avail) begin
        avail = free_sat;
      end
      alloc_avail_next[partid*3+:3] = avail;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_avail_reg <= {(NUM_PARTIDS * 3) {1'b0}};
    end else begin
      alloc_avail_reg <= alloc_avail_next;
    end
  end

  assign alloc_ok = alloc_ok_reg;
  assign alloc_avail = alloc_avail_reg;

endmodule
