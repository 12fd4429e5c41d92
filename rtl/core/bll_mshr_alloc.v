`include "bll_defs.vh"

// MSHR counts per PARTID against the reservation and cap rule. We keep the
// total of unused reservations incrementally, since at most one MSHR is taken
// and one freed per cycle. After an apply the total is rebuilt one PARTID a
// cycle, and until it is whole we keep deciding with the previous reservations
// and their own running total, and with the smaller of the two caps.
module bll_mshr_alloc #(
    parameter integer PARTID_W    = 5,
    parameter integer NUM_PARTIDS = 1 << PARTID_W,
    parameter integer NUM_MSHR    = `BLL_NUM_MSHR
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
  localparam [CountW-1:0] NumMshr = NUM_MSHR[CountW-1:0];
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

  localparam integer MarginW = UnusedW + 1;
  localparam integer MarginBaseValue = NUM_MSHR + 2;
  localparam [MarginW-1:0] MarginBase = MarginBaseValue[MarginW-1:0];

  // Operation decode per PARTID
  reg [NUM_PARTIDS-1:0] grow_vec;
  reg [NUM_PARTIDS-1:0] shrink_vec;

  always @(*) begin : b_ops
    integer partid;
    reg alloc_hit;
    reg free_hit;

    for (partid = 0; partid < NUM_PARTIDS; partid = partid + 1) begin
      alloc_hit = alloc_valid && (alloc_partid == partid[PARTID_W-1:0]);
      free_hit = free_valid && (free_partid == partid[PARTID_W-1:0]);
      grow_vec[partid] = alloc_hit && !free_hit;
      shrink_vec[partid] = free_hit && !alloc_hit;
    end
  end

  // Scan end and the mode of the next cycle. Both come from registers and
  // the apply pulse only.
  wire scan_last = scan_reg && (scan_index_reg == LastPartid);
  wire scan_end = !cfg_apply && scan_last;
  wire scan_next_early = cfg_apply || (scan_reg && !scan_last);

  // Register-side candidates
  // Every compare that the flags need is made on the held count and on the
  // count one up and one down, so the operation only picks among results.
  reg [NUM_PARTIDS*CountW-1:0] used_up;
  reg [NUM_PARTIDS*CountW-1:0] used_down;
  reg [NUM_PARTIDS-1:0] cap_ok_hold;
  reg [NUM_PARTIDS-1:0] cap_ok_up;
  reg [NUM_PARTIDS-1:0] cap_ok_down;
  reg [NUM_PARTIDS-1:0] own_ok_hold;
  reg [NUM_PARTIDS-1:0] own_ok_up;
  reg [NUM_PARTIDS-1:0] own_ok_down;
  reg [NUM_PARTIDS-1:0] takes_reserved_vec;
  reg [NUM_PARTIDS-1:0] returns_reserved_vec;
  reg [NUM_PARTIDS-1:0] prior_takes_vec;
  reg [NUM_PARTIDS-1:0] prior_returns_vec;

  function fits_cap;
    input [CountW-1:0] value;
    input [CountW-1:0] cap;
    input [CountW-1:0] prior_cap;
    input both;
    begin
      fits_cap = (value < cap) && (!both || (value < prior_cap));
    end
  endfunction

  always @(*) begin : b_candidates
    integer partid;
    reg [CountW-1:0] used;
    reg [CountW-1:0] cap;
    reg [CountW-1:0] reserve;
    reg [CountW-1:0] prior_cap;
    reg [CountW-1:0] prior_reserve;
    reg [CountW-1:0] own_limit;
    reg below_scan;

    for (partid = 0; partid < NUM_PARTIDS; partid = partid + 1) begin
      used = used_reg[partid*CountW+:CountW];
      cap = cfg_mshr_cap[partid*CountW+:CountW];
      reserve = cfg_mshr_reserve[partid*CountW+:CountW];
      prior_cap = prior_cap_reg[partid*CountW+:CountW];
      prior_reserve = prior_reserve_reg[partid*CountW+:CountW];
      own_limit = scan_next_early ? prior_reserve : reserve;
      used_up[partid*CountW+:CountW] = used + 1'b1;
      used_down[partid*CountW+:CountW] = used - 1'b1;

      // A lowered cap holds from the apply on, so the rebuild takes both caps
      cap_ok_hold[partid] = fits_cap(used, cap, prior_cap, scan_next_early);
      cap_ok_up[partid] = fits_cap(used + 1'b1, cap, prior_cap, scan_next_early);
      cap_ok_down[partid] = fits_cap(used - 1'b1, cap, prior_cap, scan_next_early);
      own_ok_hold[partid] = used < own_limit;
      own_ok_up[partid] = (used + 1'b1) < own_limit;
      own_ok_down[partid] = (used - 1'b1) < own_limit;

      // Taking an MSHR inside the reservation uses up one reserved entry, and
      // freeing one at or below it gives one back. During a rebuild only
      // PARTIDs already summed may move the partial sum.
      below_scan = !scan_reg || (partid[PARTID_W-1:0] < scan_index_reg);
      takes_reserved_vec[partid] = below_scan && (used < reserve);
      returns_reserved_vec[partid] = below_scan && (used <= reserve);
      prior_takes_vec[partid] = used < prior_reserve;
      prior_returns_vec[partid] = used <= prior_reserve;
    end
  end

  wire alloc_counts = |(grow_vec & takes_reserved_vec);
  wire free_counts = |(shrink_vec & returns_reserved_vec);
  wire prior_alloc_counts = |(grow_vec & prior_takes_vec);
  wire prior_free_counts = |(shrink_vec & prior_returns_vec);
  wire total_up = alloc_valid && !free_valid;
  wire total_down = free_valid && !alloc_valid;

  // Counts
  always @(*) begin : b_counts
    integer partid;

    for (partid = 0; partid < NUM_PARTIDS; partid = partid + 1) begin
      used_next[partid*CountW+:CountW] = grow_vec[partid] ? used_up[partid*CountW+:CountW]
          : shrink_vec[partid] ? used_down[partid*CountW+:CountW]
          : used_reg[partid*CountW+:CountW];
    end
    total_next = total_up ? total_reg + 1'b1 : total_down ? total_reg - 1'b1 : total_reg;
  end

  // Unused reservations and the rebuild after an apply. The PARTID that ends
  // the scan adds its own unused reservation from its next count, so its
  // three candidates are summed ahead.
  // The reserve of the PARTID scanned next is fetched a cycle ahead, which
  // keeps the 32-way mux off the configuration input. The active values
  // change only with the apply pulse, and that pulse restarts the scan.
  reg [CountW-1:0] scan_reserve_reg;
  wire [CountW-1:0] scan_used = used_reg[scan_index_reg*CountW+:CountW];
  wire [CountW-1:0] scan_reserve = scan_reserve_reg;
  wire scan_grow = grow_vec[scan_index_reg];
  wire scan_shrink = shrink_vec[scan_index_reg];

  function [UnusedW-1:0] unused_of;
    input [CountW-1:0] reserve;
    input [CountW-1:0] used;
    begin
      unused_of = (reserve > used) ? {{(UnusedW - CountW) {1'b0}}, reserve - used}
          : {UnusedW{1'b0}};
    end
  endfunction

  wire [UnusedW-1:0] scan_sum_hold = scan_sum_reg + unused_of(scan_reserve, scan_used);
  wire [UnusedW-1:0] scan_sum_up = scan_sum_reg + unused_of(scan_reserve, scan_used + 1'b1);
  wire [UnusedW-1:0] scan_sum_down = scan_sum_reg + unused_of(scan_reserve, scan_used - 1'b1);
  wire [UnusedW-1:0] scan_sum_base = scan_grow ? scan_sum_up : scan_shrink ? scan_sum_down
      : scan_sum_hold;
  wire [UnusedW-1:0] unused_base = scan_end ? scan_sum_base : unused_reg;

  always @(*) begin
    unused_next = unused_base;
    scan_next = scan_next_early;
    scan_index_next = scan_index_reg;
    scan_sum_next = scan_sum_reg;
    if (alloc_counts) begin
      unused_next = unused_next - 1'b1;
    end
    if (free_counts) begin
      unused_next = unused_next + 1'b1;
    end

    if (cfg_apply) begin
      scan_index_next = {PARTID_W{1'b0}};
      scan_sum_next   = {UnusedW{1'b0}};
    end else if (scan_reg) begin
      scan_sum_next = scan_sum_base;
      if (alloc_counts) begin
        scan_sum_next = scan_sum_next - 1'b1;
      end
      if (free_counts) begin
        scan_sum_next = scan_sum_next + 1'b1;
      end
      scan_index_next = scan_index_reg + 1'b1;
    end
  end

  // The active values change with the apply pulse, so the copy taken in the
  // cycle before it is the previous configuration.
  wire prior_track = !scan_reg && !cfg_apply;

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

  // Pool margins
  // The pool is open when the free MSHRs of the next cycle outnumber the
  // unused reservations. Both sides move by at most one each, so we compare
  // the held margin against the five possible steps and let the operation
  // pick one. The prior total is only used while scanning, and then it never
  // tracks the live one.
  function [4:0] margin_steps;
    input [CountW-1:0] total;
    input [UnusedW-1:0] unused;
    reg [MarginW-1:0] free_side;
    reg [MarginW-1:0] unused_side;
    integer step;
    begin
      free_side = MarginBase - {{(MarginW - CountW) {1'b0}}, total};
      unused_side = {1'b0, unused};
      for (step = 0; step < 5; step = step + 1) begin
        margin_steps[step] = free_side > (unused_side + step[MarginW-1:0]);
      end
    end
  endfunction

  wire [4:0] pool_hold_steps = margin_steps(total_reg, unused_reg);
  wire [4:0] pool_scan_hold_steps = margin_steps(total_reg, scan_sum_hold);
  wire [4:0] pool_scan_up_steps = margin_steps(total_reg, scan_sum_up);
  wire [4:0] pool_scan_down_steps = margin_steps(total_reg, scan_sum_down);
  wire [4:0] prior_steps = margin_steps(total_reg, prior_unused_reg);
  wire [4:0] pool_steps = !scan_end ? pool_hold_steps : scan_grow ? pool_scan_up_steps
      : scan_shrink ? pool_scan_down_steps : pool_scan_hold_steps;

  // The step is 2 plus the change of the total plus the change of the unused
  // reservations. It is decoded from the four change bits rather than added,
  // because the counts arrive last.
  function pick_step;
    input [4:0] steps;
    input total_rises;
    input total_falls;
    input unused_rises;
    input unused_falls;
    begin
      case ({total_rises, total_falls, unused_rises, unused_falls})
        4'b0001: pick_step = steps[1];
        4'b0010: pick_step = steps[3];
        4'b0100: pick_step = steps[1];
        4'b0101: pick_step = steps[0];
        4'b0110: pick_step = steps[2];
        4'b1000: pick_step = steps[3];
        4'b1001: pick_step = steps[2];
        4'b1010: pick_step = steps[4];
        default: pick_step = steps[2];
      endcase
    end
  endfunction

  wire pool_open = pick_step(
      pool_steps,
      total_up,
      total_down,
      free_counts && !alloc_counts,
      alloc_counts && !free_counts
  );
  wire prior_pool_open = pick_step(
      prior_steps,
      total_up,
      total_down,
      prior_free_counts && !prior_alloc_counts,
      prior_alloc_counts && !prior_free_counts
  );
  wire pool_pick = scan_next_early ? prior_pool_open : pool_open;

  // Flags for the next cycle
  wire total_ok = total_up ? ((total_reg + 1'b1) < NumMshr)
      : total_down ? ((total_reg - 1'b1) < NumMshr) : (total_reg < NumMshr);

  always @(*) begin : b_flags
    integer partid;
    reg cap_ok;
    reg own_ok;

    for (partid = 0; partid < NUM_PARTIDS; partid = partid + 1) begin
      cap_ok = grow_vec[partid] ? cap_ok_up[partid]
          : shrink_vec[partid] ? cap_ok_down[partid] : cap_ok_hold[partid];
      own_ok = grow_vec[partid] ? own_ok_up[partid]
          : shrink_vec[partid] ? own_ok_down[partid] : own_ok_hold[partid];
      alloc_ok_next[partid] = total_ok && cap_ok && (own_ok || pool_pick);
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
    scan_reserve_reg <= cfg_mshr_reserve[scan_index_next*CountW+:CountW];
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
