`include "bll_defs.vh"

// Partition controller (srv). Every EPOCHS epoch boundaries it reads the
// monitors' summed snapshots and the instruction counts, and turns them into
// a round of way partitions and sharing epochs in seven steps on one shared
// multiplier and divider. The result registers are written in one cycle when
// a decision completes, and the update engine then applies the round epoch by
// epoch through the register block's shadow path and COMMIT.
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

  localparam [2:0] StateIdle = 3'd0;
  localparam [2:0] StateCapture = 3'd1;
  localparam [2:0] StateCheck = 3'd2;
  localparam [2:0] StateCurve = 3'd3;
  localparam [2:0] StatePlan = 3'd4;
  localparam [2:0] StateScore = 3'd5;
  localparam [2:0] StateFinish = 3'd6;

  // Register addresses, APB address bits [9:2]
  localparam [7:0] AddrCtrl = 8'h80;
  localparam [7:0] AddrMargin = 8'h81;
  localparam [7:0] AddrBaseCpi = 8'h82;
  localparam [7:0] AddrPenalty = 8'h83;
  localparam [7:0] AddrStatus = 8'h84;
  localparam [7:0] AddrFairSpeedup = 8'h85;
  localparam [7:0] AddrQos = 8'h86;
  localparam [7:0] AddrSchedule = 8'h87;
  localparam [7:0] AddrCycles = 8'h88;
  localparam [7:0] AddrQosLimit = 8'h89;

  function automatic [31:0] strobe_merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [3:0] strobe;
    integer lane;
    begin
      strobe_merge = old_value;
      for (lane = 0; lane < 4; lane = lane + 1) begin
        if (strobe[lane]) begin
          strobe_merge[lane*8+:8] = new_value[lane*8+:8];
        end
      end
    end
  endfunction

  // Low half of a strobed write to a 16-bit register
  function automatic [15:0] merged_low;
    input [15:0] old_value;
    begin
      merged_low = {
        pctl_reg_strb[1] ? pctl_reg_wdata[15:8] : old_value[15:8],
        pctl_reg_strb[0] ? pctl_reg_wdata[7:0] : old_value[7:0]
      };
    end
  endfunction

  // Programmable registers
  reg enable_reg;
  reg [7:0] epochs_reg;
  reg [15:0] margin_reg;
  reg [15:0] cpi_reg;
  reg [15:0] penalty_reg;
  reg [15:0] limit_reg;

  // Status and results
  reg busy_reg;
  reg valid_reg;
  reg short_reg;
  reg aborted_reg;
  reg rejected_reg;
  reg [3:0] res_tenants_reg;
  reg [15:0] decisions_reg;
  reg [31:0] fair_reg;
  reg [31:0] qos_reg;
  reg [3:0] res_m_reg;
  reg [3:0] res_n_reg;
  reg [7:0] res_thrash_reg;
  reg [7:0] res_expanded_reg;
  reg [7:0] res_supplier_reg;
  reg [31:0] cycles_reg;
  reg [7:0] res_is_tenant_reg;
  reg [2:0] res_mon_tenant_reg[0:7];
  reg [4:0] res_guarantee_reg[0:7];
  reg [4:0] res_expand_reg[0:7];
  reg [4:0] res_shrink_reg[0:7];
  reg [4:0] res_sharing_reg[0:7];
  reg [4:0] res_alloc_reg[0:7][0:7];
  reg [4:0] res_partid_reg[0:7];

  // Decision control
  reg [2:0] state_reg;
  reg [7:0] epoch_count_reg;
  reg [31:0] cycle_count_reg;

  // Captured inputs, tenant t at [t*W +: W]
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
      is_tenant[monitor] = umon_bind_active[monitor*6+5];
      for (other = 0; other < monitor; other = other + 1) begin
        if (umon_bind_active[other*6+5] &&
            umon_bind_active[other*6+:5] == umon_bind_active[monitor*6+:5]) begin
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

  // Decision triggers
  wire curve_readout_busy;
  wire write_ctrl = pctl_reg_valid && pctl_reg_write && (pctl_reg_addr == AddrCtrl);
  wire [31:0] ctrl_new = strobe_merge(
      {16'd0, epochs_reg, 7'd0, enable_reg}, pctl_reg_wdata, pctl_reg_strb
  );
  wire [7:0] epochs_target = (epochs_reg == 8'd0) ? 8'd1 : epochs_reg;
  wire decision_boundary = enable_reg && epoch_boundary &&
      (epoch_count_reg + 8'd1 >= epochs_target);
  wire in_readout = (state_reg == StateCapture) || (state_reg == StateCheck) ||
      ((state_reg == StateCurve) && curve_readout_busy);
  wire abort_decision = in_readout && epoch_boundary;
  wire abandon = !enable_reg && (state_reg != StateIdle);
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

  bll_pctl_plan u_plan (
      .clk(clk),
      .rst_n(rst_n),
      .start(state_reg == StateCurve && curve_done),
      .abort(sub_abort),
      .tenants(tenants_reg),
      .tenant_weight(tenant_weight_reg),
      .margin(cap_margin_reg),
      .done(plan_done),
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

  // Step 7
  wire [ 3:0] chosen_m;
  wire [ 3:0] chosen_n;
  wire [31:0] chosen_fair;
  wire [31:0] chosen_qos;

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
      .thr_re(score_thr_re),
      .thr_raddr(score_thr_raddr),
      .thr_rdata(thr_rdata),
      .mul_a(score_mul_a),
      .mul_b(score_mul_b),
      .mul_product(mul_product),
      .div_start(score_div_start),
      .div_dividend(score_div_dividend),
      .div_divisor(score_div_divisor),
      .div_done(div_done),
      .div_quotient(div_quotient),
      .chosen_m(chosen_m),
      .chosen_n(chosen_n),
      .fair_speedup(chosen_fair),
      .qos(chosen_qos)
  );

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
  reg [319:0] round_alloc;
  reg [39:0] res_partid_bus;
  reg [39:0] res_guarantee_bus;
  integer position_index;
  integer tenant;
  always @(*) begin
    for (tenant = 0; tenant < 8; tenant = tenant + 1) begin
      res_partid_bus[tenant*5+:5] = res_partid_reg[tenant];
      res_guarantee_bus[tenant*5+:5] = res_guarantee_reg[tenant];
      for (position_index = 0; position_index < 8; position_index = position_index + 1) begin
        round_alloc[(position_index*8+tenant)*5+:5] = res_alloc_reg[position_index][tenant];
      end
    end
  end

  reg load_reg;
  bll_pctl_update u_update (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable_reg),
      .load(load_reg),
      .stop(finish_short),
      .epoch_boundary(epoch_boundary),
      .tenants(res_tenants_reg),
      .tenant_partid(res_partid_bus),
      .guarantee(res_guarantee_bus),
      .round_alloc(round_alloc),
      .round_m(res_m_reg),
      .round_n(res_n_reg),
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

  // Decision sequence
  integer slot;
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= StateIdle;
      epoch_count_reg <= 8'd0;
      cycle_count_reg <= 32'd0;
      busy_reg <= 1'b0;
      valid_reg <= 1'b0;
      short_reg <= 1'b0;
      aborted_reg <= 1'b0;
      rejected_reg <= 1'b0;
      res_tenants_reg <= 4'd0;
      decisions_reg <= 16'd0;
      fair_reg <= 32'd0;
      qos_reg <= 32'd0;
      res_m_reg <= 4'd0;
      res_n_reg <= 4'd0;
      res_thrash_reg <= 8'd0;
      res_expanded_reg <= 8'd0;
      res_supplier_reg <= 8'd0;
      res_is_tenant_reg <= 8'd0;
      cycles_reg <= 32'd0;
      tenants_reg <= 4'd0;
      load_reg <= 1'b0;
    end else begin
      load_reg <= 1'b0;
      cycle_count_reg <= cycle_count_reg + 32'd1;

      // epoch count
      if (write_ctrl && ctrl_new[0] && !enable_reg) begin
        epoch_count_reg <= 8'd0;
      end else if (enable_reg && epoch_boundary) begin
        epoch_count_reg <= decision_boundary ? 8'd0 : epoch_count_reg + 8'd1;
      end

      case (state_reg)
        StateIdle: begin
          if (decision_boundary) begin
            state_reg <= StateCapture;
            busy_reg <= 1'b1;
            cycle_count_reg <= 32'd1;
          end
        end
        StateCapture: begin
          tenants_reg   <= tenant_total;
          is_tenant_reg <= is_tenant;
          for (slot = 0; slot < 8; slot = slot + 1) begin
            tenant_monitor_reg[slot*3+:3] <= monitor_of_tenant[slot];
            mon_tenant_reg[slot*3+:3] <= tenant_of_monitor[slot];
            tenant_partid_reg[slot*5+:5] <= umon_bind_active[monitor_of_tenant[slot]*6+:5];
            tenant_inst_reg[slot*32+:32] <=
                inst_count[umon_bind_active[monitor_of_tenant[slot]*6+:PARTID_W]*32+:32];
            tenant_weight_reg[slot*8+:8] <=
                (part_weight[umon_bind_active[monitor_of_tenant[slot]*6+:PARTID_W]*8+:8] == 8'd0) ?
                8'd1 : part_weight[umon_bind_active[monitor_of_tenant[slot]*6+:PARTID_W]*8+:8];
          end
          cap_margin_reg <= margin_reg;
          cap_cpi_reg <= cpi_reg;
          cap_penalty_reg <= penalty_reg;
          cap_limit_reg <= limit_reg;
          state_reg <= StateCheck;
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
          if (score_done) begin
            state_reg <= StateFinish;
          end
        end
        default: begin
          state_reg <= StateIdle;
        end
      endcase

      // completion, all result registers in one cycle
      if (finish || finish_short) begin
        busy_reg <= 1'b0;
        valid_reg <= 1'b1;
        short_reg <= finish_short;
        aborted_reg <= 1'b0;
        rejected_reg <= 1'b0;
        res_tenants_reg <= tenants_reg;
        decisions_reg <= decisions_reg + 16'd1;
        cycles_reg <= cycle_count_reg + 32'd1;
        res_is_tenant_reg <= finish ? is_tenant_reg : 8'd0;
        fair_reg <= finish ? chosen_fair : 32'd0;
        qos_reg <= finish ? chosen_qos : 32'd0;
        res_m_reg <= finish ? chosen_m : 4'd0;
        res_n_reg <= finish ? chosen_n : 4'd0;
        res_thrash_reg <= finish ? plan_thrashing : 8'd0;
        res_expanded_reg <= finish ? plan_expanded : 8'd0;
        res_supplier_reg <= finish ? plan_supplier : 8'd0;
        load_reg <= finish;
      end
      if (update_rejected) begin
        rejected_reg <= 1'b1;
      end

      // abandoned decisions
      if (abort_decision) begin
        state_reg <= StateIdle;
        busy_reg <= 1'b0;
        aborted_reg <= 1'b1;
      end
      if (abandon) begin
        state_reg <= StateIdle;
        busy_reg  <= 1'b0;
      end
    end
  end

  // Tenant-indexed results
  always @(posedge clk) begin
    if (finish) begin
      for (slot = 0; slot < 8; slot = slot + 1) begin
        res_mon_tenant_reg[slot] <= mon_tenant_reg[slot*3+:3];
        res_partid_reg[slot] <= tenant_partid_reg[slot*5+:5];
        res_guarantee_reg[slot] <= plan_guarantee[slot*5+:5];
        res_expand_reg[slot] <= plan_expand[slot*5+:5];
        res_shrink_reg[slot] <= plan_shrink[slot*5+:5];
        res_sharing_reg[slot] <= plan_sharing[slot*5+:5];
        for (position_index = 0; position_index < 8; position_index = position_index + 1) begin
          res_alloc_reg[position_index][slot] <= plan_part_alloc[
              ({2'd0, plan_position_part[position_index*3+:3]}*5'd8+slot[4:0])*5+:5];
        end
      end
    end
  end

  // Register writes
  wire reg_write = pctl_reg_valid && pctl_reg_write;
  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg <= 1'b0;
      epochs_reg <= 8'd16;
      margin_reg <= 16'h0CCD;
      cpi_reg <= 16'h0100;
      penalty_reg <= 16'd200;
      limit_reg <= 16'h0CCC;
    end else if (reg_write) begin
      case (pctl_reg_addr)
        AddrCtrl: begin
          enable_reg <= ctrl_new[0];
          epochs_reg <= ctrl_new[15:8];
        end
        AddrMargin:   margin_reg <= merged_low(margin_reg);
        AddrBaseCpi:  cpi_reg <= merged_low(cpi_reg);
        AddrPenalty:  penalty_reg <= merged_low(penalty_reg);
        AddrQosLimit: limit_reg <= merged_low(limit_reg);
        default: begin
        end
      endcase
    end
  end

  // Register reads
  wire [2:0] read_monitor = pctl_reg_addr[2:0];
  wire [2:0] read_position = pctl_reg_addr[5:3];
  wire [2:0] read_tenant = res_mon_tenant_reg[read_monitor];
  wire read_is_tenant = res_is_tenant_reg[read_monitor];
  reg [7:0] thrash_by_monitor;
  reg [7:0] expanded_by_monitor;
  always @(*) begin
    for (monitor = 0; monitor < 8; monitor = monitor + 1) begin
      thrash_by_monitor[monitor] = res_is_tenant_reg[monitor] &&
          res_thrash_reg[res_mon_tenant_reg[monitor]];
      expanded_by_monitor[monitor] = res_is_tenant_reg[monitor] &&
          res_expanded_reg[res_mon_tenant_reg[monitor]];
    end
  end

  reg [31:0] read_value;
  reg read_error;
  always @(*) begin
    read_value = 32'd0;
    read_error = 1'b0;
    if (pctl_reg_addr[7:3] == 5'b10010) begin
      if (read_is_tenant) begin
        read_value = {
          6'd0,
          res_supplier_reg[read_tenant],
          1'b1,
          3'd0,
          res_shrink_reg[read_tenant],
          3'd0,
          res_expand_reg[read_tenant],
          3'd0,
          res_guarantee_reg[read_tenant]
        };
      end
      read_error = pctl_reg_write;
    end else if (pctl_reg_addr[7:6] == 2'b11) begin
      if (read_is_tenant && {1'b0, read_position} < res_n_reg) begin
        if ({1'b0, read_position} < res_m_reg) begin
          read_value = {27'd0, res_alloc_reg[read_position][read_tenant]};
        end else begin
          read_value = {23'd0, 1'b1, 3'd0, res_sharing_reg[read_tenant]};
        end
      end
      read_error = pctl_reg_write;
    end else begin
      case (pctl_reg_addr)
        AddrCtrl: read_value = {16'd0, epochs_reg, 7'd0, enable_reg};
        AddrMargin: read_value = {16'd0, margin_reg};
        AddrBaseCpi: read_value = {16'd0, cpi_reg};
        AddrPenalty: read_value = {16'd0, penalty_reg};
        AddrStatus: begin
          read_value = {
            decisions_reg,
            4'd0,
            res_tenants_reg,
            3'd0,
            rejected_reg,
            aborted_reg,
            short_reg,
            valid_reg,
            busy_reg
          };
          read_error = pctl_reg_write;
        end
        AddrFairSpeedup: begin
          read_value = fair_reg;
          read_error = pctl_reg_write;
        end
        AddrQos: begin
          read_value = qos_reg;
          read_error = pctl_reg_write;
        end
        AddrSchedule: begin
          read_value = {
            thrash_by_monitor, expanded_by_monitor, 4'd0, position, res_n_reg, res_m_reg
          };
          read_error = pctl_reg_write;
        end
        AddrCycles: begin
          read_value = cycles_reg;
          read_error = pctl_reg_write;
        end
        AddrQosLimit: read_value = {16'd0, limit_reg};
        default: read_error = 1'b1;
      endcase
    end
  end

  reg [31:0] rdata_reg;
  reg err_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      rdata_reg <= 32'd0;
      err_reg   <= 1'b0;
    end else begin
      rdata_reg <= (pctl_reg_valid && !pctl_reg_write && !read_error) ? read_value : 32'd0;
      err_reg   <= pctl_reg_valid && read_error;
    end
  end

  assign pctl_reg_rdata = rdata_reg;
  assign pctl_reg_err = err_reg;
  assign pctl_enable = enable_reg;
  assign pctl_done = finish || finish_short;

  wire unused_signals = &{
    1'b0, commit_rejected, div_busy, is_tenant_reg, ctrl_new[31:16], ctrl_new[7:1]
  };

endmodule
