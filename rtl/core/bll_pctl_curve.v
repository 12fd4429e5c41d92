`include "bll_defs.vh"

// Controller steps 1 and 2. We read each tenant's monitor entries from 16
// down to 0, sum the slices' answers and build misses(k) as a running suffix
// sum into the curve RAM. Then, tenant by tenant, each C(k) is formed with the
// shared multiplier and turned into thr(k) by one division into the
// throughput RAM. Both RAMs hold one word per tenant and capacity at
// t * 17 + k, and other steps read them through the ext_* ports.
module bll_pctl_curve #(
    parameter integer NUM_SLICES  = 8,
    parameter integer UMON_RD_LAT = `BLL_UMON_RD_LAT
) (
    input wire clk,
    input wire rst_n,

    input  wire         start,
    input  wire         abort,
    input  wire [  3:0] tenants,
    input  wire [ 23:0] tenant_monitor,
    input  wire [255:0] tenant_inst,
    input  wire [ 15:0] base_cpi,
    input  wire [ 15:0] miss_penalty,
    output wire         readout_busy,
    output wire         done,

    // monitor read-out
    output wire                     umon_rd_valid,
    output wire [              2:0] umon_rd_monitor,
    output wire [              4:0] umon_rd_entry,
    input  wire [NUM_SLICES*32-1:0] umon_rd_data,

    // shared multiplier and divider
    output wire [31:0] mul_a,
    output wire [15:0] mul_b,
    input  wire [47:0] mul_product,
    output wire        div_start,
    output wire [63:0] div_dividend,
    output wire [31:0] div_divisor,
    input  wire        div_done,
    input  wire [31:0] div_quotient,

    // table reads for the later steps
    input  wire        ext_curve_re,
    input  wire [ 7:0] ext_curve_raddr,
    output wire [39:0] curve_rdata,
    input  wire        ext_thr_re,
    input  wire [ 7:0] ext_thr_raddr,
    output wire [23:0] thr_rdata
);

  localparam integer TableDepth = 8 * 17;
  localparam integer Drain = UMON_RD_LAT + 5;

  localparam [3:0] StateIdle = 4'd0;
  localparam [3:0] StateRead = 4'd1;
  localparam [3:0] StateDrain = 4'd2;
  localparam [3:0] StateInst = 4'd3;
  localparam [3:0] StateCycles = 4'd4;
  localparam [3:0] StateCyclesWait = 4'd5;
  localparam [3:0] StateShift = 4'd6;
  localparam [3:0] StateDivStart = 4'd7;
  localparam [3:0] StateDivWait = 4'd8;
  localparam [3:0] StateDone = 4'd9;

  `include "bll_pctl_table.vh"

  reg [3:0] state_reg;
  reg [2:0] tenant_reg;
  reg [4:0] entry_reg;
  reg [3:0] wait_reg;
  reg zero_pass_reg;

  // Read-out requests, entries 16 down to 0 for each tenant
  wire last_tenant = ({1'b0, tenant_reg} == tenants - 4'd1);
  assign umon_rd_valid   = (state_reg == StateRead);
  assign umon_rd_monitor = tenant_monitor[tenant_reg*3+:3];
  assign umon_rd_entry   = entry_reg;

  // Answer tags, delayed to match the slices' latency
  reg [  UMON_RD_LAT-1:0] tag_valid_reg;
  reg [UMON_RD_LAT*8-1:0] tag_reg;
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      tag_valid_reg <= {UMON_RD_LAT{1'b0}};
    end else begin
      tag_valid_reg <= (tag_valid_reg << 1) | {{(UMON_RD_LAT - 1) {1'b0}}, umon_rd_valid};
    end
  end
  always @(posedge clk) begin
    tag_reg <= (tag_reg << 8) | {{(UMON_RD_LAT * 8 - 8) {1'b0}}, tenant_reg, entry_reg};
  end
  wire answer_valid = tag_valid_reg[UMON_RD_LAT-1];
  wire [7:0] answer_tag = tag_reg[(UMON_RD_LAT-1)*8+:8];

  // Adder tree over the slices. The answers arrive late in the cycle from
  // the slices, so they are registered before the first add.
  reg [31:0] slice_word_reg[0:7];
  reg [32:0] level1_reg[0:3];
  reg [33:0] level2_reg[0:1];
  reg [34:0] level3_reg;
  reg [3:0] level_valid_reg;
  reg [7:0] level_tag_reg[0:3];
  integer slice;
  always @(posedge clk) begin
    for (slice = 0; slice < 8; slice = slice + 1) begin
      slice_word_reg[slice] <= (slice < NUM_SLICES) ? umon_rd_data[slice*32+:32] : 32'd0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      level_valid_reg <= 4'd0;
    end else begin
      level_valid_reg <= {level_valid_reg[2:0], answer_valid};
    end
  end

  always @(posedge clk) begin
    level1_reg[0] <= {1'b0, slice_word_reg[0]} + {1'b0, slice_word_reg[1]};
    level1_reg[1] <= {1'b0, slice_word_reg[2]} + {1'b0, slice_word_reg[3]};
    level1_reg[2] <= {1'b0, slice_word_reg[4]} + {1'b0, slice_word_reg[5]};
    level1_reg[3] <= {1'b0, slice_word_reg[6]} + {1'b0, slice_word_reg[7]};
    level2_reg[0] <= {1'b0, level1_reg[0]} + {1'b0, level1_reg[1]};
    level2_reg[1] <= {1'b0, level1_reg[2]} + {1'b0, level1_reg[3]};
    level3_reg <= {1'b0, level2_reg[0]} + {1'b0, level2_reg[1]};
    level_tag_reg[0] <= answer_tag;
    level_tag_reg[1] <= level_tag_reg[0];
    level_tag_reg[2] <= level_tag_reg[1];
    level_tag_reg[3] <= level_tag_reg[2];
  end

  // Running suffix sum, misses(16) first
  reg [39:0] running_reg;
  wire [2:0] sum_tenant = level_tag_reg[3][7:5];
  wire [4:0] sum_entry = level_tag_reg[3][4:0];
  wire [39:0] running_next = (sum_entry == 5'd16) ? {5'd0, level3_reg} :
      running_reg + {5'd0, level3_reg};
  always @(posedge clk) begin
    if (level_valid_reg[3]) begin
      running_reg <= running_next;
    end
  end

  // Cycle estimate pipeline: read misses(k), multiply, add in two halves
  reg [47:0] inst_cycles_reg;
  reg [4:0] cycle_valid_reg;
  reg [24:0] low_sum_reg;
  reg [23:0] product_high_reg;
  reg [55:0] cycles_reg;
  reg [4:0] shift_reg;
  reg [55:0] numerator_reg;
  reg [31:0] divisor_reg;

  wire [31:0] tenant_inst_word = tenant_inst[tenant_reg*32+:32];
  wire [39:0] curve_word;
  wire [31:0] clipped_misses = (|curve_word[39:32]) ? 32'hFFFF_FFFF : curve_word[31:0];
  wire issue_cycles = (state_reg == StateCycles);
  wire [24:0] high_sum = {15'd0, inst_cycles_reg[47:38]} + {1'b0, product_high_reg} +
      {24'd0, low_sum_reg[24]};
  wire [62:0] cycles_full = {high_sum, low_sum_reg[23:0], inst_cycles_reg[13:0]};

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      cycle_valid_reg <= 5'd0;
    end else begin
      cycle_valid_reg <= {cycle_valid_reg[3:0], issue_cycles};
    end
  end

  always @(posedge clk) begin
    if (cycle_valid_reg[2]) begin
      low_sum_reg <= {1'b0, inst_cycles_reg[37:14]} + {1'b0, mul_product[23:0]};
      product_high_reg <= mul_product[47:24];
    end
    if (cycle_valid_reg[3]) begin
      cycles_reg <= (|cycles_full[62:56]) ? {56{1'b1}} : cycles_full[55:0];
    end
  end

  // Common shift from C(0)
  reg [5:0] bit_length;
  integer bit_index;
  always @(*) begin
    bit_length = 6'd0;
    for (bit_index = 0; bit_index < 56; bit_index = bit_index + 1) begin
      if (cycles_reg[bit_index]) begin
        bit_length = bit_index[5:0] + 6'd1;
      end
    end
  end
  wire [ 5:0] shift_next = (bit_length > 6'd32) ? bit_length - 6'd32 : 6'd0;
  wire [55:0] shifted_cycles = cycles_reg >> shift_reg;

  // Multiplier operands
  assign mul_a = (state_reg == StateInst) ? tenant_inst_word : clipped_misses;
  assign mul_b = (state_reg == StateInst) ? base_cpi : miss_penalty;

  // Sequencer
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      state_reg <= StateIdle;
      tenant_reg <= 3'd0;
      entry_reg <= 5'd0;
      wait_reg <= 4'd0;
      zero_pass_reg <= 1'b0;
    end else begin
      case (state_reg)
        StateIdle: begin
          if (start) begin
            state_reg  <= StateRead;
            tenant_reg <= 3'd0;
            entry_reg  <= 5'd16;
          end
        end
        StateRead: begin
          if (entry_reg != 5'd0) begin
            entry_reg <= entry_reg - 5'd1;
          end else if (!last_tenant) begin
            tenant_reg <= tenant_reg + 3'd1;
            entry_reg  <= 5'd16;
          end else begin
            state_reg <= StateDrain;
            wait_reg  <= Drain[3:0];
          end
        end
        StateDrain: begin
          wait_reg <= wait_reg - 4'd1;
          if (wait_reg == 4'd0) begin
            state_reg  <= StateInst;
            tenant_reg <= 3'd0;
          end
        end
        StateInst: begin
          // the product of I and CPI is taken two cycles later
          state_reg <= StateCycles;
          entry_reg <= 5'd0;
          zero_pass_reg <= 1'b1;
        end
        StateCycles: begin
          state_reg <= StateCyclesWait;
        end
        StateCyclesWait: begin
          if (cycle_valid_reg[4]) begin
            state_reg <= zero_pass_reg ? StateShift : StateDivStart;
          end
        end
        StateShift: begin
          state_reg <= StateCycles;
          zero_pass_reg <= 1'b0;
        end
        StateDivStart: begin
          state_reg <= StateDivWait;
        end
        StateDivWait: begin
          if (div_done) begin
            if (entry_reg != 5'd16) begin
              entry_reg <= entry_reg + 5'd1;
              state_reg <= StateCycles;
            end else if (!last_tenant) begin
              tenant_reg <= tenant_reg + 3'd1;
              state_reg  <= StateInst;
            end else begin
              state_reg <= StateDone;
            end
          end
        end
        default: begin
          state_reg <= StateIdle;
        end
      endcase
    end
  end

  // Per-tenant operands
  reg [1:0] inst_wait_reg;
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      inst_wait_reg <= 2'd0;
    end else begin
      inst_wait_reg <= {inst_wait_reg[0], state_reg == StateInst};
    end
    if (inst_wait_reg[1]) begin
      inst_cycles_reg <= mul_product;
    end
    if (state_reg == StateShift) begin
      shift_reg <= shift_next[4:0];
      numerator_reg <= {24'd0, tenant_inst_word} << (5'd24 - shift_next[4:0]);
    end
    if (state_reg == StateCyclesWait && cycle_valid_reg[4]) begin
      divisor_reg <= shifted_cycles[31:0];
    end
  end

  assign div_start = (state_reg == StateDivStart);
  assign div_dividend = (state_reg == StateDivStart) ? {8'd0, numerator_reg} : 64'd0;
  assign div_divisor = (state_reg == StateDivStart) ? divisor_reg : 32'd0;

  // Curve RAM, written by the read-out
  wire own_curve_re = issue_cycles;
  bll_ram_1r1w #(
      .DEPTH(TableDepth),
      .WIDTH(40)
  ) u_curve_ram (
      .clk(clk),
      .we(level_valid_reg[3]),
      .waddr(table_addr(sum_tenant, sum_entry)),
      .wdata(running_next),
      .re(own_curve_re || ext_curve_re),
      .raddr(own_curve_re ? table_addr(tenant_reg, entry_reg) : ext_curve_raddr),
      .rdata(curve_word)
  );
  assign curve_rdata = curve_word;

  // Throughput RAM
  wire thr_we = (state_reg == StateDivWait) && div_done;
  wire [23:0] thr_word = (|div_quotient[31:24]) ? 24'hFF_FFFF : div_quotient[23:0];
  bll_ram_1r1w #(
      .DEPTH(TableDepth),
      .WIDTH(24)
  ) u_thr_ram (
      .clk(clk),
      .we(thr_we),
      .waddr(table_addr(tenant_reg, entry_reg)),
      .wdata(thr_word),
      .re(ext_thr_re),
      .raddr(ext_thr_raddr),
      .rdata(thr_rdata)
  );

  assign readout_busy = (state_reg == StateRead) || (state_reg == StateDrain);
  assign done = (state_reg == StateDone);

  wire unused_signals = &{1'b0, shifted_cycles[55:32], shift_next[5]};

endmodule
