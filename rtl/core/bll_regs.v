`include "bll_defs.vh"

// APB4 register block. Global registers, the epoch counter and the
// instruction counts live here, the PART_CFG tables with COMMIT in
// bll_regs_part and the error log in bll_regs_errlog. Slice-local reads are
// forwarded and answered with wait states. Every access takes at least one
// wait state.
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
    output wire [NUM_PARTIDS*`BLL_ROW_W-1:0] cfg_shadow,
    output wire [                   8*6-1:0] cfg_shadow_bind,
    output wire                              cfg_apply,
    output wire                              cfg_epoch,
    output wire                              cfg_rd_valid,
    output wire [                       2:0] cfg_rd_slice,
    output wire [       `BLL_APB_ADDR_W-1:0] cfg_rd_addr,
    input  wire [            NUM_SLICES-1:0] cfg_rd_ack,
    input  wire [         NUM_SLICES*32-1:0] cfg_rd_data,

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

  localparam integer PartCount = NUM_PARTIDS;
  localparam [5:0] NumParts = PartCount[5:0];
  localparam integer SliceCount = NUM_SLICES;
  localparam [3:0] NumSlices = SliceCount[3:0];
  localparam integer IndexW = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;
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

  `include "bll_strobe_merge.vh"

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

  reg epoch_reg;

  // PART_CFG tables and COMMIT
  wire commit_busy;
  wire [7:0] reasons;
  wire [4:0] offender;
  wire applied;
  wire rejected;
  wire commit_reject_event;
  wire owned_part;
  wire [31:0] read_shadow;
  wire [31:0] read_active;
  wire [31:0] read_umon_shadow;
  wire [31:0] read_umon_active;

  // Error log
  wire log_head_valid;
  wire [4:0] log_count;
  wire log_logged;
  wire log_dropped;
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
  wire [39:0] head_address = {head_line, 6'd0};

  wire pctl_space = (HAS_PCTL != 0) && (addr[19:10] == 10'd0) && (addr[9]);

  // Maintenance registers
  wire maint_hit;
  wire maint_error;
  wire [31:0] maint_rdata;
  wire maint_busy;
  wire maint_done_event;

  // Read value of a global or mirrored register
  reg [31:0] read_value;
  reg read_error;
  always @(*) begin
    read_value = 32'd0;
    read_error = 1'b0;
    if (in_part_shadow) begin
      read_value = read_shadow;
    end else if (in_part_active) begin
      read_value = read_active;
    end else if (in_umon_shadow) begin
      read_value = read_umon_shadow;
    end else if (in_umon_active) begin
      read_value = read_umon_active;
    end else if (in_inst) begin
      read_value = inst_count_reg[addr[2+:PARTID_W]];
    end else begin
      case (addr)
        20'h00000: read_value = 32'h424C_4C01;
        20'h00004: read_value = ConfigValue;
        20'h00008: read_value = {29'd0, maint_busy, commit_busy, &slice_init_done};
        20'h00010: read_value = epoch_len_reg;
        20'h00014: read_value = epoch_count_reg;
        20'h00018: begin
          read_value = {11'd0, offender, 4'd0, reasons, 1'b0, applied, rejected, commit_busy};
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
  wire owned_refused = write_part && (addr[4:3] == 2'b00) && owned_part && pctl_enable &&
      (HAS_PCTL != 0);
  wire write_error = !aligned || shadow_refused || owned_refused ||
      (maint_hit && maint_error) || !(write_part || write_umon || write_global || maint_hit);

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
      .maint_busy(maint_busy),
      .maint_done_event(maint_done_event)
  );

  bll_regs_part #(
      .NUM_SLICES (NUM_SLICES),
      .SET_W      (SET_W),
      .PARTID_W   (PARTID_W),
      .NUM_PARTIDS(NUM_PARTIDS)
  ) u_part (
      .clk                (clk),
      .rst_n              (rst_n),
      .addr               (addr),
      .wdata              (s_apb_pwdata),
      .strb               (s_apb_pstrb),
      .write_part         (do_write && write_part),
      .write_umon         (do_write && write_umon),
      .read_addr          (addr),
      .read_shadow        (read_shadow),
      .read_active        (read_active),
      .read_umon_shadow   (read_umon_shadow),
      .read_umon_active   (read_umon_active),
      .owned_part         (owned_part),
      .upd_write          (upd_write && !do_write),
      .upd_wr_addr        (upd_wr_addr),
      .upd_wr_data        (upd_wr_data),
      .start_commit       (start_commit),
      .epoch_pulse        (epoch_pulse),
      .commit_busy        (commit_busy),
      .commit_reasons     (reasons),
      .commit_offender    (offender),
      .commit_applied     (applied),
      .commit_rejected    (rejected),
      .commit_reject_event(commit_reject_event),
      .cfg_shadow         (cfg_shadow),
      .cfg_shadow_bind    (cfg_shadow_bind),
      .cfg_apply          (cfg_apply),
      .part_weight        (part_weight),
      .umon_bind_active   (umon_bind_active)
  );

  // Global registers, epochs and instruction counts
  integer entry;
  wire [31:0] inst_add = {{(32 - `BLL_INST_COUNT_W) {1'b0}}, s_inst_count};
  wire inst_in_range = s_inst_valid && ({1'b0, s_inst_partid} < NumParts);

  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_len_reg <= 32'h0010_0000;
      epoch_count_reg <= 32'd0;
      epoch_cycle_reg <= 32'd0;
      irq_enable_reg <= {`BLL_IRQ_W{1'b0}};
      epoch_reg <= 1'b0;
      for (entry = 0; entry < NUM_PARTIDS; entry = entry + 1) begin
        inst_accum_reg[entry] <= 32'd0;
        inst_count_reg[entry] <= 32'd0;
      end
    end else begin
      epoch_reg <= epoch_pulse;

      // register writes
      if (do_write && addr == 20'h00010) begin
        epoch_len_reg <= strobe_merge(epoch_len_reg, s_apb_pwdata, s_apb_pstrb);
      end
      if (do_write && addr == 20'h00044) begin
        irq_enable_reg <= enable_new[`BLL_IRQ_W-1:0] & EnableMask;
      end

      // epochs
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
  assign commit_rejected = rejected;
  genvar out_part;
  generate
    for (out_part = 0; out_part < NUM_PARTIDS; out_part = out_part + 1) begin : g_pctl_out
      assign inst_count[out_part*32+:32] = inst_count_reg[out_part];
    end
  endgenerate

  // Error log
  bll_regs_errlog #(
      .NUM_SLICES(NUM_SLICES),
      .PARTID_W  (PARTID_W)
  ) u_errlog (
      .clk          (clk),
      .rst_n        (rst_n),
      .err_lost     (err_lost),
      .err_valid    (err_valid),
      .err_ready    (err_ready),
      .err_type     (err_type),
      .err_line     (err_line),
      .err_partid   (err_partid),
      .err_way      (err_way),
      .err_syndrome (err_syndrome),
      .pop          (log_pop),
      .head_valid   (log_head_valid),
      .head_type    (head_type),
      .head_slice   (head_slice),
      .head_partid  (head_partid),
      .head_way     (head_way),
      .head_syndrome(head_syndrome),
      .head_line    (head_line),
      .count        (log_count),
      .logged       (log_logged),
      .dropped      (log_dropped)
  );

  always @(*) begin
    log_pop = do_write && (addr == 20'h00060) && write_word[0] && log_head_valid;
  end

  // Interrupts and error counts
  wire [`BLL_IRQ_W-1:0] irq_events;
  assign irq_events[`BLL_IRQ_ERRLOG] = log_logged;
  assign irq_events[`BLL_IRQ_MAINT_DONE] = maint_done_event;
  assign irq_events[`BLL_IRQ_COMMIT_REJ] = commit_reject_event;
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
  wire unused_inputs = &{1'b0, s_apb_pprot, write_word[31:6], enable_new[31:`BLL_IRQ_W]};

endmodule
