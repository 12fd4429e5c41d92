`include "bll_defs.vh"

// PART_CFG and monitor-binding tables of the register block. Writes land in
// the shadow copy, which is the only one and is broadcast to every slice.
// COMMIT checks the shadow one PARTID a cycle, and a clean check copies shadow
// to active here and in every slice at the next epoch boundary.
module bll_regs_part #(
    parameter integer NUM_SLICES  = 8,
    parameter integer SET_W       = 11,
    parameter integer PARTID_W    = 5,
    parameter integer NUM_PARTIDS = 1 << PARTID_W
) (
    input wire clk,
    input wire rst_n,

    // APB writes and reads
    input  wire [`BLL_APB_ADDR_W-1:0] addr,
    input  wire [               31:0] wdata,
    input  wire [                3:0] strb,
    input  wire                       write_part,
    input  wire                       write_umon,
    input  wire [`BLL_APB_ADDR_W-1:0] read_addr,
    output wire [               31:0] read_shadow,
    output wire [               31:0] read_active,
    output wire [               31:0] read_umon_shadow,
    output wire [               31:0] read_umon_active,
    output reg                        owned_part,

    // controller writes
    input wire                       upd_write,
    input wire [`BLL_APB_ADDR_W-1:0] upd_wr_addr,
    input wire [               31:0] upd_wr_data,

    // commit
    input  wire       start_commit,
    input  wire       epoch_pulse,
    output wire       commit_busy,
    output wire [7:0] commit_reasons,
    output wire [4:0] commit_offender,
    output wire       commit_applied,
    output wire       commit_rejected,
    output wire       commit_reject_event,

    // configuration broadcast and tables
    output wire [NUM_PARTIDS*`BLL_ROW_W-1:0] cfg_shadow,
    output wire [                   8*6-1:0] cfg_shadow_bind,
    output wire                              cfg_apply,
    output wire [         NUM_PARTIDS*8-1:0] part_weight,
    output wire [                      47:0] umon_bind_active
);

  localparam integer TotalLinesValue = NUM_SLICES * (1 << SET_W) * `BLL_WAYS;
  localparam [24:0] TotalLines = TotalLinesValue[24:0];
  localparam integer PartCount = NUM_PARTIDS;
  localparam [5:0] NumParts = PartCount[5:0];

  // Field masks and reset values, one per word of a PARTID's block
  function automatic [31:0] part_mask;
    input [2:0] field;
    begin
      case (field)
        3'd0, 3'd1: part_mask = 32'h0007_FFFF;
        3'd2: part_mask = 32'h0000_7F7F;
        3'd3, 3'd4: part_mask = 32'h80FF_FFFF;
        3'd5: part_mask = 32'h0000_FFFF;
        3'd6: part_mask = 32'h0000_00FF;
        default: part_mask = 32'h003F_00FF;
      endcase
    end
  endfunction

  function automatic [31:0] part_reset;
    input [2:0] field;
    begin
      case (field)
        3'd0: part_reset = 32'd0;
        3'd1: part_reset = {7'd0, TotalLines};
        3'd2: part_reset = 32'h0000_4000;
        3'd3, 3'd4: part_reset = 32'h8010_0000;
        3'd5: part_reset = 32'd0;
        3'd6: part_reset = 32'd1;
        default: part_reset = 32'h0020_0080;
      endcase
    end
  endfunction

  `include "bll_strobe_merge.vh"

  // Shadow and active copies
  reg [31:0] shadow_reg[0:NUM_PARTIDS*8-1];
  reg [31:0] active_reg[0:NUM_PARTIDS*8-1];
  reg [5:0] umon_shadow_reg[0:7];
  reg [5:0] umon_active_reg[0:7];

  // Commit state
  reg checking_reg;
  reg pending_reg;
  reg applied_reg;
  reg rejected_reg;
  reg [7:0] reasons_reg;
  reg [4:0] offender_reg;
  reg offender_valid_reg;
  reg [5:0] check_index_reg;
  reg [10:0] reserve_sum_reg;
  reg [24:0] guarantee_sum_reg;
  reg apply_reg;

  // Reads
  wire [PARTID_W-1:0] read_part = read_addr[5+:PARTID_W];
  wire [2:0] read_field = read_addr[4:2];
  wire [5:0] read_umon_shadow_word = umon_shadow_reg[read_addr[4:2]];
  wire [5:0] read_umon_active_word = umon_active_reg[read_addr[4:2]];
  assign read_shadow = shadow_reg[{read_part, read_field}];
  assign read_active = active_reg[{read_part, read_field}];
  assign read_umon_shadow = {read_umon_shadow_word[5], 26'd0, read_umon_shadow_word[4:0]};
  assign read_umon_active = {read_umon_active_word[5], 26'd0, read_umon_active_word[4:0]};

  // Write data
  wire [4:0] part_of_addr = addr[9:5];
  wire [2:0] field_of_addr = addr[4:2];
  wire [PARTID_W-1:0] write_index = part_of_addr[PARTID_W-1:0];
  wire [31:0] part_old = shadow_reg[{write_index, field_of_addr}];
  wire [31:0] part_new = strobe_merge(part_old, wdata, strb) & part_mask(field_of_addr);
  wire [31:0] umon_old = {umon_shadow_reg[addr[4:2]][5], 26'd0, umon_shadow_reg[addr[4:2]][4:0]};
  wire [31:0] umon_new = strobe_merge(umon_old, wdata, strb);
  wire [31:0] upd_new = upd_wr_data & part_mask(upd_wr_addr[4:2]);

  // Controller words land only in PART_CFG
  wire upd_in_part = (upd_wr_addr[19:10] == 10'h004) && ({1'b0, upd_wr_addr[9:5]} < NumParts);

  // Monitors bound while the controller runs own their PARTID's limits
  integer owner;
  always @(*) begin
    owned_part = 1'b0;
    for (owner = 0; owner < 8; owner = owner + 1) begin
      if (umon_active_reg[owner][5] && umon_active_reg[owner][4:0] == part_of_addr) begin
        owned_part = 1'b1;
      end
    end
  end

  // Commit check of one PARTID
  wire [PARTID_W-1:0] check_part = check_index_reg[PARTID_W-1:0];
  wire [31:0] check_guarantee = shadow_reg[{check_part, 3'd0}];
  wire [31:0] check_ceiling = shadow_reg[{check_part, 3'd1}];
  wire [31:0] check_mshr = shadow_reg[{check_part, 3'd2}];
  wire [31:0] check_outstanding = shadow_reg[{check_part, 3'd7}];
  wire [10:0] reserve_sum_next = reserve_sum_reg + {4'd0, check_mshr[6:0]};
  wire [24:0] guarantee_sum_next = guarantee_sum_reg + {6'd0, check_guarantee[18:0]};
  wire [31:0] check_fill_bw = shadow_reg[{check_part, 3'd3}];
  wire [31:0] check_wb_bw = shadow_reg[{check_part, 3'd4}];
  wire bw_bad = (!check_fill_bw[31] && (check_fill_bw[15:0] == 16'd0 || check_fill_bw[23:16] == 8'd0)) ||
      (!check_wb_bw[31] && (check_wb_bw[15:0] == 16'd0 || check_wb_bw[23:16] == 8'd0));
  wire [7:0] check_errors = {
    bw_bad,
    (check_outstanding[7:0] == 8'd0) || (check_outstanding[7:0] > 8'd128) ||
        (check_outstanding[21:16] == 6'd0) || (check_outstanding[21:16] > 6'd32),
    ({6'd0, check_ceiling[18:0]} > TotalLines),
    (guarantee_sum_next > TotalLines),
    (check_guarantee[18:0] > check_ceiling[18:0]),
    (check_mshr[14:8] == 7'd0) || (check_mshr[14:8] > 7'd64),
    (check_mshr[6:0] > check_mshr[14:8]),
    (reserve_sum_next >= 11'd64)
  };
  wire last_check = (check_index_reg == NumParts - 6'd1);

  integer entry;
  integer mon;
  always @(posedge clk) begin
    if (!rst_n) begin
      checking_reg <= 1'b0;
      pending_reg <= 1'b0;
      applied_reg <= 1'b0;
      rejected_reg <= 1'b0;
      reasons_reg <= 8'd0;
      offender_reg <= 5'd0;
      offender_valid_reg <= 1'b0;
      check_index_reg <= 6'd0;
      reserve_sum_reg <= 11'd0;
      guarantee_sum_reg <= 25'd0;
      apply_reg <= 1'b0;
      for (entry = 0; entry < NUM_PARTIDS * 8; entry = entry + 1) begin
        shadow_reg[entry] <= part_reset(entry[2:0]);
        active_reg[entry] <= part_reset(entry[2:0]);
      end
      for (mon = 0; mon < 8; mon = mon + 1) begin
        umon_shadow_reg[mon] <= 6'd0;
        umon_active_reg[mon] <= 6'd0;
      end
    end else begin
      apply_reg <= 1'b0;

      // shadow writes
      if (write_part) begin
        shadow_reg[{write_index, field_of_addr}] <= part_new;
      end
      if (write_umon) begin
        umon_shadow_reg[addr[4:2]] <= {umon_new[31], umon_new[4:0]};
      end
      if (!write_part && !write_umon && upd_write && upd_in_part) begin
        shadow_reg[{upd_wr_addr[5+:PARTID_W], upd_wr_addr[4:2]}] <= upd_new;
      end

      // commit check, one PARTID a cycle
      if (start_commit) begin
        checking_reg <= 1'b1;
        applied_reg <= 1'b0;
        rejected_reg <= 1'b0;
        reasons_reg <= 8'd0;
        offender_reg <= 5'd0;
        offender_valid_reg <= 1'b0;
        check_index_reg <= 6'd0;
        reserve_sum_reg <= 11'd0;
        guarantee_sum_reg <= 25'd0;
      end else if (checking_reg) begin
        reserve_sum_reg <= reserve_sum_next;
        guarantee_sum_reg <= guarantee_sum_next;
        reasons_reg <= reasons_reg | check_errors;
        if (!offender_valid_reg && (|check_errors)) begin
          offender_valid_reg <= 1'b1;
          offender_reg <= {{(5 - PARTID_W) {1'b0}}, check_part};
        end
        check_index_reg <= check_index_reg + 6'd1;
        if (last_check) begin
          checking_reg <= 1'b0;
          if ((|reasons_reg) || (|check_errors)) begin
            rejected_reg <= 1'b1;
          end else begin
            pending_reg <= 1'b1;
          end
        end
      end

      // apply at the epoch boundary
      if (epoch_pulse && pending_reg) begin
        pending_reg <= 1'b0;
        applied_reg <= 1'b1;
        apply_reg   <= 1'b1;
        for (entry = 0; entry < NUM_PARTIDS * 8; entry = entry + 1) begin
          active_reg[entry] <= shadow_reg[entry];
        end
        for (mon = 0; mon < 8; mon = mon + 1) begin
          umon_active_reg[mon] <= umon_shadow_reg[mon];
        end
      end
    end
  end

  assign commit_busy = checking_reg || pending_reg;
  assign commit_reasons = reasons_reg;
  assign commit_offender = offender_reg;
  assign commit_applied = applied_reg;
  assign commit_rejected = rejected_reg;
  assign commit_reject_event = checking_reg && last_check && ((|reasons_reg) || (|check_errors));

  assign cfg_apply = apply_reg;

  genvar out_part;
  generate
    for (out_part = 0; out_part < NUM_PARTIDS; out_part = out_part + 1) begin : g_weight
      assign part_weight[out_part*8+:8] = active_reg[out_part*8+6][7:0];
    end
    for (out_part = 0; out_part < 8; out_part = out_part + 1) begin : g_bind
      assign umon_bind_active[out_part*6+:6] = umon_active_reg[out_part];
      assign cfg_shadow_bind[out_part*6+:6]  = umon_shadow_reg[out_part];
    end

    // Shadow broadcast. The shadow cannot change between a GO and its apply,
    // so these nets are stable long before the slices sample them.
    for (out_part = 0; out_part < NUM_PARTIDS; out_part = out_part + 1) begin : g_row
      wire [31:0] mshr_word = shadow_reg[out_part*8+2];
      wire [31:0] outstanding_word = shadow_reg[out_part*8+7];
      assign cfg_shadow[out_part*`BLL_ROW_W+`BLL_ROW_GUARANTEE+:19] = shadow_reg[out_part*8+0][18:0];
      assign cfg_shadow[out_part*`BLL_ROW_W+`BLL_ROW_CEILING+:19] = shadow_reg[out_part*8+1][18:0];
      assign cfg_shadow[out_part*`BLL_ROW_W+`BLL_ROW_RESERVE+:7] = mshr_word[6:0];
      assign cfg_shadow[out_part*`BLL_ROW_W+`BLL_ROW_CAP+:7] = mshr_word[14:8];
      assign cfg_shadow[out_part*`BLL_ROW_W+`BLL_ROW_FILL_BW+:32] = shadow_reg[out_part*8+3];
      assign cfg_shadow[out_part*`BLL_ROW_W+`BLL_ROW_WB_BW+:32] = shadow_reg[out_part*8+4];
      assign cfg_shadow[out_part*`BLL_ROW_W+`BLL_ROW_STASH+:16] = shadow_reg[out_part*8+5][15:0];
      assign cfg_shadow[out_part*`BLL_ROW_W+`BLL_ROW_WEIGHT+:8] = shadow_reg[out_part*8+6][7:0];
      assign cfg_shadow[out_part*`BLL_ROW_W+`BLL_ROW_READ_CAP+:8] = outstanding_word[7:0];
      assign cfg_shadow[out_part*`BLL_ROW_W+`BLL_ROW_WRITE_CAP+:6] = outstanding_word[21:16];
      wire unused_row = &{1'b0, mshr_word[31:15], mshr_word[7], outstanding_word[31:22],
          outstanding_word[15:8]};
    end
  endgenerate

  // Unused upper bits of the words the check reads
  wire unused_bits = &{
    1'b0,
    addr[19:10],
    addr[1:0],
    upd_wr_addr[1:0],
    umon_new[30:5],
    read_addr[`BLL_APB_ADDR_W-1:5+PARTID_W],
    read_addr[1:0],
    check_guarantee[31:19],
    check_ceiling[31:19],
    check_mshr[31:15],
    check_mshr[7],
    check_outstanding[31:22],
    check_fill_bw[30:24],
    check_wb_bw[30:24],
    check_outstanding[15:8]
  };

endmodule
