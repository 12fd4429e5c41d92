`include "bll_defs.vh"

// Partition controller (srv). Every EPOCHS epoch boundaries it reads the
// monitors' summed snapshots and the instruction counts, and turns them into
// a round of way partitions and sharing epochs in seven steps on one shared
// multiplier and divider. While step 7 runs, the plan may build the wide
// partitions over its partition array and later the thrashing set's again.
// The result registers are written in one cycle when a decision completes,
// and the update engine then applies the round epoch by epoch through the
// register block's shadow path and COMMIT.
module bll_pctl #(
    parameter integer NUM_SLICES  = 8,
    parameter integer PARTID_W    = 5,
    parameter integer NUM_PARTIDS = 1 << PARTID_W,
    parameter integer UMON_RD_LAT = `BLL_UMON_RD_LAT
) (
    input wire clk,
    input wire rst_n,

    // register port
    input  wire        pctl_reg_valid,
    input  wire        pctl_reg_write,
    input  wire [ 7:0] pctl_reg_addr,
    input  wire [31:0] pctl_reg_wdata,
    input  wire [ 3:0] pctl_reg_strb,
    output wire [31:0] pctl_reg_rdata,
    output wire        pctl_reg_err,

    // inputs from the register block
    input wire                      epoch_boundary,
    input wire [NUM_PARTIDS*32-1:0] inst_count,
    input wire [ NUM_PARTIDS*8-1:0] part_weight,
    input wire [              47:0] umon_bind_active,

    // monitor read-out
    output wire                     umon_rd_valid,
    output wire [              2:0] umon_rd_monitor,
    output wire [              4:0] umon_rd_entry,
    input  wire [NUM_SLICES*32-1:0] umon_rd_data,

    // updates through the configuration bus
    output wire                       upd_req,
    input  wire                       upd_grant,
    output wire                       upd_wr_valid,
    output wire [`BLL_APB_ADDR_W-1:0] upd_wr_addr,
    output wire [               31:0] upd_wr_data,
    output wire                       upd_go,
    input  wire                       commit_pending,
    input  wire                       commit_rejected,
    input  wire                       cfg_apply,

    output wire pctl_enable,
    output wire pctl_done
);

  localparam [3:0] StateIdle = 4'd0;
  localparam [3:0] StateCapture = 4'd1;
  localparam [3:0] StateTenants = 4'd2;
  localparam [3:0] StateCheck = 4'd3;
  localparam [3:0] StateCurve = 4'd4;
  localparam [3:0] StatePlan = 4'd5;
  localparam [3:0] StateScore = 4'd6;
  localparam [3:0] StateFinish = 4'd7;
  localparam [3:0] StateWide = 4'd8;
  localparam [3:0] StateNarrow = 4'd9;

  // Kinds of the chosen round
  localparam [1:0] KindPrimary = 2'd0;
  localparam [1:0] KindSingle = 2'd1;
  localparam [1:0] KindWide = 2'd2;

  // Decision control
  reg [3:0] state_reg;
  reg rebuilt_reg;
  reg [7:0] epoch_count_reg;
  reg [31:0] cycle_count_reg;

  // Captured inputs, tenant t at [t*W +: W]
  reg [47:0] bind_reg;
  reg [3:0] tenants_reg;
  reg [23:0] tenant_monitor_reg;
  reg [39:0] tenant_partid_reg;
  reg [255:0] tenant_inst_reg;
  reg [63:0] tenant_weight_reg;
  reg [7:0] is_tenant_reg;
  reg [23:0] mon_tenant_reg;
  reg [15:0] cap_margin_reg;
  reg [15:0] cap_cpi_reg;
  reg [15:0] cap_penalty_reg;
  reg [15:0] cap_limit_reg;

  // Tenants: the lowest enabled monitor of each PARTID, in monitor order
  reg [7:0] is_tenant;
  reg [3:0] tenant_total;
  reg [2:0] tenant_of_monitor[0:7];
  reg [2:0] monitor_of_tenant[0:7];
  integer monitor;
  integer other;
  always @(*) begin
    tenant_total = 4'd0;
    for (monitor = 0; monitor < 8; monitor = monitor + 1) begin
      monitor_of_tenant[monitor] = 3'd0;
    end
    for (monitor = 0; monitor < 8; monitor = monitor + 1) begin
      is_tenant[monitor] = bind_reg[monitor*6+5];
      for (other = 0; other < monitor; other = other + 1) begin
        if (bind_reg[other*6+5] && bind_reg[other*6+:5] == bind_reg[monitor*6+:5]) begin
          is_tenant[monitor] = 1'b0;
        end
      end
      tenant_of_monitor[monitor] = tenant_total[2:0];
      if (is_tenant[monitor]) begin
        monitor_of_tenant[tenant_total[2:0]] = monitor[2:0];
        tenant_total = tenant_total + 4'd1;
      end
    end
  end

  // Programmable fields and results
  wire enable;
  wire enable_set;
  wire [7:0] epochs;
  wire [15:0] margin;
  wire [15:0] base_cpi;
  wire [15:0] miss_penalty;
  wire [15:0] qos_limit;

  // Decision triggers
  wire curve_readout_busy;
  wire [7:0] epochs_target = (epochs == 8'd0) ? 8'd1 : epochs;
  wire decision_boundary = enable && epoch_boundary && (epoch_count_reg + 8'd1 >= epochs_target);
  wire decision_start = (state_reg == StateIdle) && decision_boundary;
  wire in_readout = (state_reg == StateCapture) || (state_reg == StateTenants) ||
      (state_reg == StateCheck) || ((state_reg == StateCurve) && curve_readout_busy);
  wire abort_decision = in_readout && epoch_boundary;
  wire abandon = !enable && (state_reg != StateIdle);
  wire sub_abort = abort_decision || abandon;

  // Steps 1 and 2
  wire curve_done;
  wire plan_done;
  wire score_done;
  wire [31:0] curve_mul_a;
  wire [15:0] curve_mul_b;
  wire [31:0] plan_mul_a;
  wire [15:0] plan_mul_b;
  wire [31:0] score_mul_a;
  wire [15:0] score_mul_b;
  wire [47:0] mul_product;
  wire curve_div_start;
  wire [63:0] curve_div_dividend;
  wire [31:0] curve_div_divisor;
  wire plan_div_start;
  wire [63:0] plan_div_dividend;
  wire [31:0] plan_div_divisor;
  wire score_div_start;
  wire score_div_short;
  wire [63:0] score_div_dividend;
  wire [31:0] score_div_divisor;
  wire div_busy;
  wire div_done;
  wire [31:0] div_quotient;
  wire plan_thr_re;
  wire [7:0] plan_thr_raddr;
  wire plan_curve_re;
  wire [7:0] plan_curve_raddr;
  wire score_thr_re;
  wire [7:0] score_thr_raddr;
  wire [39:0] curve_rdata;
  wire [23:0] thr_rdata;

  bll_pctl_curve #(
      .NUM_SLICES (NUM_SLICES),
      .UMON_RD_LAT(UMON_RD_LAT)
  ) u_curve (
      .clk(clk),
      .rst_n(rst_n),
      .start(state_reg == StateCheck && tenants_reg >= 4'd4),
      .abort(sub_abort),
      .tenants(tenants_reg),
      .tenant_monitor(tenant_monitor_reg),
      .tenant_inst(tenant_inst_reg),
      .base_cpi(cap_cpi_reg),
      .miss_penalty(cap_penalty_reg),
      .readout_busy(curve_readout_busy),
      .done(curve_done),
      .umon_rd_valid(umon_rd_valid),
      .umon_rd_monitor(umon_rd_monitor),
      .umon_rd_entry(umon_rd_entry),
      .umon_rd_data(umon_rd_data),
      .mul_a(curve_mul_a),
      .mul_b(curve_mul_b),
      .mul_product(mul_product),
      .div_start(curve_div_start),
      .div_dividend(curve_div_dividend),
      .div_divisor(curve_div_divisor),
      .div_done(div_done),
      .div_quotient(div_quotient),
      .ext_curve_re(plan_curve_re),
      .ext_curve_raddr(plan_curve_raddr),
      .curve_rdata(curve_rdata),
      .ext_thr_re(plan_thr_re || score_thr_re),
      .ext_thr_raddr(plan_thr_re ? plan_thr_raddr : score_thr_raddr),
      .thr_rdata(thr_rdata)
  );

  // Steps 3 to 6
  wire [191:0] plan_baseline;
  wire [ 39:0] plan_guarantee;
  wire [ 39:0] plan_expand;
  wire [ 39:0] plan_shrink;
  wire [  7:0] plan_supplier;
  wire [  7:0] plan_thrashing;
  wire [  7:0] plan_expanded;
  wire [319:0] plan_part_alloc;
  wire [  3:0] plan_round_m;
  wire [  3:0] plan_round_n;
  wire [ 23:0] plan_position_part;
  wire [ 39:0] plan_sharing;
  wire         plan_rebuild;
  wire         plan_rebuild_wide;
  wire         plan_rebuild_done;

  bll_pctl_plan u_plan (
      .clk(clk),
      .rst_n(rst_n),
      .start(state_reg == StateCurve && curve_done),
      .abort(sub_abort),
      .tenants(tenants_reg),
      .tenant_weight(tenant_weight_reg),
      .margin(cap_margin_reg),
      .done(plan_done),
      .rebuild(plan_rebuild),
      .rebuild_wide(plan_rebuild_wide),
      .rebuild_done(plan_rebuild_done),
      .thr_re(plan_thr_re),
      .thr_raddr(plan_thr_raddr),
      .thr_rdata(thr_rdata),
      .curve_re(plan_curve_re),
      .curve_raddr(plan_curve_raddr),
      .curve_rdata(curve_rdata),
      .mul_a(plan_mul_a),
      .mul_b(plan_mul_b),
      .mul_product(mul_product),
      .div_start(plan_div_start),
      .div_dividend(plan_div_dividend),
      .div_divisor(plan_div_divisor),
      .div_done(div_done),
      .div_quotient(div_quotient),
      .baseline(plan_baseline),
      .guarantee(plan_guarantee),
      .expand(plan_expand),
      .shrink(plan_shrink),
      .supplier(plan_supplier),
      .thrashing(plan_thrashing),
      .expanded(plan_expanded),
      .part_alloc(plan_part_alloc),
      .round_m(plan_round_m),
      .round_n(plan_round_n),
      .position_part(plan_position_part),
      .sharing(plan_sharing)
  );

  // Wide set, every tenant that is not a supplier
  wire [7:0] tenant_mask = (8'd1 << tenants_reg) - 8'd1;
  wire [7:0] wide_members = tenant_mask & ~plan_supplier;
  wire wide_differs = (wide_members != plan_thrashing);
  reg [3:0] wide_count;
  integer member;
  always @(*) begin
    wide_count = 4'd0;
    for (member = 0; member < 8; member = member + 1) begin
      wide_count = wide_count + {3'd0, wide_members[member]};
    end
  end

  // Step 7
  wire [ 3:0] chosen_m;
  wire [ 3:0] chosen_n;
  wire [ 1:0] chosen_kind;
  wire [ 2:0] chosen_part;
  wire [31:0] chosen_fair;
  wire [31:0] chosen_qos;
  wire        wide_request;

  bll_pctl_score u_score (
      .clk(clk),
      .rst_n(rst_n),
      .start(state_reg == StatePlan && plan_done),
      .abort(sub_abort),
      .tenants(tenants_reg),
      .baseline(plan_baseline),
      .part_alloc(plan_part_alloc),
      .position_part(plan_position_part),
      .sharing(plan_sharing),
      .round_m(plan_round_m),
      .round_n(plan_round_n),
      .qos_limit(cap_limit_reg),
      .done(score_done),
      .wide_count(wide_count),
      .wide_differs(wide_differs),
      .wide_request(wide_request),
      .wide_ready(state_reg == StateWide && plan_rebuild_done),
      .thr_re(score_thr_re),
      .thr_raddr(score_thr_raddr),
      .thr_rdata(thr_rdata),
      .mul_a(score_mul_a),
      .mul_b(score_mul_b),
      .mul_product(mul_product),
      .div_start(score_div_start),
      .div_short(score_div_short),
      .div_dividend(score_div_dividend),
      .div_divisor(score_div_divisor),
      .div_done(div_done),
      .div_quotient(div_quotient),
      .chosen_m(chosen_m),
      .chosen_n(chosen_n),
      .chosen_kind(chosen_kind),
      .chosen_part(chosen_part),
      .fair_speedup(chosen_fair),
      .qos(chosen_qos)
  );

  // Partition rebuilds, wide before the single partitions, and the thrashing
  // set's again at the end when the chosen round uses them
  wire narrow_needed = rebuilt_reg && chosen_kind == KindPrimary && chosen_m != 4'd0;
  assign plan_rebuild = (state_reg == StateScore) &&
      (wide_request || (score_done && narrow_needed));
  assign plan_rebuild_wide = wide_request;

  // Positions of the chosen round in the partition array
  wire [23:0] single_positions = {8{chosen_part}};
  wire [23:0] wide_positions = {3'd7, 3'd6, 3'd5, 3'd4, 3'd3, 3'd2, 3'd1, 3'd0};
  wire [23:0] chosen_position_part = (chosen_kind == KindSingle) ? single_positions :
      (chosen_kind == KindWide) ? wide_positions : plan_position_part;

  // Shared arithmetic, owned by the step in progress
  wire curve_phase = (state_reg == StateCurve);
  wire plan_phase = (state_reg == StatePlan);
  bll_pctl_mul u_mul (
      .clk(clk),
      .a(curve_phase ? curve_mul_a : plan_phase ? plan_mul_a : score_mul_a),
      .b(curve_phase ? curve_mul_b : plan_phase ? plan_mul_b : score_mul_b),
      .product(mul_product)
  );

  bll_pctl_div u_div (
      .clk(clk),
      .rst_n(rst_n && !sub_abort),
      .start(curve_phase ? curve_div_start : plan_phase ? plan_div_start : score_div_start),
      .short(curve_phase || (!plan_phase && score_div_short)),
      .dividend(curve_phase ? curve_div_dividend : plan_phase ? plan_div_dividend :
                score_div_dividend),
      .divisor(curve_phase ? curve_div_divisor : plan_phase ? plan_div_divisor : score_div_divisor),
      .busy(div_busy),
      .done(div_done),
      .quotient(div_quotient)
  );

  // Update engine
  wire finish = (state_reg == StateFinish);
  wire finish_short = (state_reg == StateCheck) && (tenants_reg < 4'd4);
  wire [3:0] position;
  wire update_rejected;
  wire [3:0] round_tenants;
  wire [39:0] round_partid;
  wire [39:0] round_guarantee;
  wire [319:0] round_alloc;
  wire [3:0] round_m;
  wire [3:0] round_n;
  reg load_reg;

  bll_pctl_update u_update (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .load(load_reg),
      .stop(finish_short),
      .epoch_boundary(epoch_boundary),
      .tenants(round_tenants),
      .tenant_partid(round_partid),
      .guarantee(round_guarantee),
      .round_alloc(round_alloc),
      .round_m(round_m),
      .round_n(round_n),
      .upd_req(upd_req),
      .upd_grant(upd_grant),
      .upd_wr_valid(upd_wr_valid),
      .upd_wr_addr(upd_wr_addr),
      .upd_wr_data(upd_wr_data),
      .upd_go(upd_go),
      .commit_pending(commit_pending),
      .cfg_apply(cfg_apply),
      .position(position),
      .rejected(update_rejected)
  );

  // Registers and results
  bll_pctl_regs u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .pctl_reg_valid(pctl_reg_valid),
      .pctl_reg_write(pctl_reg_write),
      .pctl_reg_addr(pctl_reg_addr),
      .pctl_reg_wdata(pctl_reg_wdata),
      .pctl_reg_strb(pctl_reg_strb),
      .pctl_reg_rdata(pctl_reg_rdata),
      .pctl_reg_err(pctl_reg_err),
      .enable(enable),
      .enable_set(enable_set),
      .epochs(epochs),
      .margin(margin),
      .base_cpi(base_cpi),
      .miss_penalty(miss_penalty),
      .qos_limit(qos_limit),
      .decision_start(decision_start),
      .finish(finish),
      .finish_short(finish_short),
      .abort_decision(abort_decision),
      .abandon(abandon),
      .update_rejected(update_rejected),
      .cycle_count(cycle_count_reg),
      .position(position),
      .tenants(tenants_reg),
      .is_tenant(is_tenant_reg),
      .mon_tenant(mon_tenant_reg),
      .tenant_partid(tenant_partid_reg),
      .guarantee(plan_guarantee),
      .expand(plan_expand),
      .shrink(plan_shrink),
      .sharing(plan_sharing),
      .supplier(plan_supplier),
      .thrashing(plan_thrashing),
      .expanded(plan_expanded),
      .part_alloc(plan_part_alloc),
      .position_part(chosen_position_part),
      .chosen_m(chosen_m),
      .chosen_n(chosen_n),
      .chosen_fair(chosen_fair),
      .chosen_qos(chosen_qos),
      .round_tenants(round_tenants),
      .round_partid(round_partid),
      .round_guarantee(round_guarantee),
      .round_alloc(round_alloc),
      .round_m(round_m),
      .round_n(round_n)
  );

  // Decision sequence
  integer slot;
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= StateIdle;
      epoch_count_reg <= 8'd0;
      cycle_count_reg <= 32'd0;
      tenants_reg <= 4'd0;
      load_reg <= 1'b0;
      rebuilt_reg <= 1'b0;
    end else begin
      load_reg <= finish;
      cycle_count_reg <= cycle_count_reg + 32'd1;

      // epoch count
      if (enable_set) begin
        epoch_count_reg <= 8'd0;
      end else if (enable && epoch_boundary) begin
        epoch_count_reg <= decision_boundary ? 8'd0 : epoch_count_reg + 8'd1;
      end

      case (state_reg)
        StateIdle: begin
          if (decision_boundary) begin
            state_reg <= StateCapture;
            cycle_count_reg <= 32'd1;
            rebuilt_reg <= 1'b0;
          end
        end
        StateCapture: state_reg <= StateTenants;
        StateTenants: begin
          tenants_reg <= tenant_total;
          state_reg   <= StateCheck;
        end
        StateCheck: begin
          state_reg <= (tenants_reg < 4'd4) ? StateIdle : StateCurve;
        end
        StateCurve: begin
          if (curve_done) begin
            state_reg <= StatePlan;
          end
        end
        StatePlan: begin
          if (plan_done) begin
            state_reg <= StateScore;
          end
        end
        StateScore: begin
          if (wide_request) begin
            state_reg   <= StateWide;
            rebuilt_reg <= 1'b1;
          end else if (score_done) begin
            state_reg <= narrow_needed ? StateNarrow : StateFinish;
          end
        end
        StateWide: begin
          if (plan_rebuild_done) begin
            state_reg <= StateScore;
          end
        end
        StateNarrow: begin
          if (plan_rebuild_done) begin
            state_reg <= StateFinish;
          end
        end
        default: begin
          state_reg <= StateIdle;
        end
      endcase

      // abandoned decisions
      if (sub_abort) begin
        state_reg <= StateIdle;
      end
    end
  end

  // Input capture over three cycles. UMON_BIND_ACTIVE comes late from the
  // register block, so it is registered before the tenants are formed from
  // it. INST_COUNT and WEIGHT are taken in the third cycle by the registered
  // PARTIDs. They change only at an epoch boundary, which abandons the
  // decision in these cycles, so the values are those of the first cycle.
  always @(posedge clk) begin
    case (state_reg)
      StateCapture: begin
        bind_reg <= umon_bind_active;
        cap_margin_reg <= margin;
        cap_cpi_reg <= base_cpi;
        cap_penalty_reg <= miss_penalty;
        cap_limit_reg <= qos_limit;
      end
      StateTenants: begin
        is_tenant_reg <= is_tenant;
        for (slot = 0; slot < 8; slot = slot + 1) begin
          tenant_monitor_reg[slot*3+:3] <= monitor_of_tenant[slot];
          mon_tenant_reg[slot*3+:3] <= tenant_of_monitor[slot];
          tenant_partid_reg[slot*5+:5] <= bind_reg[monitor_of_tenant[slot]*6+:5];
        end
      end
      StateCheck: begin
        for (slot = 0; slot < 8; slot = slot + 1) begin
          tenant_inst_reg[slot*32+:32] <= inst_count[tenant_partid_reg[slot*5+:PARTID_W]*32+:32];
          tenant_weight_reg[slot*8+:8] <=
              (part_weight[tenant_partid_reg[slot*5+:PARTID_W]*8+:8] == 8'd0) ?
              8'd1 : part_weight[tenant_partid_reg[slot*5+:PARTID_W]*8+:8];
        end
      end
      default: begin
      end
    endcase
  end

  assign pctl_enable = enable;
  assign pctl_done   = finish || finish_short;

  wire unused_signals = &{1'b0, commit_rejected, div_busy};

endmodule
