// Controller steps 3 to 6. From the throughput table we find each tenant's
// baseline, guarantee, expand and shrink capacities, run the thrashing test
// until the set is stable and build one partition per thrashing tenant. Every
// step is a scan over the table or over a few bits per tenant, one word a
// cycle. Step 6 and the sharing estimate then run in bll_pctl_round. During
// scoring the partitions can be built again, on their own, for the wide set
// or for the thrashing set.
module bll_pctl_plan (
    input wire clk,
    input wire rst_n,

    input  wire        start,
    input  wire        abort,
    input  wire [ 3:0] tenants,
    input  wire [63:0] tenant_weight,
    input  wire [15:0] margin,
    output wire        done,

    // step 5 alone, for the wide set or the thrashing set
    input  wire rebuild,
    input  wire rebuild_wide,
    output wire rebuild_done,

    // tables
    output wire        thr_re,
    output wire [ 7:0] thr_raddr,
    input  wire [23:0] thr_rdata,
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

    // results, tenant t at [t*W +: W], partition p of tenant t at [(p*8+t)*5 +: 5]
    output wire [191:0] baseline,
    output wire [ 39:0] guarantee,
    output wire [ 39:0] expand,
    output wire [ 39:0] shrink,
    output wire [  7:0] supplier,
    output wire [  7:0] thrashing,
    output wire [  7:0] expanded,
    output wire [319:0] part_alloc,
    output wire [  3:0] round_m,
    output wire [  3:0] round_n,
    output wire [ 23:0] position_part,
    output wire [ 39:0] sharing
);

  localparam [4:0] StateIdle = 5'd0;
  localparam [4:0] StateBase = 5'd1;
  localparam [4:0] StateTop = 5'd2;
  localparam [4:0] StateScanGe = 5'd3;
  localparam [4:0] StateExpandRead = 5'd4;
  localparam [4:0] StateScanShrink = 5'd5;
  localparam [4:0] StateShrinkRead = 5'd6;
  localparam [4:0] StateSlack = 5'd7;
  localparam [4:0] StatePass = 5'd8;
  localparam [4:0] StateTestIssue = 5'd9;
  localparam [4:0] StateTestAnswer = 5'd10;
  localparam [4:0] StateTestCompare = 5'd11;
  localparam [4:0] StatePassEnd = 5'd12;
  localparam [4:0] StatePartNext = 5'd13;
  localparam [4:0] StatePartGive = 5'd14;
  localparam [4:0] StateRoundStart = 5'd15;
  localparam [4:0] StateRound = 5'd16;
  localparam [4:0] StateWait = 5'd17;
  localparam [4:0] StateRebuildDone = 5'd18;

  // Read tags
  localparam [2:0] TagNone = 3'd0;
  localparam [2:0] TagBase = 3'd1;
  localparam [2:0] TagTop = 3'd2;
  localparam [2:0] TagScanGe = 3'd3;
  localparam [2:0] TagExpand = 3'd4;
  localparam [2:0] TagShrink = 3'd5;
  localparam [2:0] TagShrinkThr = 3'd6;

  `include "bll_pctl_table.vh"

  reg [4:0] state_reg;
  reg [4:0] resume_reg;
  reg [1:0] wait_reg;
  reg [2:0] tenant_reg;
  reg [4:0] index_reg;
  wire last_tenant = ({1'b0, tenant_reg} == tenants - 4'd1);
  wire [7:0] tenant_mask = (8'd1 << tenants) - 8'd1;

  // Equal share
  reg [4:0] equal_share;
  always @(*) begin
    case (tenants)
      4'd4: equal_share = 5'd4;
      4'd5: equal_share = 5'd3;
      default: equal_share = 5'd2;
    endcase
  end

  // Per-tenant results
  reg [23:0] base_reg[0:7];
  reg [4:0] guarantee_reg[0:7];
  reg [4:0] expand_reg[0:7];
  reg [4:0] shrink_reg[0:7];
  reg [23:0] drop_reg[0:7];
  reg [23:0] slack_reg[0:7];
  reg [4:0] alloc_reg[0:7][0:7];
  reg [2:0] owner_reg[0:7];
  reg [7:0] supplier_reg;
  reg [7:0] thrash_reg;
  reg [7:0] expanded_reg;
  reg wide_reg;
  reg rebuilding_reg;

  // Step 3 scan state
  reg [23:0] top_reg;
  reg [23:0] expand_thr_reg;
  reg guarantee_found_reg;
  reg expand_found_reg;
  reg shrink_found_reg;

  // Table reads and their tags, answered in the next cycle
  reg [2:0] read_tag;
  reg [4:0] read_capacity;
  reg [2:0] tag_reg;
  reg [4:0] tag_capacity_reg;
  reg [2:0] tag_tenant_reg;
  always @(*) begin
    read_tag = TagNone;
    read_capacity = 5'd0;
    case (state_reg)
      StateBase: begin
        read_tag = TagBase;
        read_capacity = equal_share;
      end
      StateTop: begin
        read_tag = TagTop;
        read_capacity = 5'd16;
      end
      StateScanGe: begin
        read_tag = TagScanGe;
        read_capacity = index_reg;
      end
      StateExpandRead: begin
        read_tag = TagExpand;
        read_capacity = expand_reg[tenant_reg];
      end
      StateScanShrink: begin
        read_tag = TagShrink;
        read_capacity = index_reg;
      end
      StateShrinkRead: begin
        read_tag = TagShrinkThr;
        read_capacity = shrink_reg[tenant_reg];
      end
      default: begin
        read_tag = TagNone;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      tag_reg <= TagNone;
    end else begin
      tag_reg <= read_tag;
    end
    tag_capacity_reg <= read_capacity;
    tag_tenant_reg   <= tenant_reg;
  end

  // Thrashing test
  reg [3:0] part_count_reg;
  reg [6:0] fixed_sum_reg;
  reg [6:0] shrink_sum_reg;
  reg [3:0] candidates_reg;
  reg [7:0] fail_reg;
  reg [4:0] test_capacity_reg;
  reg [26:0] loss_reg;
  reg signed [31:0] gain_reg;
  reg signed [31:0] bound_reg;

  reg [6:0] fixed_sum;
  reg [6:0] shrink_sum;
  reg [3:0] candidates;
  integer tenant;
  always @(*) begin
    fixed_sum  = 7'd0;
    shrink_sum = 7'd0;
    candidates = 4'd0;
    for (tenant = 0; tenant < 8; tenant = tenant + 1) begin
      if (tenant_mask[tenant] && !thrash_reg[tenant]) begin
        fixed_sum = fixed_sum + {2'd0, guarantee_reg[tenant]};
      end
      if (thrash_reg[tenant]) begin
        shrink_sum = shrink_sum + {2'd0, shrink_reg[tenant]};
        candidates = candidates + 4'd1;
      end
    end
  end
  wire [6:0] avail = 7'd16 - fixed_sum_reg - shrink_sum_reg + {2'd0, shrink_reg[tenant_reg]};
  wire [4:0] test_capacity = ({2'd0, expand_reg[tenant_reg]} < avail) ? expand_reg[tenant_reg] :
      avail[4:0];
  wire [2:0] others = candidates_reg[2:0] - 3'd1;
  wire [23:0] drop_word = drop_reg[tenant_reg];
  wire [26:0] loss_next = (others[0] ? {3'd0, drop_word} : 27'd0) +
      (others[1] ? {2'd0, drop_word, 1'b0} : 27'd0) + (others[2] ? {1'd0, drop_word, 2'b0} : 27'd0);

  // Partitions, for the thrashing set or for every non-supplier
  wire [7:0] member = wide_reg ? (tenant_mask & ~supplier_reg) : thrash_reg;
  wire [4:0] build_end = rebuilding_reg ? StateRebuildDone : StateRoundStart;
  reg [4:0] work_reg[0:7];
  reg [4:0] spare_reg;
  reg [2:0] owner_tenant_reg;
  reg [2:0] give_tenant_reg;
  reg [3:0] give_count_reg;
  wire [4:0] give_need = (expand_reg[give_tenant_reg] > work_reg[give_tenant_reg]) ?
      expand_reg[give_tenant_reg] - work_reg[give_tenant_reg] : 5'd0;
  wire [4:0] give_take = (give_need < spare_reg) ? give_need : spare_reg;
  reg [4:0] base_alloc[0:7];
  reg [6:0] base_alloc_sum;
  always @(*) begin
    base_alloc_sum = 7'd0;
    for (tenant = 0; tenant < 8; tenant = tenant + 1) begin
      base_alloc[tenant] = !tenant_mask[tenant] ? 5'd0 :
          member[tenant] ? shrink_reg[tenant] : guarantee_reg[tenant];
      base_alloc_sum = base_alloc_sum + {2'd0, base_alloc[tenant]};
    end
  end

  // Table read ports
  assign thr_re = (read_tag != TagNone) || (state_reg == StateTestIssue);
  assign thr_raddr = table_addr(
      tenant_reg, (state_reg == StateTestIssue) ? test_capacity : read_capacity
  );

  // Step 6 and the sharing estimate
  wire [31:0] round_mul_a;
  wire [15:0] round_mul_b;
  wire [23:0] owner_bus;
  genvar owner_part;
  generate
    for (owner_part = 0; owner_part < 8; owner_part = owner_part + 1) begin : g_owner
      assign owner_bus[owner_part*3+:3] = owner_reg[owner_part];
    end
  endgenerate

  bll_pctl_round u_round (
      .clk(clk),
      .rst_n(rst_n),
      .start(state_reg == StateRoundStart),
      .abort(abort),
      .tenants(tenants),
      .tenant_weight(tenant_weight),
      .guarantee(guarantee),
      .expanded(expanded),
      .part_count(part_count_reg),
      .owner(owner_bus),
      .done(done),
      .curve_re(curve_re),
      .curve_raddr(curve_raddr),
      .curve_rdata(curve_rdata),
      .mul_a(round_mul_a),
      .mul_b(round_mul_b),
      .mul_product(mul_product),
      .div_start(div_start),
      .div_dividend(div_dividend),
      .div_divisor(div_divisor),
      .div_done(div_done),
      .div_quotient(div_quotient),
      .round_m(round_m),
      .round_n(round_n),
      .position_part(position_part),
      .sharing(sharing)
  );

  // Multiplier operands
  assign mul_a = (state_reg == StateSlack) ? {8'd0, base_reg[tenant_reg]} : round_mul_a;
  assign mul_b = (state_reg == StateSlack) ? margin : round_mul_b;

  // Sequencer
  integer part;
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      state_reg <= StateIdle;
      resume_reg <= StateIdle;
      wait_reg <= 2'd0;
      tenant_reg <= 3'd0;
      index_reg <= 5'd0;
      supplier_reg <= 8'd0;
      thrash_reg <= 8'd0;
      expanded_reg <= 8'd0;
      part_count_reg <= 4'd0;
      spare_reg <= 5'd0;
      wide_reg <= 1'b0;
      rebuilding_reg <= 1'b0;
    end else begin
      case (state_reg)
        StateIdle: begin
          if (start) begin
            state_reg <= StateBase;
            tenant_reg <= 3'd0;
            supplier_reg <= 8'd0;
            thrash_reg <= 8'd0;
            expanded_reg <= 8'd0;
            part_count_reg <= 4'd0;
            wide_reg <= 1'b0;
            rebuilding_reg <= 1'b0;
          end else if (rebuild) begin
            state_reg <= StatePartNext;
            tenant_reg <= 3'd0;
            part_count_reg <= 4'd0;
            wide_reg <= rebuild_wide;
            rebuilding_reg <= 1'b1;
          end
        end

        // step 3, one tenant at a time
        StateBase: state_reg <= StateTop;
        StateTop: begin
          state_reg <= StateScanGe;
          index_reg <= 5'd0;
        end
        StateScanGe: begin
          index_reg <= index_reg + 5'd1;
          if (index_reg == 5'd16) begin
            state_reg  <= StateWait;
            resume_reg <= StateExpandRead;
            wait_reg   <= 2'd0;
          end
        end
        StateExpandRead: begin
          state_reg <= StateScanShrink;
          index_reg <= 5'd0;
        end
        StateScanShrink: begin
          index_reg <= index_reg + 5'd1;
          if (index_reg == equal_share) begin
            state_reg  <= StateWait;
            resume_reg <= StateShrinkRead;
            wait_reg   <= 2'd0;
          end
        end
        StateShrinkRead: begin
          state_reg  <= StateWait;
          resume_reg <= StateSlack;
          wait_reg   <= 2'd0;
        end
        StateSlack: begin
          // the product of B and MARGIN is taken two cycles later
          state_reg <= StateWait;
          wait_reg <= 2'd2;
          supplier_reg[tenant_reg] <= (expand_reg[tenant_reg] == guarantee_reg[tenant_reg]);
          thrash_reg[tenant_reg] <= (expand_reg[tenant_reg] != guarantee_reg[tenant_reg]);
          if (last_tenant) begin
            resume_reg <= StatePass;
          end else begin
            resume_reg <= StateBase;
          end
        end
        StateWait: begin
          wait_reg <= wait_reg - 2'd1;
          if (wait_reg == 2'd0) begin
            state_reg <= resume_reg;
            if (resume_reg == StateBase) begin
              tenant_reg <= tenant_reg + 3'd1;
            end
          end
        end

        // step 4, passes over the candidate set
        StatePass: begin
          fixed_sum_reg <= fixed_sum;
          shrink_sum_reg <= shrink_sum;
          candidates_reg <= candidates;
          fail_reg <= 8'd0;
          tenant_reg <= 3'd0;
          if (thrash_reg == 8'd0) begin
            state_reg <= StatePartNext;
          end else begin
            state_reg <= StateTestIssue;
          end
        end
        StateTestIssue: begin
          if (!thrash_reg[tenant_reg]) begin
            if (last_tenant) begin
              state_reg <= StatePassEnd;
            end else begin
              tenant_reg <= tenant_reg + 3'd1;
            end
          end else begin
            test_capacity_reg <= test_capacity;
            loss_reg <= loss_next;
            state_reg <= StateTestAnswer;
          end
        end
        StateTestAnswer: begin
          gain_reg  <= $signed({8'd0, thr_rdata}) - $signed({8'd0, base_reg[tenant_reg]});
          bound_reg <= $signed({5'd0, loss_reg}) + $signed({8'd0, slack_reg[tenant_reg]});
          state_reg <= StateTestCompare;
        end
        StateTestCompare: begin
          if (!(gain_reg > bound_reg)) begin
            fail_reg[tenant_reg] <= 1'b1;
          end
          if (last_tenant) begin
            state_reg <= StatePassEnd;
          end else begin
            tenant_reg <= tenant_reg + 3'd1;
            state_reg  <= StateTestIssue;
          end
        end
        StatePassEnd: begin
          thrash_reg <= thrash_reg & ~fail_reg;
          if (fail_reg == 8'd0 || (thrash_reg & ~fail_reg) == 8'd0) begin
            state_reg  <= StatePartNext;
            tenant_reg <= 3'd0;
          end else begin
            state_reg <= StatePass;
          end
        end

        // step 5, one partition per thrashing tenant
        StatePartNext: begin
          if (member[tenant_reg]) begin
            for (part = 0; part < 8; part = part + 1) begin
              work_reg[part] <= base_alloc[part];
            end
            spare_reg <= 5'd16 - base_alloc_sum[4:0];
            owner_tenant_reg <= tenant_reg;
            give_tenant_reg <= tenant_reg;
            give_count_reg <= 4'd0;
            state_reg <= StatePartGive;
          end else if (last_tenant) begin
            state_reg <= build_end;
          end else begin
            tenant_reg <= tenant_reg + 3'd1;
          end
        end
        StatePartGive: begin
          if ({1'b0, give_count_reg} == {1'b0, tenants}) begin
            // the remainder goes to the partition's owner
            for (part = 0; part < 8; part = part + 1) begin
              alloc_reg[part_count_reg[2:0]][part] <= (part[2:0] == owner_tenant_reg) ?
                  work_reg[part] + spare_reg : work_reg[part];
              if (!rebuilding_reg && !supplier_reg[part] && tenant_mask[part] &&
                  ((part[2:0] == owner_tenant_reg ? work_reg[part] + spare_reg : work_reg[part]) >=
                   expand_reg[part])) begin
                expanded_reg[part] <= 1'b1;
              end
            end
            owner_reg[part_count_reg[2:0]] <= owner_tenant_reg;
            part_count_reg <= part_count_reg + 4'd1;
            state_reg <= StatePartNext;
            if (last_tenant) begin
              state_reg <= build_end;
            end else begin
              tenant_reg <= tenant_reg + 3'd1;
            end
          end else begin
            work_reg[give_tenant_reg] <= work_reg[give_tenant_reg] + give_take;
            spare_reg <= spare_reg - give_take;
            give_count_reg <= give_count_reg + 4'd1;
            give_tenant_reg <= ({1'b0, give_tenant_reg} == tenants - 4'd1) ? 3'd0 :
                give_tenant_reg + 3'd1;
          end
        end

        // step 6 and the sharing estimate
        StateRoundStart:  state_reg <= StateRound;
        StateRound: begin
          if (done) begin
            state_reg <= StateIdle;
          end
        end
        StateRebuildDone: state_reg <= StateIdle;
        default: begin
          state_reg <= StateIdle;
        end
      endcase

    end
  end

  // Step 3 answers
  always @(posedge clk) begin
    case (tag_reg)
      TagBase: base_reg[tag_tenant_reg] <= thr_rdata;
      TagTop: begin
        top_reg <= thr_rdata;
        guarantee_found_reg <= 1'b0;
        expand_found_reg <= 1'b0;
      end
      TagScanGe: begin
        if (!guarantee_found_reg && thr_rdata >= base_reg[tag_tenant_reg]) begin
          guarantee_found_reg <= 1'b1;
          guarantee_reg[tag_tenant_reg] <= tag_capacity_reg;
        end
        if (!expand_found_reg && thr_rdata == top_reg) begin
          expand_found_reg <= 1'b1;
          expand_reg[tag_tenant_reg] <= tag_capacity_reg;
        end
      end
      TagExpand: begin
        expand_thr_reg   <= thr_rdata;
        shrink_found_reg <= 1'b0;
      end
      TagShrink: begin
        if (!shrink_found_reg &&
            ({1'b0, expand_thr_reg} + {1'b0, thr_rdata} >= {base_reg[tag_tenant_reg], 1'b0})) begin
          shrink_found_reg <= 1'b1;
          shrink_reg[tag_tenant_reg] <= tag_capacity_reg;
        end
      end
      TagShrinkThr: drop_reg[tag_tenant_reg] <= base_reg[tag_tenant_reg] - thr_rdata;
      default: begin
      end
    endcase
  end

  // Slack, two cycles after the multiplier took B and MARGIN
  reg [1:0] slack_pipe_reg;
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      slack_pipe_reg <= 2'd0;
    end else begin
      slack_pipe_reg <= {slack_pipe_reg[0], state_reg == StateSlack};
    end
    if (slack_pipe_reg[1]) begin
      slack_reg[tenant_reg] <= mul_product[39:16];
    end
  end

  // Outputs
  genvar out_tenant;
  genvar out_part;
  generate
    for (out_tenant = 0; out_tenant < 8; out_tenant = out_tenant + 1) begin : g_out
      assign baseline[out_tenant*24+:24] = base_reg[out_tenant];
      assign guarantee[out_tenant*5+:5] = guarantee_reg[out_tenant];
      assign expand[out_tenant*5+:5] = expand_reg[out_tenant];
      assign shrink[out_tenant*5+:5] = shrink_reg[out_tenant];
      for (out_part = 0; out_part < 8; out_part = out_part + 1) begin : g_part
        assign part_alloc[(out_part*8+out_tenant)*5+:5] = alloc_reg[out_part][out_tenant];
      end
    end
  endgenerate
  assign rebuild_done = (state_reg == StateRebuildDone);
  assign supplier = supplier_reg;
  assign thrashing = thrash_reg;

  // Every thrashing tenant counts as expanded from step 6 on
  assign expanded = expanded_reg | thrash_reg;

  wire unused_signals = &{1'b0, test_capacity_reg, candidates_reg[3]};

endmodule
