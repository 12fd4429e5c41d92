`include "bll_defs.vh"

// Maintenance engine of one slice. Three walkers (the MAINT command, forced
// reclaim and the scrubber) share one operation into the tagpipe's internal
// source, picked round robin whenever no operation is outstanding. The tagpipe
// acts on one line per operation and answers at T4, and each walker follows
// the answer to the next way, the next set or a retry after a back-off.
module bll_maint #(
    parameter integer SET_W       = 11,
    parameter integer PARTID_W    = 5,
    parameter integer NUM_PARTIDS = 1 << PARTID_W
) (
    input wire clk,
    input wire rst_n,

    // command broadcast from the register block
    input  wire                          mt_go,
    input  wire                          mt_busy,
    input  wire [                   1:0] mt_op,
    input  wire [                   1:0] mt_scope,
    input  wire [`BLL_USER_PARTID_W-1:0] mt_partid,
    input  wire [        `BLL_WAY_W-1:0] mt_way,
    input  wire [       `BLL_LINE_W-1:0] mt_lo_line,
    input  wire [       `BLL_LINE_W-1:0] mt_hi_line,
    input  wire [                  23:0] scrub_interval,
    output wire                          mt_done,
    output wire                          mt_reclaim,

    // operations into the tagpipe and their answers
    output wire                   mt_iop_valid,
    input  wire                   mt_iop_ready,
    output wire [ `BLL_IOP_W-1:0] mt_iop_op,
    output wire [`BLL_LINE_W-1:0] mt_iop_line,
    output wire [ `BLL_WAY_W-1:0] mt_iop_way,
    output wire [   PARTID_W-1:0] mt_iop_partid,
    input  wire                   mt_rsp_valid,
    input  wire                   mt_rsp_acted,
    input  wire                   mt_rsp_more,
    input  wire [ `BLL_WAY_W-1:0] mt_rsp_next_way,
    input  wire                   mt_rsp_retry,

    // command scope for T4
    output wire                   mt_cmd_busy,
    output wire [            1:0] mt_cmd_op,
    output wire [            1:0] mt_cmd_scope,
    output wire [`BLL_USER_PARTID_W-1:0] mt_cmd_partid,
    output wire [ `BLL_WAY_W-1:0] mt_cmd_way,
    output wire [`BLL_LINE_W-1:0] mt_cmd_lo_line,
    output wire [`BLL_LINE_W-1:0] mt_cmd_hi_line,

    // walk-end snapshot in the MSHR unit
    output wire                mt_snap,
    output wire                mt_snap_all,
    output wire [PARTID_W-1:0] mt_snap_partid,
    input  wire                mt_drained,
    input  wire                mshr_wbb_ok,

    // reclaim trigger
    input wire                   act_apply,
    input wire [NUM_PARTIDS-1:0] q_above_ceiling
);

  localparam integer WayW = `BLL_WAY_W;
  localparam integer LineW = `BLL_LINE_W;
  localparam integer PartIdW = (PARTID_W > 1) ? PARTID_W : 1;
  localparam [SET_W-1:0] LastSet = {SET_W{1'b1}};
  localparam [4:0] RetryWait = 5'd16;
  localparam [1:0] SettleWait = 2'd3;
  localparam [1:0] DrainWait = 2'd2;

  // walkers, also the round-robin order
  localparam [1:0] WalkCmd = 2'd0;
  localparam [1:0] WalkReclaim = 2'd1;
  localparam [1:0] WalkScrub = 2'd2;

  // command walk states
  localparam [1:0] CmdIdle = 2'd0;
  localparam [1:0] CmdWalk = 2'd1;
  localparam [1:0] CmdSnap = 2'd2;
  localparam [1:0] CmdDrain = 2'd3;

  localparam [1:0] OpNone = 2'd0;
  localparam [1:0] OpClean = 2'd1;
  localparam [1:0] OpInval = 2'd2;
  localparam [1:0] ScopeRange = 2'd1;
  localparam [1:0] ScopePartid = 2'd2;

  localparam integer PartidCount = NUM_PARTIDS;
  localparam [`BLL_USER_PARTID_W:0] NumPartids = PartidCount[`BLL_USER_PARTID_W:0];

  function automatic [PARTID_W:0] lowest_partid;
    input [NUM_PARTIDS-1:0] vector;
    integer bit_index;
    begin
      lowest_partid = {1'b0, {PARTID_W{1'b0}}};
      for (bit_index = NUM_PARTIDS - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        if (vector[bit_index]) begin
          lowest_partid = {1'b1, bit_index[PartIdW-1:0]};
        end
      end
    end
  endfunction

  // Shared operation slot
  reg outstanding_reg;
  reg [1:0] owner_reg;
  reg [1:0] last_grant_reg;
  reg hold_reg;
  reg [1:0] hold_owner_reg;
  reg [`BLL_IOP_W-1:0] hold_op_reg;
  reg [SET_W-1:0] hold_set_reg;
  reg [WayW-1:0] hold_way_reg;
  reg [PARTID_W-1:0] hold_partid_reg;

  // Command registers and walk
  reg [1:0] cmd_state_reg;
  reg busy_reg;
  reg empty_reg;
  reg [1:0] cmd_op_reg;
  reg [1:0] cmd_scope_reg;
  reg [`BLL_USER_PARTID_W-1:0] cmd_partid_reg;
  reg [WayW-1:0] cmd_way_reg;
  reg [LineW-1:0] cmd_lo_reg;
  reg [LineW-1:0] cmd_hi_reg;
  reg [SET_W-1:0] cmd_set_reg;
  reg [WayW-1:0] cmd_first_way_reg;
  reg [4:0] cmd_backoff_reg;
  reg [1:0] drain_wait_reg;
  reg done_reg;

  // Reclaim
  reg [NUM_PARTIDS-1:0] pending_reg;
  reg [3:0] apply_delay_reg;
  reg [SET_W-1:0] rc_set_reg;
  reg [4:0] rc_backoff_reg;
  reg [1:0] rc_settle_reg;

  // Scrubber
  reg [23:0] timer_reg;
  reg step_reg;
  reg [SET_W-1:0] sc_set_reg;
  reg [WayW-1:0] sc_way_reg;
  reg [4:0] sc_backoff_reg;

  // A retry waits out its back-off, or less once a writeback entry is free
  // again, since a full writeback buffer is the usual reason for one
  function automatic waited;
    input [4:0] backoff;
    input wbb_ok;
    begin
      waited = (backoff == 5'd0) || (wbb_ok && backoff <= RetryWait - 5'd2);
    end
  endfunction

  // Walker requests
  // The lowest pending PARTID is registered, so it lags a drop by a cycle.
  // Its found bit is not needed because the pending bit is checked again.
  reg [PARTID_W-1:0] rc_partid_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PARTID_W:0] rc_lowest = lowest_partid(pending_reg);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PARTID_W-1:0] rc_partid = rc_partid_reg;
  wire rc_active = pending_reg[rc_partid_reg];
  wire rc_above = q_above_ceiling[rc_partid_reg];
  wire rc_quiet = (rc_settle_reg == 2'd0) && waited(rc_backoff_reg, mshr_wbb_ok);
  wire rc_in_flight = (outstanding_reg && owner_reg == WalkReclaim) ||
      (hold_reg && hold_owner_reg == WalkReclaim);

  wire cmd_request = (cmd_state_reg == CmdWalk) && waited(cmd_backoff_reg, mshr_wbb_ok);
  wire rc_request = rc_active && rc_quiet && rc_above;
  wire sc_request = step_reg && waited(sc_backoff_reg, mshr_wbb_ok);
  wire [2:0] requests = {sc_request, rc_request, cmd_request};

  // Round robin, starting after the last grant
  function automatic [1:0] walker_after;
    input [1:0] walker;
    input [1:0] distance;
    reg [2:0] sum;
    begin
      sum = {1'b0, walker} + {1'b0, distance};
      walker_after = (sum >= 3'd3) ? sum[1:0] - 2'd3 : sum[1:0];
    end
  endfunction

  reg [1:0] pick;
  reg pick_valid;
  always @(*) begin : b_pick
    integer step;
    reg [1:0] candidate;
    pick = WalkCmd;
    pick_valid = 1'b0;
    for (step = 3; step >= 1; step = step - 1) begin
      candidate = walker_after(last_grant_reg, step[1:0]);
      if (requests[candidate]) begin
        pick = candidate;
        pick_valid = 1'b1;
      end
    end
  end

  reg [`BLL_IOP_W-1:0] pick_op;
  reg [SET_W-1:0] pick_set;
  reg [WayW-1:0] pick_way;
  reg [PARTID_W-1:0] pick_partid;
  always @(*) begin
    pick_partid = {PARTID_W{1'b0}};
    case (pick)
      WalkReclaim: begin
        pick_op = `BLL_IOP_RECLAIM;
        pick_set = rc_set_reg;
        pick_way = {WayW{1'b0}};
        pick_partid = rc_partid;
      end
      WalkScrub: begin
        pick_op  = `BLL_IOP_SCRUB;
        pick_set = sc_set_reg;
        pick_way = sc_way_reg;
      end
      default: begin
        pick_op = (cmd_op_reg == OpClean) ? `BLL_IOP_CLEAN :
            ((cmd_op_reg == OpInval) ? `BLL_IOP_INVAL : `BLL_IOP_CLEAN_INVAL);
        pick_set = cmd_set_reg;
        pick_way = cmd_first_way_reg;
      end
    endcase
  end

  // Operation slot. An operation that meets a low ready keeps its fields.
  wire [1:0] grant = hold_reg ? hold_owner_reg : pick;
  assign mt_iop_valid = !outstanding_reg && (hold_reg || pick_valid);
  wire issue = mt_iop_valid && mt_iop_ready;
  wire [SET_W-1:0] issue_set = hold_reg ? hold_set_reg : pick_set;

  assign mt_iop_op = hold_reg ? hold_op_reg : pick_op;
  assign mt_iop_line = {{(LineW - SET_W) {1'b0}}, issue_set};
  assign mt_iop_way = hold_reg ? hold_way_reg : pick_way;
  assign mt_iop_partid = hold_reg ? hold_partid_reg : pick_partid;

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= 1'b0;
      owner_reg <= WalkCmd;
      last_grant_reg <= WalkScrub;
      hold_reg <= 1'b0;
      hold_owner_reg <= WalkCmd;
    end else begin
      if (issue) begin
        outstanding_reg <= 1'b1;
        owner_reg <= grant;
        last_grant_reg <= grant;
        hold_reg <= 1'b0;
      end else if (mt_iop_valid && !hold_reg) begin
        hold_reg <= 1'b1;
        hold_owner_reg <= pick;
      end
      if (mt_rsp_valid) begin
        outstanding_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (mt_iop_valid && !hold_reg) begin
      hold_op_reg <= pick_op;
      hold_set_reg <= pick_set;
      hold_way_reg <= pick_way;
      hold_partid_reg <= pick_partid;
    end
  end

  // Answers go to the walker that owns the operation
  wire answer = mt_rsp_valid && outstanding_reg;
  wire cmd_answer = answer && (owner_reg == WalkCmd);
  wire rc_answer = answer && (owner_reg == WalkReclaim);
  wire sc_answer = answer && (owner_reg == WalkScrub);

  // Command walk
  wire go_empty = (mt_scope == ScopePartid && {1'b0, mt_partid} >= NumPartids) ||
      (mt_scope == ScopeRange && mt_hi_line < mt_lo_line) || (mt_op == OpNone);

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_state_reg <= CmdIdle;
      busy_reg <= 1'b0;
      empty_reg <= 1'b0;
      cmd_set_reg <= {SET_W{1'b0}};
      cmd_first_way_reg <= {WayW{1'b0}};
      cmd_backoff_reg <= 5'd0;
      drain_wait_reg <= 2'd0;
      done_reg <= 1'b0;
    end else begin
      busy_reg <= mt_busy;
      done_reg <= 1'b0;
      if (issue && grant == WalkCmd) begin
        cmd_backoff_reg <= 5'd0;
      end else if (cmd_backoff_reg != 5'd0) begin
        cmd_backoff_reg <= cmd_backoff_reg - 5'd1;
      end
      case (cmd_state_reg)
        CmdIdle: begin
          if (mt_go) begin
            empty_reg <= go_empty;
            cmd_set_reg <= {SET_W{1'b0}};
            cmd_first_way_reg <= {WayW{1'b0}};
            cmd_state_reg <= go_empty ? CmdSnap : CmdWalk;
          end
        end
        CmdWalk: begin
          if (cmd_answer) begin
            if (mt_rsp_retry) begin
              cmd_backoff_reg <= RetryWait;
            end else if (mt_rsp_more) begin
              cmd_first_way_reg <= mt_rsp_next_way;
            end else begin
              cmd_first_way_reg <= {WayW{1'b0}};
              cmd_set_reg <= cmd_set_reg + 1'b1;
              if (cmd_set_reg == LastSet) begin
                cmd_state_reg <= CmdSnap;
              end
            end
          end
        end
        CmdSnap: begin
          drain_wait_reg <= DrainWait;
          cmd_state_reg  <= CmdDrain;
        end
        default: begin
          if (drain_wait_reg != 2'd0) begin
            drain_wait_reg <= drain_wait_reg - 2'd1;
          end else if (mt_drained) begin
            done_reg <= 1'b1;
            cmd_state_reg <= CmdIdle;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (cmd_state_reg == CmdIdle && mt_go) begin
      cmd_op_reg <= mt_op;
      cmd_scope_reg <= mt_scope;
      cmd_partid_reg <= mt_partid;
      cmd_way_reg <= mt_way;
      cmd_lo_reg <= mt_lo_line;
      cmd_hi_reg <= mt_hi_line;
    end
  end

  // The register block shows BUSY from the cycle of mt_go, while our copies
  // load at its end. The tagpipe takes the broadcast in that cycle, so that a
  // fill pass at T4 in the next cycle already bypasses in scope. Busy falls
  // with BUSY too, so a GO right after MAINT_DONE never meets the old scope.
  wire go_now = (cmd_state_reg == CmdIdle) && mt_go;

  assign mt_cmd_busy = go_now ? !go_empty : busy_reg && mt_busy && !empty_reg;
  assign mt_cmd_op = go_now ? mt_op : cmd_op_reg;
  assign mt_cmd_scope = go_now ? mt_scope : cmd_scope_reg;
  assign mt_cmd_partid = go_now ? mt_partid : cmd_partid_reg;
  assign mt_cmd_way = go_now ? mt_way : cmd_way_reg;
  assign mt_cmd_lo_line = go_now ? mt_lo_line : cmd_lo_reg;
  assign mt_cmd_hi_line = go_now ? mt_hi_line : cmd_hi_reg;
  assign mt_done = done_reg;

  assign mt_snap = (cmd_state_reg == CmdSnap);
  assign mt_snap_all = (cmd_scope_reg != ScopePartid);
  assign mt_snap_partid = cmd_partid_reg[PARTID_W-1:0];

  // Forced reclaim. The flags show a new ceiling from the third cycle after
  // act_apply, so the pending set is loaded one cycle after that.
  wire rc_load = apply_delay_reg[3];
  wire rc_drop = rc_active && rc_quiet && !rc_above && !rc_in_flight;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= {NUM_PARTIDS{1'b0}};
      apply_delay_reg <= 4'd0;
      rc_set_reg <= {SET_W{1'b0}};
      rc_backoff_reg <= 5'd0;
      rc_settle_reg <= 2'd0;
      rc_partid_reg <= {PARTID_W{1'b0}};
    end else begin
      apply_delay_reg <= {apply_delay_reg[2:0], act_apply};
      rc_partid_reg   <= rc_lowest[PARTID_W-1:0];
      if (issue && grant == WalkReclaim) begin
        rc_backoff_reg <= 5'd0;
      end else if (rc_backoff_reg != 5'd0) begin
        rc_backoff_reg <= rc_backoff_reg - 5'd1;
      end
      if (rc_settle_reg != 2'd0) begin
        rc_settle_reg <= rc_settle_reg - 2'd1;
      end
      if (rc_answer) begin
        if (mt_rsp_retry) begin
          rc_backoff_reg <= RetryWait;
        end else begin
          if (mt_rsp_acted) begin
            rc_settle_reg <= SettleWait;
          end
          if (!(mt_rsp_acted && mt_rsp_more)) begin
            rc_set_reg <= rc_set_reg + 1'b1;
          end
        end
      end
      if (rc_load) begin
        pending_reg <= q_above_ceiling;
      end else if (rc_drop) begin
        pending_reg[rc_partid] <= 1'b0;
      end
    end
  end

  assign mt_reclaim = |pending_reg;

  // Scrubber steps
  wire scrub_on = (scrub_interval != 24'd0);
  wire step_start = scrub_on && !step_reg && (timer_reg >= scrub_interval);

  always @(posedge clk) begin
    if (!rst_n) begin
      timer_reg <= 24'd0;
      step_reg <= 1'b0;
      sc_set_reg <= {SET_W{1'b0}};
      sc_way_reg <= {WayW{1'b0}};
      sc_backoff_reg <= 5'd0;
    end else begin
      if (!scrub_on) begin
        timer_reg <= 24'd0;
      end else if (step_start) begin
        timer_reg <= 24'd1;
      end else if (timer_reg != 24'hFFFFFF) begin
        timer_reg <= timer_reg + 24'd1;
      end
      if (issue && grant == WalkScrub) begin
        sc_backoff_reg <= 5'd0;
      end else if (sc_backoff_reg != 5'd0) begin
        sc_backoff_reg <= sc_backoff_reg - 5'd1;
      end
      if (step_start) begin
        step_reg   <= 1'b1;
        sc_way_reg <= {WayW{1'b0}};
      end
      if (sc_answer) begin
        if (mt_rsp_retry) begin
          sc_backoff_reg <= RetryWait;
        end else if (mt_rsp_more) begin
          sc_way_reg <= mt_rsp_next_way;
        end else begin
          step_reg   <= 1'b0;
          sc_set_reg <= sc_set_reg + 1'b1;
        end
      end
    end
  end

endmodule
