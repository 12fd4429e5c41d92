// Controller step 6 and the sharing estimate. We size the round from the
// tenants' weights, give each position to the partition whose owner is most
// behind its weighted share, and then grant the spare sixteenths to the
// tenants one best gain per scan over the curve table.
module bll_pctl_round (
    input wire clk,
    input wire rst_n,

    input  wire        start,
    input  wire        abort,
    input  wire [ 3:0] tenants,
    input  wire [63:0] tenant_weight,
    input  wire [39:0] guarantee,
    input  wire [ 7:0] expanded,
    input  wire [ 3:0] part_count,
    input  wire [23:0] owner,
    output wire        done,

    // curve table
    output wire        curve_re,
    output wire [ 7:0] curve_raddr,
    input  wire [39:0] curve_rdata,

    // shared multiplier and divider
    output wire [31:0] mul_a,
    output wire [15:0] mul_b,
    input  wire [47:0] mul_product,
    output wire        div_start,
    output wire [63:0] div_dividend,
    output wire [31:0] div_divisor,
    input  wire        div_done,
    input  wire [31:0] div_quotient,

    // results, tenant t at [t*W +: W], position q at [q*3 +: 3]
    output wire [ 3:0] round_m,
    output wire [ 3:0] round_n,
    output wire [23:0] position_part,
    output wire [39:0] sharing
);

  localparam [3:0] StateIdle = 4'd0;
  localparam [3:0] StateWeights = 4'd1;
  localparam [3:0] StateRoundMul = 4'd2;
  localparam [3:0] StateRoundDiv = 4'd3;
  localparam [3:0] StateRoundWait = 4'd4;
  localparam [3:0] StateSlot = 4'd5;
  localparam [3:0] StateShareInit = 4'd6;
  localparam [3:0] StateShareTenant = 4'd7;
  localparam [3:0] StateShareStep = 4'd8;
  localparam [3:0] StateShareWait = 4'd9;
  localparam [3:0] StateShareApply = 4'd10;
  localparam [3:0] StateDone = 4'd11;

  `include "bll_pctl_table.vh"

  reg [3:0] state_reg;
  reg [1:0] wait_reg;
  reg [2:0] tenant_reg;
  reg [2:0] read_tenant_reg;
  reg [4:0] index_reg;
  reg [4:0] spare_reg;
  wire last_tenant = ({1'b0, tenant_reg} == tenants - 4'd1);
  wire [7:0] tenant_mask = (8'd1 << tenants) - 8'd1;

  reg [4:0] guarantee_word[0:7];
  reg [2:0] owner_word[0:7];
  integer tenant;
  always @(*) begin
    for (tenant = 0; tenant < 8; tenant = tenant + 1) begin
      guarantee_word[tenant] = guarantee[tenant*5+:5];
      owner_word[tenant] = owner[tenant*3+:3];
    end
  end

  // Round size and slot assignment
  reg [11:0] weight_sum_reg;
  reg [11:0] expanded_weight_reg;
  reg [3:0] round_m_reg;
  reg [3:0] round_n_reg;
  reg [3:0] held_reg[0:7];
  reg [2:0] position_reg[0:7];
  reg [2:0] best_part_reg;
  reg [3:0] slot_part_reg;
  wire [7:0] tenant_weight_word = tenant_weight[tenant_reg*8+:8];
  wire [7:0] weight_slot = tenant_weight[owner_word[slot_part_reg[2:0]]*8+:8];
  wire [7:0] weight_best = tenant_weight[owner_word[best_part_reg]*8+:8];
  wire [11:0] slot_score = weight_slot * {8'd0, held_reg[best_part_reg] + 4'd1};
  wire [11:0] best_score = weight_best * {8'd0, held_reg[slot_part_reg[2:0]] + 4'd1};

  // Sharing estimate
  reg [4:0] sharing_reg[0:7];
  reg [39:0] share_base_reg;
  reg [39:0] share_gain_reg;
  reg [4:0] share_step_reg;
  reg [2:0] share_tenant_reg;
  reg share_gain_valid_reg;
  reg share_base_tag_reg;
  reg share_read_tag_reg;
  reg [4:0] share_read_step_reg;
  reg [39:0] best_gain_reg;
  reg [4:0] best_step_reg;
  reg [2:0] best_tenant_reg;
  reg best_valid_reg;
  reg [6:0] guarantee_sum;
  always @(*) begin
    guarantee_sum = 7'd0;
    for (tenant = 0; tenant < 8; tenant = tenant + 1) begin
      if (tenant_mask[tenant]) begin
        guarantee_sum = guarantee_sum + {2'd0, guarantee_word[tenant]};
      end
    end
  end
  wire [4:0] share_room = 5'd16 - sharing_reg[tenant_reg];
  wire [4:0] share_limit = (share_room < spare_reg) ? share_room : spare_reg;
  wire share_issue = (state_reg == StateShareTenant && tenant_mask[tenant_reg] &&
                      sharing_reg[tenant_reg] != 5'd16) || (state_reg == StateShareStep);
  wire [44:0] gain_by_best = share_gain_reg * best_step_reg;
  wire [44:0] best_by_gain = best_gain_reg * share_step_reg;

  assign curve_re = share_issue;
  assign curve_raddr = table_addr(
      tenant_reg, sharing_reg[tenant_reg] + ((state_reg == StateShareStep) ? index_reg : 5'd0)
  );

  // Multiplier and divider operands
  assign mul_a = (state_reg == StateRoundMul) ? {20'd0, expanded_weight_reg} : 32'd0;
  assign mul_b = (state_reg == StateRoundMul) ? {11'd0, tenants, 1'b0} : 16'd0;
  assign div_start = (state_reg == StateRoundDiv);
  assign div_dividend = (state_reg == StateRoundDiv) ?
      {16'd0, mul_product + {36'd0, weight_sum_reg}} : 64'd0;
  assign div_divisor = (state_reg == StateRoundDiv) ? {19'd0, weight_sum_reg, 1'b0} : 32'd0;

  // Sequencer
  integer part;
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      state_reg <= StateIdle;
      wait_reg <= 2'd0;
      tenant_reg <= 3'd0;
      index_reg <= 5'd0;
      round_m_reg <= 4'd0;
      round_n_reg <= 4'd0;
      spare_reg <= 5'd0;
      best_valid_reg <= 1'b0;
    end else begin
      case (state_reg)
        StateIdle: begin
          if (start) begin
            state_reg <= StateWeights;
            tenant_reg <= 3'd0;
            weight_sum_reg <= 12'd0;
            expanded_weight_reg <= 12'd0;
          end
        end

        // round size
        StateWeights: begin
          weight_sum_reg <= weight_sum_reg + {4'd0, tenant_weight_word};
          if (expanded[tenant_reg]) begin
            expanded_weight_reg <= expanded_weight_reg + {4'd0, tenant_weight_word};
          end
          if (last_tenant) begin
            if (part_count == 4'd0) begin
              round_m_reg <= 4'd0;
              round_n_reg <= 4'd1;
              state_reg   <= StateShareInit;
            end else begin
              state_reg <= StateRoundMul;
              wait_reg  <= 2'd1;
            end
          end else begin
            tenant_reg <= tenant_reg + 3'd1;
          end
        end
        StateRoundMul: begin
          // hold the operands until the product is out
          wait_reg <= wait_reg - 2'd1;
          if (wait_reg == 2'd0) begin
            state_reg <= StateRoundDiv;
          end
        end
        StateRoundDiv: state_reg <= StateRoundWait;
        StateRoundWait: begin
          if (div_done) begin
            for (part = 0; part < 8; part = part + 1) begin
              held_reg[part] <= 4'd0;
            end
            index_reg <= 5'd0;
            best_part_reg <= 3'd0;
            slot_part_reg <= 4'd1;
            if (div_quotient == 32'd0) begin
              round_m_reg <= 4'd0;
              round_n_reg <= 4'd1;
              state_reg   <= StateShareInit;
            end else begin
              round_m_reg <= div_quotient[3:0];
              round_n_reg <= tenants;
              state_reg   <= StateSlot;
            end
          end
        end
        StateSlot: begin
          if (slot_part_reg >= part_count) begin
            position_reg[index_reg[2:0]] <= best_part_reg;
            held_reg[best_part_reg] <= held_reg[best_part_reg] + 4'd1;
            best_part_reg <= 3'd0;
            slot_part_reg <= 4'd1;
            index_reg <= index_reg + 5'd1;
            if (index_reg[3:0] == round_m_reg - 4'd1) begin
              state_reg <= StateShareInit;
            end
          end else begin
            if (slot_score > best_score) begin
              best_part_reg <= slot_part_reg[2:0];
            end
            slot_part_reg <= slot_part_reg + 4'd1;
          end
        end

        // sharing estimate, one grant per scan
        StateShareInit: begin
          for (part = 0; part < 8; part = part + 1) begin
            sharing_reg[part] <= guarantee_word[part];
          end
          spare_reg <= 5'd16 - guarantee_sum[4:0];
          tenant_reg <= 3'd0;
          best_valid_reg <= 1'b0;
          state_reg <= (guarantee_sum == 7'd16) ? StateDone : StateShareTenant;
        end
        StateShareTenant: begin
          index_reg <= 5'd1;
          if (share_issue) begin
            state_reg <= StateShareStep;
          end else if (last_tenant) begin
            state_reg <= StateShareWait;
            wait_reg  <= 2'd2;
          end else begin
            tenant_reg <= tenant_reg + 3'd1;
          end
        end
        StateShareStep: begin
          index_reg <= index_reg + 5'd1;
          if (index_reg == share_limit) begin
            if (last_tenant) begin
              state_reg <= StateShareWait;
              wait_reg  <= 2'd2;
            end else begin
              tenant_reg <= tenant_reg + 3'd1;
              state_reg  <= StateShareTenant;
            end
          end
        end
        StateShareWait: begin
          // the last gains are still on their way to the comparison
          wait_reg <= wait_reg - 2'd1;
          if (wait_reg == 2'd0) begin
            state_reg <= StateShareApply;
          end
        end
        StateShareApply: begin
          sharing_reg[best_tenant_reg] <= sharing_reg[best_tenant_reg] + best_step_reg;
          spare_reg <= spare_reg - best_step_reg;
          best_valid_reg <= 1'b0;
          tenant_reg <= 3'd0;
          state_reg <= (spare_reg == best_step_reg) ? StateDone : StateShareTenant;
        end
        default: begin
          state_reg <= StateIdle;
        end
      endcase

      // sharing candidates, compared as gain times step
      if (share_gain_valid_reg && (!best_valid_reg || gain_by_best > best_by_gain)) begin
        best_valid_reg  <= 1'b1;
        best_gain_reg   <= share_gain_reg;
        best_step_reg   <= share_step_reg;
        best_tenant_reg <= share_tenant_reg;
      end
    end
  end

  // Sharing answers: the base word, then one gain a cycle
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      share_read_tag_reg   <= 1'b0;
      share_gain_valid_reg <= 1'b0;
    end else begin
      share_read_tag_reg   <= share_issue;
      share_gain_valid_reg <= share_read_tag_reg && !share_base_tag_reg;
    end
    read_tenant_reg <= tenant_reg;
    share_base_tag_reg <= (state_reg == StateShareTenant);
    share_read_step_reg <= (state_reg == StateShareTenant) ? 5'd0 : index_reg;
    if (share_read_tag_reg && share_base_tag_reg) begin
      share_base_reg <= curve_rdata;
    end
    share_gain_reg   <= share_base_reg - curve_rdata;
    share_step_reg   <= share_read_step_reg;
    share_tenant_reg <= read_tenant_reg;
  end

  assign done = (state_reg == StateDone);

  // Outputs
  genvar out_tenant;
  generate
    for (out_tenant = 0; out_tenant < 8; out_tenant = out_tenant + 1) begin : g_out
      assign sharing[out_tenant*5+:5] = sharing_reg[out_tenant];
      assign position_part[out_tenant*3+:3] = position_reg[out_tenant];
    end
  endgenerate
  assign round_m = round_m_reg;
  assign round_n = round_n_reg;

endmodule
