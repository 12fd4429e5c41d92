`include "bll_defs.vh"

// APB4 register block. Global registers, the shadow and active mirrors of
// PART_CFG and the monitor bindings, COMMIT checking and the epoch counter
// live here. Shadow writes and the apply pulse go to every slice's
// configuration stop over one registered broadcast, so every stop applies in
// the same cycle. Slice-local reads are forwarded and answered with wait
// states. Every access takes at least one wait state.
module bll_regs #(
    parameter integer NUM_SLICES  = 8,
    parameter integer SET_W       = 11,
    parameter integer DATA_W      = 256,
    parameter integer PARTID_W    = 5,
    parameter integer HAS_PCTL    = 1,
    parameter integer NUM_PARTIDS = 1 << PARTID_W
) (
    input wire clk,
    input wire rst_n,

    // APB4 slave
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [`BLL_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [               31:0] s_apb_pwdata,
    input  wire [                3:0] s_apb_pstrb,
    input  wire [                2:0] s_apb_pprot,
    output wire [               31:0] s_apb_prdata,
    output wire                       s_apb_pready,
    output wire                       s_apb_pslverr,

    // core-cluster sideband
    input wire                          s_inst_valid,
    input wire [`BLL_USER_PARTID_W-1:0] s_inst_partid,
    input wire [ `BLL_INST_COUNT_W-1:0] s_inst_count,

    output wire irq,

    // configuration bus to every slice stop
    output wire                       cfg_wr_valid,
    output wire [`BLL_APB_ADDR_W-1:0] cfg_wr_addr,
    output wire [               31:0] cfg_wr_data,
    output wire                       cfg_apply,
    output wire                       cfg_epoch,
    output wire                       cfg_rd_valid,
    output wire [                2:0] cfg_rd_slice,
    output wire [`BLL_APB_ADDR_W-1:0] cfg_rd_addr,
    input  wire [     NUM_SLICES-1:0] cfg_rd_ack,
    input  wire [  NUM_SLICES*32-1:0] cfg_rd_data,

    // maintenance broadcast and slice answers
    output wire                          mt_go,
    output wire                          mt_busy,
    output wire [                   1:0] mt_op,
    output wire [                   1:0] mt_scope,
    output wire [`BLL_USER_PARTID_W-1:0] mt_partid,
    output wire [        `BLL_WAY_W-1:0] mt_way,
    output wire [       `BLL_LINE_W-1:0] mt_lo_line,
    output wire [       `BLL_LINE_W-1:0] mt_hi_line,
    output wire [                  23:0] scrub_interval,
    input  wire [        NUM_SLICES-1:0] slice_mt_done,
    input  wire [        NUM_SLICES-1:0] slice_mt_reclaim,

    // slice status
    input wire [NUM_SLICES-1:0] slice_init_done,
    input wire [NUM_SLICES-1:0] slice_partid_err,

    // error entries from every slice
    input  wire [            NUM_SLICES-1:0] err_lost,
    input  wire [            NUM_SLICES-1:0] err_valid,
    output wire [            NUM_SLICES-1:0] err_ready,
    input  wire [ NUM_SLICES*`BLL_ERR_W-1:0] err_type,
    input  wire [NUM_SLICES*`BLL_LINE_W-1:0] err_line,
    input  wire [   NUM_SLICES*PARTID_W-1:0] err_partid,
    input  wire [ NUM_SLICES*`BLL_WAY_W-1:0] err_way,
    input  wire [          NUM_SLICES*8-1:0] err_syndrome,

    // partition controller
    output wire                       pctl_reg_valid,
    output wire                       pctl_reg_write,
    output wire [                7:0] pctl_reg_addr,
    output wire [               31:0] pctl_reg_wdata,
    output wire [                3:0] pctl_reg_strb,
    input  wire [               31:0] pctl_reg_rdata,
    input  wire                       pctl_reg_err,
    output wire                       epoch_pulse,
    output wire [ NUM_PARTIDS*32-1:0] inst_count,
    output wire [  NUM_PARTIDS*8-1:0] part_weight,
    output wire [               47:0] umon_bind_active,
    input  wire                       upd_req,
    output wire                       upd_grant,
    input  wire                       upd_wr_valid,
    input  wire [`BLL_APB_ADDR_W-1:0] upd_wr_addr,
    input  wire [               31:0] upd_wr_data,
    input  wire                       upd_go,
    output wire                       commit_pending,
    output wire                       commit_rejected,
    input  wire                       pctl_enable,
    input  wire                       pctl_done
);

  localparam integer TotalLinesValue = NUM_SLICES * (1 << SET_W) * `BLL_WAYS;
  localparam [24:0] TotalLines = TotalLinesValue[24:0];
  localparam integer PartCount = NUM_PARTIDS;
  localparam [5:0] NumParts = PartCount[5:0];
  localparam integer SliceCount = NUM_SLICES;
  localparam [3:0] NumSlices = SliceCount[3:0];
  localparam integer IndexW = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;
  localparam integer LogW = `BLL_ERR_W + 3 + 5 + `BLL_WAY_W + 8 + `BLL_LINE_W;
  localparam integer WordsBeat = DATA_W / 64;
  localparam [31:0] ConfigValue = {
    3'd0, HAS_PCTL[0], WordsBeat[3:0], SET_W[7:0], PartCount[7:0], SliceCount[7:0]
  };

  // PCTL_DONE is reserved without the controller
  localparam [`BLL_IRQ_W-1:0] EnableMask = (HAS_PCTL != 0) ? {`BLL_IRQ_W{1'b1}} :
      ~(`BLL_IRQ_W'(1) << `BLL_IRQ_PCTL_DONE);

  // APB states
  localparam [1:0] StateIdle = 2'd0;
  localparam [1:0] StateSlice = 2'd1;
  localparam [1:0] StateWait = 2'd2;
  localparam [1:0] StateDone = 2'd3;

  // PART_CFG field masks, one per word of a PARTID's block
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

  // APB request capture
  reg [1:0] state_reg;
  reg [31:0] rdata_reg;
  reg slverr_reg;
  reg [2:0] slice_sel_reg;
  reg [`BLL_APB_ADDR_W-1:0] rd_addr_reg;
  reg rd_valid_reg;

  reg grant_reg;
  reg pctl_wait_reg;
  wire access = s_apb_psel && s_apb_penable && (state_reg == StateIdle) && !grant_reg;
  wire [`BLL_APB_ADDR_W-1:0] addr = s_apb_paddr;

  // Address decode
  wire [4:0] part_of_addr = addr[9:5];
  wire [2:0] field_of_addr = addr[4:2];
  wire part_ok = ({1'b0, part_of_addr} < NumParts);
  wire in_part_shadow = (addr[19:10] == 10'h004) && part_ok;
  wire in_part_active = (addr[19:10] == 10'h008) && part_ok;
  wire in_umon_shadow = (addr[19:5] == 15'h0008);
  wire in_umon_active = (addr[19:5] == 15'h000C);
  wire in_inst = (addr[19:7] == 13'h0008) && ({1'b0, addr[6:2]} < NumParts);
  wire [3:0] slice_of_addr = addr[15:12];
  wire slice_ok = addr[19:16] == 4'h1 && ({1'b0, slice_of_addr[2:0]} < NumSlices) &&
      !slice_of_addr[3];
  // all 16 counter slots are mapped, STASH_OCC being the last
  wire slice_counter = !addr[11] && ({1'b0, addr[10:6]} < NumParts);
  wire slice_snapshot = (addr[11:10] == 2'b11) && (addr[6:2] <= 5'd17);
  wire in_slice = slice_ok && (slice_counter || slice_snapshot || addr[11:0] == 12'h800);
  wire aligned = (addr[1:0] == 2'b00);

  // Global registers
  reg [31:0] epoch_len_reg;
  reg [31:0] epoch_count_reg;
  reg [31:0] epoch_cycle_reg;
  reg [`BLL_IRQ_W-1:0] irq_status_reg;
  reg [`BLL_IRQ_W-1:0] irq_enable_reg;
  reg irq_reg;
  reg [31:0] partid_err_count_reg;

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
  reg epoch_reg;
  wire commit_busy = checking_reg || pending_reg;

  // Shadow and active mirrors
  reg [31:0] shadow_reg[0:NUM_PARTIDS*8-1];
  reg [31:0] active_reg[0:NUM_PARTIDS*8-1];
  reg [5:0] umon_shadow_reg[0:7];
  reg [5:0] umon_active_reg[0:7];

  // Broadcast registers
  reg bus_wr_valid_reg;
  reg [`BLL_APB_ADDR_W-1:0] bus_wr_addr_reg;
  reg [31:0] bus_wr_data_reg;

  // Error log
  wire log_in_valid;
  wire log_in_ready;
  wire [LogW-1:0] log_in_data;
  wire log_out_valid;
  wire [LogW-1:0] log_out_data;
  wire [4:0] log_count;
  reg log_pop;
  reg overflow_reg;

  // Instruction accumulators
  reg [31:0] inst_accum_reg[0:NUM_PARTIDS-1];
  reg [31:0] inst_count_reg[0:NUM_PARTIDS-1];

  wire epoch_boundary = (epoch_len_reg <= 32'd1) || (epoch_cycle_reg >= epoch_len_reg - 32'd1);

  // Error log head fields
  wire [`BLL_ERR_W-1:0] head_type;
  wire [2:0] head_slice;
  wire [4:0] head_partid;
  wire [`BLL_WAY_W-1:0] head_way;
  wire [7:0] head_syndrome;
  wire [`BLL_LINE_W-1:0] head_line;
  assign {head_type, head_slice, head_partid, head_way, head_syndrome, head_line} =
      log_out_valid ? log_out_data : {LogW{1'b0}};
  wire [39:0] head_address = {head_line, 6'd0};

  wire pctl_space = (HAS_PCTL != 0) && (addr[19:10] == 10'd0) && (addr[9]);

  // Maintenance registers
  wire maint_hit;
  wire maint_error;
  wire [31:0] maint_rdata;
  wire maint_done_event;

  // Read value of a global or mirrored register
  reg [31:0] read_value;
  reg read_error;
  always @(*) begin
    read_value = 32'd0;
    read_error = 1'b0;
    if (in_part_shadow) begin
      read_value = shadow_reg[{part_of_addr[PARTID_W-1:0], field_of_addr}];
    end else if (in_part_active) begin
      read_value = active_reg[{part_of_addr[PARTID_W-1:0], field_of_addr}];
    end else if (in_umon_shadow) begin
      read_value = {umon_shadow_reg[addr[4:2]][5], 26'd0, umon_shadow_reg[addr[4:2]][4:0]};
    end else if (in_umon_active) begin
      read_value = {umon_active_reg[addr[4:2]][5], 26'd0, umon_active_reg[addr[4:2]][4:0]};
    end else if (in_inst) begin
      read_value = inst_count_reg[addr[2+:PARTID_W]];
    end else begin
      case (addr)
        20'h00000: read_value = 32'h424C_4C01;
        20'h00004: read_value = ConfigValue;
        20'h00008: read_value = {29'd0, mt_busy, commit_busy, &slice_init_done};
        20'h00010: read_value = epoch_len_reg;
        20'h00014: read_value = epoch_count_reg;
        20'h00018: begin
          read_value = {
            11'd0, offender_reg, 4'd0, reasons_reg, 1'b0, applied_reg, rejected_reg, commit_busy
          };
        end
        20'h00040: read_value = {{(32 - `BLL_IRQ_W) {1'b0}}, irq_status_reg};
        20'h00044: read_value = {{(32 - `BLL_IRQ_W) {1'b0}}, irq_enable_reg};
        20'h00050: read_value = {23'd0, overflow_reg, 3'd0, log_count};
        20'h00054: begin
          read_value = {
            head_syndrome, 4'd0, head_way, 3'd0, head_partid, 1'b0, head_slice, head_type
          };
        end
        20'h00058: read_value = head_address[31:0];
        20'h0005C: read_value = {24'd0, head_address[39:32]};
        20'h00060: read_value = 32'd0;
        20'h00064: read_value = partid_err_count_reg;
        default: begin
          read_value = maint_rdata;
          read_error = !maint_hit;
        end
      endcase
    end
  end

  // Which writable register an address names
  wire write_part = in_part_shadow;
  wire write_umon = in_umon_shadow;
  wire write_global = (addr == 20'h00010) || (addr == 20'h00018) || (addr == 20'h00040) ||
      (addr == 20'h00044) || (addr == 20'h00060);
  wire shadow_refused = (write_part || write_umon) && commit_busy;

  // While the controller is enabled it owns GUARANTEE and CEILING of watched PARTIDs
  reg owned_part;
  integer owner;
  always @(*) begin
    owned_part = 1'b0;
    for (owner = 0; owner < 8; owner = owner + 1) begin
      if (umon_active_reg[owner][5] && umon_active_reg[owner][4:0] == part_of_addr) begin
        owned_part = 1'b1;
      end
    end
  end
  wire owned_refused = write_part && (field_of_addr[2:1] == 2'b00) && owned_part && pctl_enable &&
      (HAS_PCTL != 0);
  wire write_error = !aligned || shadow_refused || owned_refused ||
      (maint_hit && maint_error) || !(write_part || write_umon || write_global || maint_hit);

  wire [31:0] part_old = shadow_reg[{part_of_addr[PARTID_W-1:0], field_of_addr}];
  wire [31:0] part_new = strobe_merge(
      part_old, s_apb_pwdata, s_apb_pstrb
  ) & part_mask(
      field_of_addr
  );
  wire [31:0] umon_old = {umon_shadow_reg[addr[4:2]][5], 26'd0, umon_shadow_reg[addr[4:2]][4:0]};
  wire [31:0] umon_new = strobe_merge(umon_old, s_apb_pwdata, s_apb_pstrb);
  wire [31:0] write_word = strobe_merge(32'd0, s_apb_pwdata, s_apb_pstrb);
  wire [31:0] enable_new = strobe_merge(
      {{(32 - `BLL_IRQ_W) {1'b0}}, irq_enable_reg}, s_apb_pwdata, s_apb_pstrb
  );
  wire do_write = access && s_apb_pwrite && !write_error;
  // A write to EPOCH_LEN is never refused, so it is decoded without the write
  // checks. That keeps pctl_enable, which reaches them, off the path from
  // bll_pctl back into it through epoch_pulse.
  wire epoch_len_write = access && s_apb_pwrite && (addr == 20'h00010);
  wire pctl_access = access && pctl_space && aligned;
  wire upd_write = grant_reg && upd_wr_valid;
  wire upd_commit = grant_reg && upd_go;
  wire start_commit = (do_write && (addr == 20'h00018) && write_word[0] && !commit_busy) ||
      (upd_commit && !commit_busy);

  // APB state machine
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= StateIdle;
      rdata_reg <= 32'd0;
      slverr_reg <= 1'b0;
      slice_sel_reg <= 3'd0;
      rd_addr_reg <= {`BLL_APB_ADDR_W{1'b0}};
      rd_valid_reg <= 1'b0;
      pctl_wait_reg <= 1'b0;
      grant_reg <= 1'b0;
    end else begin
      // the controller takes the bus between APB accesses while no COMMIT is pending
      if (grant_reg) begin
        if (!upd_req || upd_go) begin
          grant_reg <= 1'b0;
        end
      end else if (upd_req && (HAS_PCTL != 0) && !commit_busy && state_reg == StateIdle &&
                   !(s_apb_psel && s_apb_penable)) begin
        grant_reg <= 1'b1;
      end
      rd_valid_reg <= 1'b0;
      case (state_reg)
        StateIdle: begin
          if (access) begin
            if (pctl_access) begin
              pctl_wait_reg <= 1'b1;
              state_reg <= StateWait;
            end else if (!s_apb_pwrite && in_slice && aligned) begin
              slice_sel_reg <= slice_of_addr[2:0];
              rd_addr_reg <= addr;
              state_reg <= StateSlice;
            end else begin
              rdata_reg  <= (s_apb_pwrite || !aligned) ? 32'd0 : read_value;
              slverr_reg <= s_apb_pwrite ? write_error : (read_error || !aligned);
              state_reg  <= StateDone;
            end
          end
        end
        StateSlice: begin
          // slice-local state is readable once the slice's init walk ends
          if (slice_init_done[slice_sel_reg[IndexW-1:0]]) begin
            rd_valid_reg <= 1'b1;
            state_reg <= StateWait;
          end
        end
        StateWait: begin
          if (pctl_wait_reg) begin
            pctl_wait_reg <= 1'b0;
            rdata_reg <= pctl_reg_rdata;
            slverr_reg <= pctl_reg_err;
            state_reg <= StateDone;
          end else if (cfg_rd_ack[slice_sel_reg[IndexW-1:0]]) begin
            rdata_reg  <= cfg_rd_data[slice_sel_reg[IndexW-1:0]*32+:32];
            slverr_reg <= 1'b0;
            state_reg  <= StateDone;
          end
        end
        default: begin
          state_reg <= StateIdle;
        end
      endcase
    end
  end

  assign s_apb_pready  = (state_reg == StateDone);
  assign s_apb_prdata  = rdata_reg;
  assign s_apb_pslverr = (state_reg == StateDone) && slverr_reg;

  bll_maint_cmd #(
      .NUM_SLICES(NUM_SLICES)
  ) u_maint_cmd (
      .clk(clk),
      .rst_n(rst_n),
      .reg_addr(addr),
      .reg_write(do_write && maint_hit),
      .reg_wdata(s_apb_pwdata),
      .reg_strb(s_apb_pstrb),
      .reg_hit(maint_hit),
      .reg_error(maint_error),
      .reg_rdata(maint_rdata),
      .mt_go(mt_go),
      .mt_busy(mt_busy),
      .mt_op(mt_op),
      .mt_scope(mt_scope),
      .mt_partid(mt_partid),
      .mt_way(mt_way),
      .mt_lo_line(mt_lo_line),
      .mt_hi_line(mt_hi_line),
      .scrub_interval(scrub_interval),
      .slice_mt_done(slice_mt_done),
      .slice_mt_reclaim(slice_mt_reclaim),
      .maint_done_event(maint_done_event)
  );

  // Controller words land only in PART_CFG
  wire upd_in_part = (upd_wr_addr[19:10] == 10'h004) && ({1'b0, upd_wr_addr[9:5]} < NumParts);

  // Register writes, commit check and epochs
  integer entry;
  integer mon;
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
    (reserve_sum_next > 11'd64)
  };
  wire last_check = (check_index_reg == NumParts - 6'd1);
  wire [31:0] inst_add = {{(32 - `BLL_INST_COUNT_W) {1'b0}}, s_inst_count};
  wire inst_in_range = s_inst_valid && ({1'b0, s_inst_partid} < NumParts);

  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_len_reg <= 32'h0010_0000;
      epoch_count_reg <= 32'd0;
      epoch_cycle_reg <= 32'd0;
      irq_enable_reg <= {`BLL_IRQ_W{1'b0}};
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
      epoch_reg <= 1'b0;
      bus_wr_valid_reg <= 1'b0;
      bus_wr_addr_reg <= {`BLL_APB_ADDR_W{1'b0}};
      bus_wr_data_reg <= 32'd0;
      for (entry = 0; entry < NUM_PARTIDS * 8; entry = entry + 1) begin
        shadow_reg[entry] <= part_reset(entry[2:0]);
        active_reg[entry] <= part_reset(entry[2:0]);
      end
      for (mon = 0; mon < 8; mon = mon + 1) begin
        umon_shadow_reg[mon] <= 6'd0;
        umon_active_reg[mon] <= 6'd0;
      end
      for (entry = 0; entry < NUM_PARTIDS; entry = entry + 1) begin
        inst_accum_reg[entry] <= 32'd0;
        inst_count_reg[entry] <= 32'd0;
      end
    end else begin
      bus_wr_valid_reg <= 1'b0;
      apply_reg <= 1'b0;
      epoch_reg <= epoch_pulse;

      // register writes
      if (do_write) begin
        if (write_part) begin
          shadow_reg[{part_of_addr[PARTID_W-1:0], field_of_addr}] <= part_new;
          bus_wr_valid_reg <= 1'b1;
          bus_wr_addr_reg <= addr;
          bus_wr_data_reg <= part_new;
        end
        if (write_umon) begin
          umon_shadow_reg[addr[4:2]] <= {umon_new[31], umon_new[4:0]};
          bus_wr_valid_reg <= 1'b1;
          bus_wr_addr_reg <= addr;
          bus_wr_data_reg <= {umon_new[31], 26'd0, umon_new[4:0]};
        end
        if (addr == 20'h00010) begin
          epoch_len_reg <= strobe_merge(epoch_len_reg, s_apb_pwdata, s_apb_pstrb);
        end
        if (addr == 20'h00044) begin
          irq_enable_reg <= enable_new[`BLL_IRQ_W-1:0] & EnableMask;
        end
      end else if (upd_write && upd_in_part) begin
        shadow_reg[{
          upd_wr_addr[5+:PARTID_W], upd_wr_addr[4:2]
        }] <= upd_wr_data & part_mask(
            upd_wr_addr[4:2]
        );
        bus_wr_valid_reg <= 1'b1;
        bus_wr_addr_reg <= upd_wr_addr;
        bus_wr_data_reg <= upd_wr_data & part_mask(upd_wr_addr[4:2]);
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

      // epochs and apply
      if (epoch_len_write) begin
        epoch_cycle_reg <= 32'd0;
      end else if (epoch_boundary) begin
        epoch_cycle_reg <= 32'd0;
        epoch_count_reg <= epoch_count_reg + 32'd1;
        for (entry = 0; entry < NUM_PARTIDS; entry = entry + 1) begin
          inst_count_reg[entry] <= inst_accum_reg[entry] +
              ((inst_in_range && {27'd0, s_inst_partid} == entry) ? inst_add : 32'd0);
          inst_accum_reg[entry] <= 32'd0;
        end
        if (pending_reg) begin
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
      end else begin
        epoch_cycle_reg <= epoch_cycle_reg + 32'd1;
      end
      if (!epoch_boundary || epoch_len_write) begin
        if (inst_in_range) begin
          inst_accum_reg[s_inst_partid[PARTID_W-1:0]] <=
              inst_accum_reg[s_inst_partid[PARTID_W-1:0]] + inst_add;
        end
      end
    end
  end

  assign cfg_wr_valid = bus_wr_valid_reg;
  assign cfg_wr_addr  = bus_wr_addr_reg;
  assign cfg_wr_data  = bus_wr_data_reg;
  assign cfg_apply    = apply_reg;
  assign cfg_epoch    = epoch_reg;
  assign cfg_rd_valid = rd_valid_reg;
  assign cfg_rd_slice = slice_sel_reg;
  assign cfg_rd_addr  = rd_addr_reg;

  // Controller side
  assign pctl_reg_valid = pctl_access;
  assign pctl_reg_write = s_apb_pwrite;
  assign pctl_reg_addr = addr[9:2];
  assign pctl_reg_wdata = s_apb_pwdata;
  assign pctl_reg_strb = s_apb_pstrb;
  assign epoch_pulse = epoch_boundary && !epoch_len_write;
  assign upd_grant = grant_reg;
  assign commit_pending = commit_busy;
  assign commit_rejected = rejected_reg;
  genvar out_part;
  generate
    for (out_part = 0; out_part < NUM_PARTIDS; out_part = out_part + 1) begin : g_pctl_out
      assign inst_count[out_part*32+:32] = inst_count_reg[out_part];
      assign part_weight[out_part*8+:8]  = active_reg[out_part*8+6][7:0];
    end
    for (out_part = 0; out_part < 8; out_part = out_part + 1) begin : g_bind_out
      assign umon_bind_active[out_part*6+:6] = umon_active_reg[out_part];
    end
  endgenerate

  // Error log intake, one held entry per slice
  // The entries are registered so that err_ready depends on flops only and no
  // path runs from err_valid back to err_ready through the arbiter.
  localparam integer EntryW = `BLL_ERR_W + 5 + `BLL_WAY_W + 8 + `BLL_LINE_W;
  reg [NUM_SLICES-1:0] held_valid_reg;
  reg [NUM_SLICES*EntryW-1:0] held_entry_reg;
  wire [NUM_SLICES-1:0] grant;
  wire [IndexW-1:0] grant_index;
  bll_rr_arb #(
      .N(NUM_SLICES)
  ) u_log_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(held_valid_reg),
      .advance(|held_valid_reg),
      .grant(grant),
      .grant_index(grant_index)
  );

  // A full log drops the entry and keeps the slices moving
  assign err_ready = ~held_valid_reg | grant;

  wire [NUM_SLICES*EntryW-1:0] err_entry;
  genvar err_slice;
  generate
    for (err_slice = 0; err_slice < NUM_SLICES; err_slice = err_slice + 1) begin : g_err_entry
      wire [4:0] slice_partid = {{(5 - PARTID_W) {1'b0}}, err_partid[err_slice*PARTID_W+:PARTID_W]};
      assign err_entry[err_slice*EntryW+:EntryW] = {
        err_type[err_slice*`BLL_ERR_W+:`BLL_ERR_W],
        slice_partid,
        err_way[err_slice*`BLL_WAY_W+:`BLL_WAY_W],
        err_syndrome[err_slice*8+:8],
        err_line[err_slice*`BLL_LINE_W+:`BLL_LINE_W]
      };
    end
  endgenerate

  integer held_index;
  always @(posedge clk) begin
    for (held_index = 0; held_index < NUM_SLICES; held_index = held_index + 1) begin
      if (err_valid[held_index] && err_ready[held_index]) begin
        held_entry_reg[held_index*EntryW+:EntryW] <= err_entry[held_index*EntryW+:EntryW];
      end
    end
    if (!rst_n) begin
      held_valid_reg <= {NUM_SLICES{1'b0}};
    end else begin
      held_valid_reg <= (held_valid_reg & ~grant) | (err_valid & err_ready);
    end
  end

  assign log_in_valid = |held_valid_reg;
  wire [EntryW-1:0] grant_entry = held_entry_reg[grant_index*EntryW+:EntryW];
  wire [2:0] grant_slice = {{(3 - IndexW) {1'b0}}, grant_index};
  assign log_in_data = {
    grant_entry[EntryW-1-:`BLL_ERR_W], grant_slice, grant_entry[EntryW-1-`BLL_ERR_W:0]
  };
  wire log_dropped = (log_in_valid && !log_in_ready) || (|err_lost);

  bll_fifo #(
      .DEPTH(`BLL_ERRLOG_DEPTH),
      .WIDTH(LogW)
  ) u_log (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(log_in_valid),
      .s_ready(log_in_ready),
      .s_data(log_in_data),
      .m_valid(log_out_valid),
      .m_ready(log_pop),
      .m_data(log_out_data),
      .count(log_count)
  );

  always @(*) begin
    log_pop = do_write && (addr == 20'h00060) && write_word[0] && log_out_valid;
  end

  // Interrupts and error counts
  wire [`BLL_IRQ_W-1:0] irq_events;
  assign irq_events[`BLL_IRQ_ERRLOG] = log_in_valid && log_in_ready;
  assign irq_events[`BLL_IRQ_MAINT_DONE] = maint_done_event;
  assign irq_events[`BLL_IRQ_COMMIT_REJ] = checking_reg && last_check &&
      ((|reasons_reg) || (|check_errors));
  assign irq_events[`BLL_IRQ_PCTL_DONE] = pctl_done && (HAS_PCTL != 0);
  assign irq_events[`BLL_IRQ_PARTID_ERR] = |slice_partid_err;
  assign irq_events[`BLL_IRQ_LOG_OVF] = log_dropped;

  reg [3:0] partid_err_sum;
  integer bit_index;
  always @(*) begin
    partid_err_sum = 4'd0;
    for (bit_index = 0; bit_index < NUM_SLICES; bit_index = bit_index + 1) begin
      partid_err_sum = partid_err_sum + {3'd0, slice_partid_err[bit_index]};
    end
  end

  wire irq_clear = do_write && (addr == 20'h00040);
  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= {`BLL_IRQ_W{1'b0}};
      irq_reg <= 1'b0;
      overflow_reg <= 1'b0;
      partid_err_count_reg <= 32'd0;
    end else begin
      irq_status_reg <= (irq_status_reg & ~(irq_clear ? write_word[`BLL_IRQ_W-1:0] :
          {`BLL_IRQ_W{1'b0}})) | irq_events;
      irq_reg <= |(irq_status_reg & irq_enable_reg);
      if (log_dropped) begin
        overflow_reg <= 1'b1;
      end else if (do_write && (addr == 20'h00060) && write_word[1]) begin
        overflow_reg <= 1'b0;
      end
      partid_err_count_reg <= partid_err_count_reg + {28'd0, partid_err_sum};
    end
  end
  assign irq = irq_reg;

  // PPROT and the upper log count bit carry no meaning here
  wire unused_inputs = &{
    1'b0,
    s_apb_pprot,
    umon_new[30:5],
    write_word[31:6],
    enable_new[31:`BLL_IRQ_W],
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
