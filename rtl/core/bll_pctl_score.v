// Controller step 7. We score the candidate rounds in three groups: the
// primary round with its partitions held against more or less sharing and
// sharing alone, then each wide partition alone with three sharing epochs,
// then the wide partitions in rotation. Before each group every tenant's
// throughput summed over the group's partitioned positions and its throughput
// at the sharing estimate are read, so a candidate costs two divisions per
// tenant and one for the fair speedup. The first round with the best fair
// speedup among those that meet the QoS limit is kept, and sharing alone
// always meets it.
module bll_pctl_score (
    input wire clk,
    input wire rst_n,

    input  wire         start,
    input  wire         abort,
    input  wire [  3:0] tenants,
    input  wire [191:0] baseline,
    input  wire [319:0] part_alloc,
    input  wire [ 23:0] position_part,
    input  wire [ 39:0] sharing,
    input  wire [  3:0] round_m,
    input  wire [  3:0] round_n,
    input  wire [ 15:0] qos_limit,
    output wire         done,

    // wide partitions, which the plan builds over the array on request
    input  wire [3:0] wide_count,
    input  wire       wide_differs,
    output wire       wide_request,
    input  wire       wide_ready,

    // throughput table
    output wire        thr_re,
    output wire [ 7:0] thr_raddr,
    input  wire [23:0] thr_rdata,

    // shared multiplier and divider
    output wire [31:0] mul_a,
    output wire [15:0] mul_b,
    input  wire [47:0] mul_product,
    output wire        div_start,
    output wire        div_short,
    output wire [63:0] div_dividend,
    output wire [31:0] div_divisor,
    input  wire        div_done,
    input  wire [31:0] div_quotient,

    // chosen round
    output wire [ 3:0] chosen_m,
    output wire [ 3:0] chosen_n,
    output wire [ 1:0] chosen_kind,
    output wire [ 2:0] chosen_part,
    output wire [31:0] fair_speedup,
    output wire [31:0] qos
);

  localparam [3:0] StateIdle = 4'd0;
  localparam [3:0] StateRead = 4'd1;
  localparam [3:0] StateReadEnd = 4'd2;
  localparam [3:0] StateCandidate = 4'd3;
  localparam [3:0] StateSharedMul = 4'd4;
  localparam [3:0] StateLengthMul = 4'd5;
  localparam [3:0] StateSum = 4'd6;
  localparam [3:0] StateLength = 4'd7;
  localparam [3:0] StateSpeedup = 4'd8;
  localparam [3:0] StateSpeedupWait = 4'd9;
  localparam [3:0] StateRecip = 4'd10;
  localparam [3:0] StateRecipWait = 4'd11;
  localparam [3:0] StateFair = 4'd12;
  localparam [3:0] StateFairWait = 4'd13;
  localparam [3:0] StateWideWait = 4'd14;
  localparam [3:0] StateDone = 4'd15;

  // Candidate groups, also the kind of the chosen round
  localparam [1:0] GroupPrimary = 2'd0;
  localparam [1:0] GroupSingle = 2'd1;
  localparam [1:0] GroupWide = 2'd2;

  localparam [31:0] Unity = 32'h0001_0000;

  `include "bll_pctl_table.vh"

  reg [3:0] state_reg;
  reg [2:0] tenant_reg;
  reg [3:0] index_reg;
  reg [1:0] group_reg;
  reg [2:0] single_reg;
  wire last_tenant = ({1'b0, tenant_reg} == tenants - 4'd1);

  // Positions of the group's round
  reg [3:0] read_count;
  reg [2:0] read_part;
  always @(*) begin
    case (group_reg)
      GroupPrimary: begin
        read_count = round_m;
        read_part  = position_part[index_reg[2:0]*3+:3];
      end
      GroupSingle: begin
        read_count = 4'd1;
        read_part  = single_reg;
      end
      default: begin
        read_count = wide_count;
        read_part  = index_reg[2:0];
      end
    endcase
  end

  // Summed partition throughput and sharing throughput per tenant
  reg [26:0] part_sum_reg[0:7];
  reg [23:0] shared_thr_reg[0:7];
  reg read_valid_reg;
  reg read_shared_reg;
  reg read_first_reg;
  reg [2:0] read_tenant_reg;

  wire [4:0] read_alloc = part_alloc[({2'd0, read_part}*5'd8+{2'd0, tenant_reg})*5+:5];
  wire reading_shared = (index_reg == read_count);
  wire [4:0] read_capacity = reading_shared ? sharing[tenant_reg*5+:5] : read_alloc;

  assign thr_re = (state_reg == StateRead);
  assign thr_raddr = table_addr(tenant_reg, read_capacity);

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      read_valid_reg <= 1'b0;
    end else begin
      read_valid_reg <= (state_reg == StateRead);
    end
    read_shared_reg <= reading_shared;
    read_first_reg  <= (index_reg == 4'd0);
    read_tenant_reg <= tenant_reg;
    if (read_valid_reg) begin
      if (read_shared_reg) begin
        shared_thr_reg[read_tenant_reg] <= thr_rdata;
      end
      if (!read_shared_reg || read_first_reg) begin
        part_sum_reg[read_tenant_reg] <= (read_first_reg ? 27'd0 : part_sum_reg[read_tenant_reg]) +
            (read_shared_reg ? 27'd0 : {3'd0, thr_rdata});
      end
    end
  end

  // Candidate within the group
  reg [1:0] candidate_reg;
  reg [3:0] cand_m_reg;
  reg [3:0] cand_shared_reg;
  wire [3:0] cand_length = cand_m_reg + cand_shared_reg;
  wire [3:0] primary_rest = 4'd8 - round_m;
  wire [3:0] primary_longer = (round_m < primary_rest) ? round_m : primary_rest;
  wire [3:0] wide_rest = 4'd8 - wide_count;
  wire [3:0] wide_longer = (wide_count < wide_rest) ? wide_count : wide_rest;

  // Per-tenant speedup
  reg [27:0] sum_reg;
  reg [31:0] length_base_reg;
  reg [23:0] speedup_reg;
  reg [34:0] recip_sum_reg;
  reg signed [31:0] qos_sum_reg;
  wire [23:0] tenant_base = baseline[tenant_reg*24+:24];
  wire [23:0] speedup_next = (|div_quotient[31:24]) ? 24'hFF_FFFF : div_quotient[23:0];
  wire signed [31:0] slowdown = (speedup_reg < Unity[23:0]) ? $signed(
      {8'd0, speedup_reg}
  ) - $signed(
      Unity
  ) : 32'sd0;
  wire [31:0] recip_total = (|recip_sum_reg[34:32]) ? 32'hFFFF_FFFF : recip_sum_reg[31:0];

  // Best round so far
  reg best_valid_reg;
  reg [31:0] best_fair_reg;
  reg [31:0] best_qos_reg;
  reg [3:0] best_m_reg;
  reg [3:0] best_n_reg;
  reg [1:0] best_kind_reg;
  reg [2:0] best_part_reg;
  wire qualifies = (qos_sum_reg >= -$signed({16'd0, qos_limit}));

  assign mul_a = (state_reg == StateSharedMul) ? {8'd0, shared_thr_reg[tenant_reg]} :
      (state_reg == StateLengthMul) ? {8'd0, tenant_base} : 32'd0;
  assign mul_b = (state_reg == StateSharedMul) ? {12'd0, cand_shared_reg} :
      (state_reg == StateLengthMul) ? {12'd0, cand_length} : 16'd0;

  assign div_start = (state_reg == StateSpeedup && tenant_base != 24'd0) ||
      (state_reg == StateRecip) || (state_reg == StateFair);
  assign div_short = (state_reg == StateSpeedup);
  assign div_dividend = (state_reg == StateSpeedup) ? {20'd0, sum_reg, 16'd0} :
      (state_reg == StateRecip) ? 64'h0000_0001_0000_0000 :
      (state_reg == StateFair) ? {28'd0, tenants, 32'd0} : 64'd0;
  assign div_divisor = (state_reg == StateSpeedup) ? length_base_reg :
      (state_reg == StateRecip) ? {8'd0, speedup_reg} :
      (state_reg == StateFair) ? recip_total : 32'd0;

  // Where a group ends
  wire last_single = ({1'b0, single_reg} == wide_count - 4'd1);
  reg [3:0] after_primary;
  always @(*) begin
    if (wide_count == 4'd0) begin
      after_primary = StateDone;
    end else if (wide_differs) begin
      after_primary = StateWideWait;
    end else begin
      after_primary = StateRead;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      state_reg <= StateIdle;
      tenant_reg <= 3'd0;
      index_reg <= 4'd0;
      group_reg <= GroupPrimary;
      single_reg <= 3'd0;
      candidate_reg <= 2'd0;
      best_valid_reg <= 1'b0;
    end else begin
      case (state_reg)
        StateIdle: begin
          if (start) begin
            state_reg <= StateRead;
            tenant_reg <= 3'd0;
            index_reg <= 4'd0;
            group_reg <= GroupPrimary;
            single_reg <= 3'd0;
            best_valid_reg <= 1'b0;
          end
        end

        // one read per partitioned position, then the sharing estimate
        StateRead: begin
          if (!reading_shared) begin
            index_reg <= index_reg + 4'd1;
          end else if (!last_tenant) begin
            index_reg  <= 4'd0;
            tenant_reg <= tenant_reg + 3'd1;
          end else begin
            state_reg <= StateReadEnd;
          end
        end
        StateReadEnd: begin
          state_reg <= StateCandidate;
          candidate_reg <= 2'd0;
          case (group_reg)
            GroupPrimary: begin
              cand_m_reg <= round_m;
              cand_shared_reg <= round_n - round_m;
            end
            GroupSingle: begin
              cand_m_reg <= 4'd1;
              cand_shared_reg <= 4'd3;
            end
            default: begin
              cand_m_reg <= wide_count;
              cand_shared_reg <= 4'd0;
            end
          endcase
        end

        // each candidate, tenant by tenant
        StateCandidate: begin
          tenant_reg <= 3'd0;
          recip_sum_reg <= 35'd0;
          qos_sum_reg <= 32'sd0;
          state_reg <= StateSharedMul;
        end
        StateSharedMul: state_reg <= StateLengthMul;
        StateLengthMul: state_reg <= StateSum;
        StateSum: begin
          sum_reg <= ((cand_m_reg != 4'd0) ? {1'b0, part_sum_reg[tenant_reg]} : 28'd0) +
              mul_product[27:0];
          state_reg <= StateLength;
        end
        StateLength: begin
          length_base_reg <= mul_product[31:0];
          state_reg <= StateSpeedup;
        end
        StateSpeedup: begin
          if (tenant_base == 24'd0) begin
            speedup_reg <= Unity[23:0];
            state_reg   <= StateRecip;
          end else begin
            state_reg <= StateSpeedupWait;
          end
        end
        StateSpeedupWait: begin
          if (div_done) begin
            speedup_reg <= speedup_next;
            state_reg   <= StateRecip;
          end
        end
        StateRecip: state_reg <= StateRecipWait;
        StateRecipWait: begin
          if (div_done) begin
            recip_sum_reg <= recip_sum_reg + {3'd0, div_quotient};
            qos_sum_reg   <= qos_sum_reg + slowdown;
            if (last_tenant) begin
              state_reg <= StateFair;
            end else begin
              tenant_reg <= tenant_reg + 3'd1;
              state_reg  <= StateSharedMul;
            end
          end
        end
        StateFair: state_reg <= StateFairWait;

        // keep the first best, then the next candidate or group
        StateFairWait: begin
          if (div_done) begin
            if (qualifies && (!best_valid_reg || div_quotient > best_fair_reg)) begin
              best_valid_reg <= 1'b1;
              best_fair_reg <= div_quotient;
              best_qos_reg <= qos_sum_reg;
              best_m_reg <= cand_m_reg;
              best_n_reg <= cand_length;
              best_kind_reg <= group_reg;
              best_part_reg <= single_reg;
            end
            candidate_reg <= candidate_reg + 2'd1;
            tenant_reg <= 3'd0;
            index_reg <= 4'd0;
            state_reg <= StateCandidate;
            case (group_reg)
              GroupPrimary: begin
                if (candidate_reg == 2'd0) begin
                  cand_m_reg <= 4'd0;
                  cand_shared_reg <= 4'd1;
                end else if (candidate_reg == 2'd1 && round_m != 4'd0) begin
                  cand_m_reg <= round_m;
                  cand_shared_reg <= 4'd0;
                end else if (candidate_reg == 2'd2 && round_m < 4'd8) begin
                  cand_shared_reg <= primary_longer;
                end else begin
                  group_reg  <= GroupSingle;
                  single_reg <= 3'd0;
                  state_reg  <= after_primary;
                end
              end
              GroupSingle: begin
                state_reg <= StateRead;
                if (last_single) begin
                  group_reg <= GroupWide;
                end else begin
                  single_reg <= single_reg + 3'd1;
                end
              end
              default: begin
                if (candidate_reg == 2'd0 && wide_count < 4'd8) begin
                  cand_shared_reg <= wide_longer;
                end else begin
                  state_reg <= StateDone;
                end
              end
            endcase
          end
        end

        // the plan builds the wide partitions over the array meanwhile
        StateWideWait: begin
          if (wide_ready) begin
            state_reg <= StateRead;
          end
        end
        default: begin
          state_reg <= StateIdle;
        end
      endcase
    end
  end

  // Sharing alone always qualifies, so a best round exists at the end
  assign done = (state_reg == StateDone);
  assign wide_request = (state_reg == StateWideWait);
  assign chosen_m = best_m_reg;
  assign chosen_n = best_n_reg;
  assign chosen_kind = best_kind_reg;
  assign chosen_part = best_part_reg;
  assign fair_speedup = best_fair_reg;
  assign qos = best_qos_reg;

  wire unused_signals = &{1'b0, mul_product[47:32]};

endmodule
