`include "bll_defs.vh"

// Formal harness for the MSHR budget: reservations make progress
module bll_mshr_alloc_formal #(
    parameter integer PARTID_W    = 1,
    parameter integer NUM_PARTIDS = 1 << PARTID_W,
    parameter integer NUM_MSHR    = 4,
    parameter integer LIFETIME    = 2,
    parameter integer CHECK_FLAGS = 1
) (
    input wire clk,
    input wire rst_n,

    input wire [NUM_PARTIDS*3-1:0] new_reserve,
    input wire [NUM_PARTIDS*3-1:0] new_cap,
    input wire                     cfg_apply,

    input wire                alloc_valid,
    input wire [PARTID_W-1:0] alloc_partid,
    input wire                free_valid,
    input wire [         1:0] free_slot
);

  localparam integer SettleCycles = NUM_PARTIDS + 2;
  localparam integer ApplyGap = NUM_PARTIDS + 2;
  localparam integer Bound = SettleCycles + LIFETIME;

  wire [NUM_PARTIDS-1:0] alloc_ok;
  wire [NUM_PARTIDS-1:0] under_cap;
  wire [NUM_PARTIDS-1:0] within_cap;
  wire [NUM_PARTIDS-1:0] under_reserve;
  wire [NUM_PARTIDS-1:0] within_reserve;
  wire pool_fits;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_PARTIDS*3-1:0] alloc_avail;
  /* verilator lint_on UNUSEDSIGNAL */

  integer partid;
  integer slot;

  // Reset in the first cycle
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  always @(*) if (!started_reg) assume (!rst_n);

  // Active configuration. The reset values (no reservation, the reset cap)
  // hold until the first apply, and the values change only with an apply.
  // Applied values follow the COMMIT rules with NUM_MSHR in place of 64.
  reg applied_reg;
  reg [2:0] since_apply_reg;
  reg [NUM_PARTIDS*3-1:0] reserve_reg;
  reg [NUM_PARTIDS*3-1:0] cap_reg;
  reg [NUM_PARTIDS*7-1:0] cfg_mshr_reserve;
  reg [NUM_PARTIDS*7-1:0] cfg_mshr_cap;
  reg [4:0] reserve_sum;

  always @(*) begin
    reserve_sum = 5'd0;
    for (partid = 0; partid < NUM_PARTIDS; partid = partid + 1) begin
      if (cfg_apply || applied_reg) begin
        cfg_mshr_reserve[partid*7+:7] = {4'd0, cfg_apply ? new_reserve[partid*3+:3] : reserve_reg[partid*3+:3]};
        cfg_mshr_cap[partid*7+:7] = {4'd0, cfg_apply ? new_cap[partid*3+:3] : cap_reg[partid*3+:3]};
      end else begin
        cfg_mshr_reserve[partid*7+:7] = `BLL_RST_MSHR_RES;
        cfg_mshr_cap[partid*7+:7] = `BLL_RST_MSHR_CAP;
      end
      reserve_sum = reserve_sum + {2'd0, new_reserve[partid*3+:3]};
    end
    if (cfg_apply) begin
      assume (rst_n);
      assume (since_apply_reg >= ApplyGap);
      assume (reserve_sum <= NUM_MSHR);
      for (partid = 0; partid < NUM_PARTIDS; partid = partid + 1) begin
        assume (new_cap[partid*3+:3] != 3'd0);
        assume (new_cap[partid*3+:3] <= NUM_MSHR);
        assume (new_reserve[partid*3+:3] <= new_cap[partid*3+:3]);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      applied_reg <= 1'b0;
      since_apply_reg <= 3'd7;
    end else if (cfg_apply) begin
      applied_reg <= 1'b1;
      since_apply_reg <= 3'd0;
      reserve_reg <= new_reserve;
      cap_reg <= new_cap;
    end else if (since_apply_reg != 3'd7) begin
      since_apply_reg <= since_apply_reg + 3'd1;
    end
  end

  // MSHRs as the environment holds them. ALLOC_READ comes only with
  // alloc_ok, a free only for a busy MSHR, and every MSHR frees within
  // LIFETIME cycles.
  reg [NUM_MSHR-1:0] slot_busy_reg;
  reg [NUM_MSHR-1:0] slot_old_reg;
  reg [PARTID_W-1:0] slot_partid_reg[0:NUM_MSHR-1];
  reg [1:0] slot_age_reg[0:NUM_MSHR-1];
  reg [2:0] used_reg[0:NUM_PARTIDS-1];
  reg [NUM_MSHR-1:0] slot_due_vec;
  reg [1:0] alloc_slot;

  wire [PARTID_W-1:0] free_partid = slot_partid_reg[free_slot];

  always @(*) begin
    alloc_slot = 2'd0;
    for (slot = NUM_MSHR - 1; slot >= 0; slot = slot - 1) begin
      slot_due_vec[slot] = slot_busy_reg[slot] && (slot_age_reg[slot] == LIFETIME - 1);
      if (!slot_busy_reg[slot]) alloc_slot = slot[1:0];
    end
    if (!rst_n) begin
      assume (!alloc_valid);
      assume (!free_valid);
    end
    if (alloc_valid) assume (alloc_ok[alloc_partid]);
    if (free_valid) assume (free_slot < NUM_MSHR && slot_busy_reg[free_slot]);
    if (slot_due_vec != '0) assume (free_valid && slot_due_vec[free_slot]);
  end

  wire [NUM_MSHR-1:0] alloc_onehot = alloc_valid ? (1 << alloc_slot) : '0;
  wire [NUM_MSHR-1:0] free_onehot = free_valid ? (1 << free_slot) : '0;
  wire in_window = cfg_apply || (since_apply_reg < SettleCycles);

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_busy_reg <= '0;
      slot_old_reg  <= '0;
      for (partid = 0; partid < NUM_PARTIDS; partid = partid + 1) begin
        used_reg[partid] <= 3'd0;
      end
    end else begin
      slot_busy_reg <= (slot_busy_reg & ~free_onehot) | alloc_onehot;
      slot_old_reg <= ((cfg_apply ? slot_busy_reg : slot_old_reg) | (in_window ? alloc_onehot : '0))
          & ~free_onehot;
      for (partid = 0; partid < NUM_PARTIDS; partid = partid + 1) begin
        used_reg[partid] <= used_reg[partid]
            + ((alloc_valid && alloc_partid == partid) ? 3'd1 : 3'd0)
            - ((free_valid && free_partid == partid) ? 3'd1 : 3'd0);
      end
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < NUM_MSHR; slot = slot + 1) begin
      if (alloc_onehot[slot]) begin
        slot_partid_reg[slot] <= alloc_partid;
        slot_age_reg[slot] <= 2'd0;
      end else if (slot_busy_reg[slot] && slot_age_reg[slot] != 2'd3) begin
        slot_age_reg[slot] <= slot_age_reg[slot] + 2'd1;
      end
    end
  end

  bll_mshr_alloc #(
      .PARTID_W(PARTID_W),
      .NUM_PARTIDS(NUM_PARTIDS),
      .NUM_MSHR(NUM_MSHR)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_mshr_reserve(cfg_mshr_reserve),
      .cfg_mshr_cap(cfg_mshr_cap),
      .cfg_apply(cfg_apply),
      .alloc_valid(alloc_valid),
      .alloc_partid(alloc_partid),
      .free_valid(free_valid),
      .free_partid(free_partid),
      .alloc_ok(alloc_ok),
      .alloc_avail(alloc_avail),
      .wait_free(4'd0),
      .wait_limit({NUM_PARTIDS{1'b0}}),
      .under_cap(under_cap),
      .within_cap(within_cap),
      .under_reserve(under_reserve),
      .within_reserve(within_reserve),
      .pool_fits(pool_fits)
  );

  // An allocation always finds a free MSHR
  always @(*) if (rst_n && alloc_valid) assert (slot_busy_reg != '1);

  // The budget counts an MSHR as used until the cycle after its free, and
  // an MSHR decided under the previous configuration with it
  reg held_valid_reg;
  reg held_old_reg;
  reg [PARTID_W-1:0] held_partid_reg;
  reg [2:0] budget_used[0:NUM_PARTIDS-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      held_valid_reg <= 1'b0;
      held_old_reg   <= 1'b0;
    end else begin
      held_valid_reg <= free_valid;
      held_old_reg   <= (slot_old_reg & free_onehot) != '0;
    end
    held_partid_reg <= free_partid;
  end

  always @(*) begin
    for (partid = 0; partid < NUM_PARTIDS; partid = partid + 1) begin
      budget_used[partid] = used_reg[partid]
          + ((held_valid_reg && held_partid_reg == partid) ? 3'd1 : 3'd0);
    end
  end

  // Once the rebuild after an apply is over and every MSHR decided under the
  // previous configuration has freed, reserved room means alloc_ok
  wire settled = !in_window && (slot_old_reg == '0) && !held_old_reg;
  always @(*) begin
    if (rst_n && started_reg && settled) begin
      for (partid = 0; partid < NUM_PARTIDS; partid = partid + 1) begin
        if ({4'd0, budget_used[partid]} < cfg_mshr_reserve[partid*7+:7]) assert (alloc_ok[partid]);
      end
    end
  end

  // The compares the wait queue uses agree with the counts of this cycle.
  // They are registered, so they hold from the second cycle out of reset.
  reg signed [7:0] pool_value;
  reg flags_live_reg = 1'b0;
  always @(posedge clk) flags_live_reg <= rst_n;
  always @(*) begin
    pool_value = NUM_MSHR;
    for (partid = 0; partid < NUM_PARTIDS; partid = partid + 1) begin
      pool_value = pool_value - $signed({5'd0, budget_used[partid]});
      if ({4'd0, budget_used[partid]} < cfg_mshr_reserve[partid*7+:7]) begin
        pool_value = pool_value - $signed({1'b0, cfg_mshr_reserve[partid*7+:7]}) +
            $signed({5'd0, budget_used[partid]});
      end
    end
    if (CHECK_FLAGS && rst_n && flags_live_reg && settled) begin
      assert (pool_fits == (pool_value >= 0));
      for (partid = 0; partid < NUM_PARTIDS; partid = partid + 1) begin
        assert (under_cap[partid] == ({4'd0, budget_used[partid]} < cfg_mshr_cap[partid*7+:7]));
        assert (within_cap[partid] == ({4'd0, budget_used[partid]} <= cfg_mshr_cap[partid*7+:7]));
        assert (under_reserve[partid] == ({4'd0, budget_used[partid]} < cfg_mshr_reserve[partid*7+:7]));
        assert (within_reserve[partid] == ({4'd0, budget_used[partid]} <= cfg_mshr_reserve[partid*7+:7]));
      end
    end
  end

  // So a PARTID with reserved room waits at most Bound cycles
  reg [3:0] wait_reg[0:NUM_PARTIDS-1];
  always @(posedge clk) begin
    for (partid = 0; partid < NUM_PARTIDS; partid = partid + 1) begin
      if (!rst_n || alloc_ok[partid] || !({4'd0, budget_used[partid]} < cfg_mshr_reserve[partid*7+:7])) begin
        wait_reg[partid] <= 4'd0;
      end else if (wait_reg[partid] != 4'd15) begin
        wait_reg[partid] <= wait_reg[partid] + 4'd1;
      end
    end
  end
  always @(*) begin
    if (rst_n && started_reg) begin
      for (partid = 0; partid < NUM_PARTIDS; partid = partid + 1) begin
        assert (wait_reg[partid] <= Bound);
      end
    end
  end

  // Reachability, so that no assumption rules out the cases above
  always @(*) begin
    if (rst_n && started_reg) begin
      cover (settled && cfg_mshr_reserve[6:0] == 7'd2 && used_reg[0] == 3'd1 && !alloc_ok[1]);
      cover (wait_reg[0] == 4'd3);
      cover (alloc_valid && slot_busy_reg == {1'b0, {(NUM_MSHR - 1) {1'b1}}} && !alloc_ok[!alloc_partid]);
    end
  end

endmodule
