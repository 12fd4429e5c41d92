`include "bll_defs.vh"

// MSHR counts per PARTID against the reservation and cap rule. We keep the
// total of unused reservations incrementally, since at most one MSHR is taken
// and one freed per cycle. A free is held for a cycle before it reaches the
// counts, so the flags only have to add the allocation that T4 makes late in
// the same cycle. After an apply the total is rebuilt one PARTID a cycle, and
// until it is whole we keep deciding with the previous reservations and their
// own running total, and with the smaller of the two caps.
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
    output wire [NUM_PARTIDS*3-1:0] alloc_avail,

    // cap and reservation compares of this cycle's counts, for the wait queue
    input  wire [              3:0] wait_free,
    input  wire [  NUM_PARTIDS-1:0] wait_limit,
    output wire [  NUM_PARTIDS-1:0] under_cap,
    output wire [  NUM_PARTIDS-1:0] within_cap,
    output wire [  NUM_PARTIDS-1:0] under_reserve,
    output wire [  NUM_PARTIDS-1:0] within_reserve,
    output wire                     pool_fits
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

  // Held free
  // A free reaches the counts a cycle after the MSHR leaves. The free comes
  // from the R channel late in the cycle, so we keep it off the allocation
  // logic, which only has to add the allocation of the same cycle.
  reg free_valid_reg;
  reg [PARTID_W-1:0] free_partid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      free_valid_reg  <= 1'b0;
      free_partid_reg <= {PARTID_W{1'b0}};
    end else begin
      free_valid_reg  <= free_valid;
      free_partid_reg <= free_partid;
    end
  end

  // Scan end and the mode of the next cycle
  wire scan_last = scan_reg && (scan_index_reg == LastPartid);
  wire scan_end = !cfg_apply && scan_last;
  wire scan_next_early = cfg_apply || (scan_reg && !scan_last);

  // Counts after the held free
  // Everything in this group comes from registers and the apply pulse.
  reg [NUM_PARTIDS-1:0] shrink_vec;
  reg [NUM_PARTIDS*CountW-1:0] base_used;
  reg [NUM_PARTIDS*CountW-1:0] base_up;
  reg [NUM_PARTIDS-1:0] cap_ok_hold;
  reg [NUM_PARTIDS-1:0] cap_ok_up;
  reg [NUM_PARTIDS-1:0] own_ok_hold;
  reg [NUM_PARTIDS-1:0] own_ok_up;
  reg [NUM_PARTIDS-1:0] within_hold;
  reg [NUM_PARTIDS-1:0] own_within_hold;
  reg [NUM_PARTIDS-1:0] takes_vec;
  reg [NUM_PARTIDS-1:0] prior_takes_vec;
  reg [NUM_PARTIDS-1:0] returns_vec;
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

  function fits_within;
    input [CountW-1:0] value;
    input [CountW-1:0] cap;
    input [CountW-1:0] prior_cap;
    input both;
    begin
      fits_within = (value <= cap) && (!both || (value <= prior_cap));
    end
  endfunction

  always @(*) begin : b_base
    integer partid;
    reg [CountW-1:0] used;
    reg [CountW-1:0] base;
    reg [CountW-1:0] cap;
    reg [CountW-1:0] reserve;
    reg [CountW-1:0] prior_cap;
    reg [CountW-1:0] prior_reserve;
    reg [CountW-1:0] own_limit;
    reg below_scan;
    reg in_scope;

    for (partid = 0; partid < NUM_PARTIDS; partid = partid + 1) begin
      used = used_reg[partid*CountW+:CountW];
      cap = cfg_mshr_cap[partid*CountW+:CountW];
      reserve = cfg_mshr_reserve[partid*CountW+:CountW];
      prior_cap = prior_cap_reg[partid*CountW+:CountW];
      prior_reserve = prior_reserve_reg[partid*CountW+:CountW];
      own_limit = scan_next_early ? prior_reserve : reserve;

      shrink_vec[partid] = free_valid_reg && (free_partid_reg == partid[PARTID_W-1:0]);
      base = shrink_vec[partid] ? used - 1'b1 : used;
      base_used[partid*CountW+:CountW] = base;
      base_up[partid*CountW+:CountW] = base + 1'b1;

      // A lowered cap holds from the apply on, so the rebuild takes both caps
      cap_ok_hold[partid] = fits_cap(base, cap, prior_cap, scan_next_early);
      cap_ok_up[partid] = fits_cap(base + 1'b1, cap, prior_cap, scan_next_early);
      own_ok_hold[partid] = base < own_limit;
      own_ok_up[partid] = (base + 1'b1) < own_limit;
      within_hold[partid] = fits_within(base, cap, prior_cap, scan_next_early);
      own_within_hold[partid] = base <= own_limit;

      // Freeing at or below the reservation gives a reserved entry back, and
      // taking one below it uses one up. During a rebuild only PARTIDs already
      // summed move the partial sum. The PARTID being summed adds its unused
      // reservation after the free, so its allocation counts like theirs.
      below_scan = !scan_reg || (partid[PARTID_W-1:0] < scan_index_reg);
      in_scope = !scan_reg || (partid[PARTID_W-1:0] <= scan_index_reg);
      returns_vec[partid] = below_scan && (used <= reserve);
      prior_returns_vec[partid] = used <= prior_reserve;
      takes_vec[partid] = in_scope && (base < reserve);
      prior_takes_vec[partid] = base < prior_reserve;
    end
  end

  wire free_counts = |(shrink_vec & returns_vec);
  wire prior_free_counts = |(shrink_vec & prior_returns_vec);
  wire [CountW-1:0] total_base = total_reg - {{(CountW - 1) {1'b0}}, free_valid_reg};

  function [UnusedW-1:0] unused_of;
    input [CountW-1:0] reserve;
    input [CountW-1:0] used;
    begin
      unused_of = (reserve > used) ? {{(UnusedW - CountW) {1'b0}}, reserve - used}
          : {UnusedW{1'b0}};
    end
  endfunction

  // Unused reservations before this cycle's allocation. The reserve of the
  // PARTID scanned next is fetched a cycle ahead, which keeps the 32-way mux
  // off the configuration input. The active values change only with the
  // apply pulse, and that pulse restarts the scan.
  reg  [ CountW-1:0] scan_reserve_reg;
  wire [ CountW-1:0] scan_base = base_used[scan_index_reg*CountW+:CountW];
  wire [UnusedW-1:0] scan_sum_held = scan_sum_reg + unused_of(scan_reserve_reg, scan_base);
  wire [UnusedW-1:0] live_held = scan_end ? scan_sum_held : unused_reg;
  wire [UnusedW-1:0] scan_sum_base = scan_sum_held + {{(UnusedW - 1) {1'b0}}, free_counts};
  wire [UnusedW-1:0] live_base = live_held + {{(UnusedW - 1) {1'b0}}, free_counts};
  wire [UnusedW-1:0] prior_base = prior_unused_reg + {{(UnusedW - 1) {1'b0}}, prior_free_counts};

  // Pool margins before the allocation. The pool is open when the free MSHRs
  // of the next cycle outnumber the unused reservations. An allocation inside
  // the reservation lowers both sides by one, and one from the pool lowers
  // only the free side. The held free's return depends on the configuration
  // port, so its step is picked after the compares.
  localparam [MarginW-1:0] HoldStep = 2;
  localparam [MarginW-1:0] PoolStep = 3;
  localparam [MarginW-1:0] ReturnStep = 4;
  wire [MarginW-1:0] free_side = MarginBase - {{(MarginW - CountW) {1'b0}}, total_base};
  wire live_step_hold = free_side > ({1'b0, live_held} + HoldStep);
  wire live_step_pool = free_side > ({1'b0, live_held} + PoolStep);
  wire live_step_return = free_side > ({1'b0, live_held} + ReturnStep);
  wire live_open_hold = free_counts ? live_step_pool : live_step_hold;
  wire live_open_pool = free_counts ? live_step_return : live_step_pool;
  localparam [MarginW-1:0] FitStep = 1;
  wire live_step_fit = free_side > ({1'b0, live_held} + FitStep);
  wire live_fits_hold = free_counts ? live_step_hold : live_step_fit;
  wire live_fits_pool = free_counts ? live_step_pool : live_step_hold;
  wire prior_fits_hold = free_side > ({1'b0, prior_base} + FitStep);
  wire prior_open_hold = free_side > ({1'b0, prior_base} + HoldStep);
  wire prior_open_pool = free_side > ({1'b0, prior_base} + PoolStep);
  wire total_ok_hold = total_base < NumMshr;
  wire total_ok_up = (total_base + 1'b1) < NumMshr;
  wire [UnusedW-1:0] live_down = live_base - 1'b1;
  wire [UnusedW-1:0] scan_sum_down = scan_sum_base - 1'b1;
  wire [UnusedW-1:0] prior_down = prior_base - 1'b1;
  wire [CountW-1:0] total_up = total_base + 1'b1;

  // This cycle's allocation
  reg [NUM_PARTIDS-1:0] grow_vec;

  always @(*) begin : b_grow
    integer partid;

    for (partid = 0; partid < NUM_PARTIDS; partid = partid + 1) begin
      grow_vec[partid] = alloc_valid && (alloc_partid == partid[PARTID_W-1:0]);
    end
  end

  wire alloc_takes = alloc_valid && takes_vec[alloc_partid];
  wire prior_alloc_takes = alloc_valid && prior_takes_vec[alloc_partid];
  wire pool_open = (alloc_valid && !alloc_takes) ? live_open_pool : live_open_hold;
  wire prior_pool_open = (alloc_valid && !prior_alloc_takes) ? prior_open_pool : prior_open_hold;
  wire pool_pick = scan_next_early ? prior_pool_open : pool_open;

  // The pool is not below zero. An allocation from the pool takes one off,
  // one inside the reservation leaves it as it is.
  wire pool_fits_live = (alloc_valid && !alloc_takes) ? live_fits_pool : live_fits_hold;
  wire pool_fits_prior = (alloc_valid && !prior_alloc_takes) ? prior_open_hold : prior_fits_hold;
  wire pool_fits_next = scan_next_early ? pool_fits_prior : pool_fits_live;
  wire total_ok = alloc_valid ? total_ok_up : total_ok_hold;

  // Counts
  // The active values change with the apply pulse, so the copy taken in the
  // cycle before it is the previous configuration.
  wire prior_track = !scan_reg && !cfg_apply;

  always @(*) begin : b_counts
    integer partid;

    for (partid = 0; partid < NUM_PARTIDS; partid = partid + 1) begin
      used_next[partid*CountW+:CountW] = grow_vec[partid] ? base_up[partid*CountW+:CountW]
          : base_used[partid*CountW+:CountW];
    end
    total_next = alloc_valid ? total_up : total_base;
    unused_next = alloc_takes ? live_down : live_base;

    scan_next = scan_next_early;
    scan_index_next = scan_index_reg;
    scan_sum_next = scan_sum_reg;
    if (cfg_apply) begin
      scan_index_next = {PARTID_W{1'b0}};
      scan_sum_next   = {UnusedW{1'b0}};
    end else if (scan_reg) begin
      scan_sum_next   = alloc_takes ? scan_sum_down : scan_sum_base;
      scan_index_next = scan_index_reg + 1'b1;
    end

    if (prior_track) begin
      prior_unused_next = unused_next;
    end else begin
      prior_unused_next = prior_alloc_takes ? prior_down : prior_base;
    end
  end

  // Flags for the next cycle
  reg [NUM_PARTIDS-1:0] under_cap_reg;
  reg [NUM_PARTIDS-1:0] under_cap_next;
  reg [NUM_PARTIDS-1:0] within_cap_reg;
  reg [NUM_PARTIDS-1:0] within_cap_next;
  reg [NUM_PARTIDS-1:0] under_reserve_reg;
  reg [NUM_PARTIDS-1:0] under_reserve_next;
  reg [NUM_PARTIDS-1:0] within_reserve_reg;
  reg [NUM_PARTIDS-1:0] within_reserve_next;
  reg pool_fits_reg;

  always @(*) begin : b_flags
    integer partid;

    for (partid = 0; partid < NUM_PARTIDS; partid = partid + 1) begin
      under_cap_next[partid] = grow_vec[partid] ? cap_ok_up[partid] : cap_ok_hold[partid];
      under_reserve_next[partid] = grow_vec[partid] ? own_ok_up[partid] : own_ok_hold[partid];
      within_cap_next[partid] = grow_vec[partid] ? cap_ok_hold[partid] : within_hold[partid];
      within_reserve_next[partid] = grow_vec[partid] ? own_ok_hold[partid] : own_within_hold[partid];
      alloc_ok_next[partid] = total_ok && under_cap_next[partid] && (under_reserve_next[partid] || pool_pick);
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
      under_cap_reg <= {NUM_PARTIDS{1'b0}};
      within_cap_reg <= {NUM_PARTIDS{1'b0}};
      under_reserve_reg <= {NUM_PARTIDS{1'b0}};
      within_reserve_reg <= {NUM_PARTIDS{1'b0}};
      pool_fits_reg <= 1'b0;
    end else begin
      under_cap_reg <= under_cap_next;
      within_cap_reg <= within_cap_next;
      under_reserve_reg <= under_reserve_next;
      within_reserve_reg <= within_reserve_next;
      pool_fits_reg <= pool_fits_next;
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
  // reservations, and the free MSHRs, plus the wait-queue entries the
  // PARTID may still take (all free ones, or those beyond two once it waits
  // beside another PARTID). It is taken from the counts before this cycle's
  // allocation, so it trails alloc_ok by a cycle.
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

  function [2:0] avail_of;
    input [2:0] own_room;
    input [2:0] pool;
    input [2:0] cap_room;
    input [2:0] free_room;
    reg [3:0] reserve_room;
    begin
      reserve_room = {1'b0, own_room} + {1'b0, pool};
      avail_of = (reserve_room > {1'b0, AvailMax}) ? AvailMax : reserve_room[2:0];
      if (cap_room < avail_of) begin
        avail_of = cap_room;
      end
      if (free_room < avail_of) begin
        avail_of = free_room;
      end
    end
  endfunction

  // Each PARTID's count is formed with and without the held free's return
  // and picked last, for the same reason as the margins above.
  wire [CountW-1:0] free_now = NumMshr - total_base;
  wire [UnusedW-1:0] unused_now = scan_reg ? prior_unused_reg : unused_reg;
  wire unused_return = scan_reg ? prior_free_counts : free_counts;
  wire [UnusedW-1:0] free_wide = {{(UnusedW - CountW) {1'b0}}, free_now};
  wire [2:0] free_sat = saturate(free_now);
  wire [2:0] pool_sat_hold = (free_wide > unused_now) ? saturate(
      free_now - unused_now[CountW-1:0]
  ) : 3'd0;
  wire [2:0] pool_sat_return = (free_wide > (unused_now + 1'b1)) ? saturate(
      free_now - unused_now[CountW-1:0] - 1'b1
  ) : 3'd0;

  always @(*) begin : b_avail
    integer partid;
    reg [CountW-1:0] used;
    reg [2:0] cap_room;
    reg [2:0] own_room;
    reg [2:0] take_room;
    reg [3:0] wait_room;
    reg [4:0] sum_room;

    for (partid = 0; partid < NUM_PARTIDS; partid = partid + 1) begin
      used = base_used[partid*CountW+:CountW];
      if (scan_reg) begin
        cap_room = saturate(room(prior_cap_reg[partid*CountW+:CountW], used));
        own_room = saturate(room(prior_reserve_reg[partid*CountW+:CountW], used));
      end else begin
        cap_room = saturate(room(cfg_mshr_cap[partid*CountW+:CountW], used));
        own_room = saturate(room(cfg_mshr_reserve[partid*CountW+:CountW], used));
      end
      take_room = unused_return ? avail_of(own_room, pool_sat_return, cap_room, free_sat) :
          avail_of(own_room, pool_sat_hold, cap_room, free_sat);
      if (!within_hold[partid]) begin
        wait_room = 4'd0;
      end else if (!wait_limit[partid]) begin
        wait_room = wait_free;
      end else begin
        wait_room = (wait_free > 4'd2) ? wait_free - 4'd2 : 4'd0;
      end
      sum_room = {2'b00, take_room} + {1'b0, wait_room};
      alloc_avail_next[partid*3+:3] = (sum_room > {2'b00, AvailMax}) ? AvailMax : sum_room[2:0];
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
  assign under_cap = under_cap_reg;
  assign within_cap = within_cap_reg;
  assign under_reserve = under_reserve_reg;
  assign within_reserve = within_reserve_reg;
  assign pool_fits = pool_fits_reg;

endmodule
