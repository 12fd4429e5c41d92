`include "bll_defs.vh"

// MAINT_* and SCRUB_INTERVAL registers. A GO latches the command, broadcasts
// it to every slice and waits for each slice's done pulse before MAINT_DONE.
module bll_maint_cmd #(
    parameter integer NUM_SLICES = 8
) (
    input wire clk,
    input wire rst_n,

    // register access from the APB decode
    input  wire [`BLL_APB_ADDR_W-1:0] reg_addr,
    input  wire                       reg_write,
    input  wire [               31:0] reg_wdata,
    input  wire [                3:0] reg_strb,
    output wire                       reg_hit,
    output wire                       reg_error,
    output reg  [               31:0] reg_rdata,

    // broadcast to the slices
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

    // status and interrupt
    output wire maint_busy,
    output wire maint_done_event
);

  localparam [`BLL_APB_ADDR_W-1:0] AddrCmd = `BLL_APB_ADDR_W'h00020;
  localparam [`BLL_APB_ADDR_W-1:0] AddrLo = `BLL_APB_ADDR_W'h00024;
  localparam [`BLL_APB_ADDR_W-1:0] AddrLoHi = `BLL_APB_ADDR_W'h00028;
  localparam [`BLL_APB_ADDR_W-1:0] AddrEnd = `BLL_APB_ADDR_W'h0002C;
  localparam [`BLL_APB_ADDR_W-1:0] AddrEndHi = `BLL_APB_ADDR_W'h00030;
  localparam [`BLL_APB_ADDR_W-1:0] AddrStatus = `BLL_APB_ADDR_W'h00034;
  localparam [`BLL_APB_ADDR_W-1:0] AddrScrub = `BLL_APB_ADDR_W'h00070;

  // MAINT_CMD fields: OP [1:0], SCOPE [3:2], PARTID [12:8], WAY [19:16]
  localparam [31:0] CmdMask = 32'h000F_1F0F;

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

  reg [31:0] cmd_reg;
  reg [31:0] lo_reg;
  reg [7:0] lo_hi_reg;
  reg [31:0] end_reg;
  reg [7:0] end_hi_reg;
  reg [23:0] scrub_reg;
  reg busy_reg;
  reg done_reg;
  reg reclaim_reg;
  reg [NUM_SLICES-1:0] slice_done_reg;
  reg done_event_reg;

  reg go_reg;
  reg [31:0] run_cmd_reg;
  reg [`BLL_LINE_W-1:0] run_lo_reg;
  reg [`BLL_LINE_W-1:0] run_hi_reg;

  // Decode
  wire at_cmd = (reg_addr == AddrCmd);
  wire at_status = (reg_addr == AddrStatus);
  assign reg_hit = at_cmd || (reg_addr == AddrLo) || (reg_addr == AddrLoHi) ||
      (reg_addr == AddrEnd) || (reg_addr == AddrEndHi) || at_status || (reg_addr == AddrScrub);

  wire [31:0] cmd_new = strobe_merge(cmd_reg, reg_wdata, reg_strb) & CmdMask;
  wire [31:0] scrub_new = strobe_merge({8'd0, scrub_reg}, reg_wdata, reg_strb);
  wire go_bit = reg_strb[3] && reg_wdata[31];
  assign reg_error = at_status || (at_cmd && go_bit && (busy_reg || cmd_new[1:0] == 2'd0));
  wire go = reg_write && at_cmd && go_bit;

  always @(*) begin
    case (reg_addr)
      AddrCmd: reg_rdata = cmd_reg;
      AddrLo: reg_rdata = {lo_reg[31:6], 6'd0};
      AddrLoHi: reg_rdata = {24'd0, lo_hi_reg};
      AddrEnd: reg_rdata = {end_reg[31:6], 6'd0};
      AddrEndHi: reg_rdata = {24'd0, end_hi_reg};
      AddrStatus: reg_rdata = {29'd0, reclaim_reg, done_reg, maint_busy};
      AddrScrub: reg_rdata = {8'd0, scrub_reg};
      default: reg_rdata = 32'd0;
    endcase
  end

  // Registers, GO and completion
  wire all_done = &slice_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_reg <= 32'd0;
      lo_reg <= 32'd0;
      lo_hi_reg <= 8'd0;
      end_reg <= 32'd0;
      end_hi_reg <= 8'd0;
      scrub_reg <= 24'd0;
      busy_reg <= 1'b0;
      done_reg <= 1'b0;
      reclaim_reg <= 1'b0;
      slice_done_reg <= {NUM_SLICES{1'b0}};
      done_event_reg <= 1'b0;
      go_reg <= 1'b0;
      run_cmd_reg <= 32'd0;
      run_lo_reg <= {`BLL_LINE_W{1'b0}};
      run_hi_reg <= {`BLL_LINE_W{1'b0}};
    end else begin
      go_reg <= go;
      done_event_reg <= 1'b0;
      reclaim_reg <= |slice_mt_reclaim;
      if (reg_write) begin
        case (reg_addr)
          AddrCmd: cmd_reg <= cmd_new;
          AddrLo: lo_reg <= strobe_merge(lo_reg, reg_wdata, reg_strb) & 32'hFFFF_FFC0;
          AddrLoHi: lo_hi_reg <= reg_strb[0] ? reg_wdata[7:0] : lo_hi_reg;
          AddrEnd: end_reg <= strobe_merge(end_reg, reg_wdata, reg_strb) & 32'hFFFF_FFC0;
          AddrEndHi: end_hi_reg <= reg_strb[0] ? reg_wdata[7:0] : end_hi_reg;
          AddrScrub: scrub_reg <= scrub_new[23:0];
          default: begin
          end
        endcase
      end
      if (go) begin
        busy_reg <= 1'b1;
        done_reg <= 1'b0;
        slice_done_reg <= {NUM_SLICES{1'b0}};
        run_cmd_reg <= cmd_new;
        run_lo_reg <= {lo_hi_reg, lo_reg[31:6]};
        run_hi_reg <= {end_hi_reg, end_reg[31:6]};
      end else if (busy_reg && all_done) begin
        busy_reg <= 1'b0;
        done_reg <= 1'b1;
        done_event_reg <= 1'b1;
      end else begin
        slice_done_reg <= slice_done_reg | slice_mt_done;
      end
    end
  end

  assign mt_go = go_reg;
  assign mt_busy = busy_reg;

  // BUSY shows from the cycle in which the slices take the registered
  // broadcast, one cycle after mt_go. A GO is still refused from busy_reg.
  assign maint_busy = busy_reg && !go_reg;

  assign mt_op = run_cmd_reg[1:0];
  assign mt_scope = run_cmd_reg[3:2];
  assign mt_partid = run_cmd_reg[12:8];
  assign mt_way = run_cmd_reg[19:16];
  assign mt_lo_line = run_lo_reg;
  assign mt_hi_line = run_hi_reg;
  assign scrub_interval = scrub_reg;
  assign maint_done_event = done_event_reg;

  wire unused_fields = &{
    1'b0, run_cmd_reg[31:20], run_cmd_reg[15:13], run_cmd_reg[7:4], scrub_new[31:24]
  };

endmodule
