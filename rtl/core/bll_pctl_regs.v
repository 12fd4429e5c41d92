// Controller registers. The programmable fields are written from the register
// port, and the status and result fields follow the decision sequencer: every
// result is loaded in the cycle a decision completes. A read is answered in
// the next cycle. The loaded round is also the schedule the update engine
// applies.
module bll_pctl_regs (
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

    // programmable fields
    output wire        enable,
    output wire        enable_set,
    output wire [ 7:0] epochs,
    output wire [15:0] margin,
    output wire [15:0] base_cpi,
    output wire [15:0] miss_penalty,
    output wire [15:0] qos_limit,

    // decision events
    input wire        decision_start,
    input wire        finish,
    input wire        finish_short,
    input wire        abort_decision,
    input wire        abandon,
    input wire        update_rejected,
    input wire [31:0] cycle_count,
    input wire [ 3:0] position,

    // results, tenant t at [t*W +: W], partition p of tenant t at [(p*8+t)*5 +: 5]
    input wire [  3:0] tenants,
    input wire [  7:0] is_tenant,
    input wire [ 23:0] mon_tenant,
    input wire [ 39:0] tenant_partid,
    input wire [ 39:0] guarantee,
    input wire [ 39:0] expand,
    input wire [ 39:0] shrink,
    input wire [ 39:0] sharing,
    input wire [  7:0] supplier,
    input wire [  7:0] thrashing,
    input wire [  7:0] expanded,
    input wire [319:0] part_alloc,
    input wire [ 23:0] position_part,
    input wire [  3:0] chosen_m,
    input wire [  3:0] chosen_n,
    input wire [ 31:0] chosen_fair,
    input wire [ 31:0] chosen_qos,

    // round in force, position q of tenant t at [(q*8+t)*5 +: 5]
    output wire [  3:0] round_tenants,
    output wire [ 39:0] round_partid,
    output wire [ 39:0] round_guarantee,
    output wire [319:0] round_alloc,
    output wire [  3:0] round_m,
    output wire [  3:0] round_n
);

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

  `include "bll_strobe_merge.vh"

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

  wire reg_write = pctl_reg_valid && pctl_reg_write;
  wire [31:0] ctrl_new = strobe_merge(
      {16'd0, epochs_reg, 7'd0, enable_reg}, pctl_reg_wdata, pctl_reg_strb
  );
  assign enable_set = reg_write && (pctl_reg_addr == AddrCtrl) && ctrl_new[0] && !enable_reg;

  // Register writes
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

  // Status, and the results of a completed decision in one cycle
  always @(posedge clk) begin
    if (!rst_n) begin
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
    end else begin
      if (decision_start) begin
        busy_reg <= 1'b1;
      end
      if (finish || finish_short) begin
        busy_reg <= 1'b0;
        valid_reg <= 1'b1;
        short_reg <= finish_short;
        aborted_reg <= 1'b0;
        rejected_reg <= 1'b0;
        res_tenants_reg <= tenants;
        decisions_reg <= decisions_reg + 16'd1;
        cycles_reg <= cycle_count + 32'd1;
        res_is_tenant_reg <= finish ? is_tenant : 8'd0;
        fair_reg <= finish ? chosen_fair : 32'd0;
        qos_reg <= finish ? chosen_qos : 32'd0;
        res_m_reg <= finish ? chosen_m : 4'd0;
        res_n_reg <= finish ? chosen_n : 4'd0;
        res_thrash_reg <= finish ? thrashing : 8'd0;
        res_expanded_reg <= finish ? expanded : 8'd0;
        res_supplier_reg <= finish ? supplier : 8'd0;
      end
      if (update_rejected) begin
        rejected_reg <= 1'b1;
      end
      if (abort_decision) begin
        busy_reg <= 1'b0;
        aborted_reg <= 1'b1;
      end
      if (abandon) begin
        busy_reg <= 1'b0;
      end
    end
  end

  // Tenant-indexed results
  integer slot;
  integer position_index;
  always @(posedge clk) begin
    if (finish) begin
      for (slot = 0; slot < 8; slot = slot + 1) begin
        res_mon_tenant_reg[slot] <= mon_tenant[slot*3+:3];
        res_partid_reg[slot] <= tenant_partid[slot*5+:5];
        res_guarantee_reg[slot] <= guarantee[slot*5+:5];
        res_expand_reg[slot] <= expand[slot*5+:5];
        res_shrink_reg[slot] <= shrink[slot*5+:5];
        res_sharing_reg[slot] <= sharing[slot*5+:5];
        for (position_index = 0; position_index < 8; position_index = position_index + 1) begin
          res_alloc_reg[position_index][slot] <= part_alloc[
              ({2'd0, position_part[position_index*3+:3]}*5'd8+slot[4:0])*5+:5];
        end
      end
    end
  end

  // Register reads
  wire [2:0] read_monitor = pctl_reg_addr[2:0];
  wire [2:0] read_position = pctl_reg_addr[5:3];
  wire [2:0] read_tenant = res_mon_tenant_reg[read_monitor];
  wire read_is_tenant = res_is_tenant_reg[read_monitor];
  reg [7:0] thrash_by_monitor;
  reg [7:0] expanded_by_monitor;
  integer monitor;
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
  assign enable = enable_reg;
  assign epochs = epochs_reg;
  assign margin = margin_reg;
  assign base_cpi = cpi_reg;
  assign miss_penalty = penalty_reg;
  assign qos_limit = limit_reg;

  // Round in force
  genvar out_tenant;
  genvar out_position;
  generate
    for (out_tenant = 0; out_tenant < 8; out_tenant = out_tenant + 1) begin : g_round
      assign round_partid[out_tenant*5+:5] = res_partid_reg[out_tenant];
      assign round_guarantee[out_tenant*5+:5] = res_guarantee_reg[out_tenant];
      for (out_position = 0; out_position < 8; out_position = out_position + 1) begin : g_position
        assign round_alloc[(out_position*8+out_tenant)*5+:5] =
            res_alloc_reg[out_position][out_tenant];
      end
    end
  endgenerate
  assign round_tenants = res_tenants_reg;
  assign round_m = res_m_reg;
  assign round_n = res_n_reg;

  wire unused_signals = &{1'b0, ctrl_new[31:16], ctrl_new[7:1]};

endmodule
