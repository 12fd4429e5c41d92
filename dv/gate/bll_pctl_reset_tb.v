// Reset from X of the synthesized bll_pctl netlist
`timescale 1ns / 10ps

module bll_pctl_reset_tb;

  localparam integer ResetCycles = 4;
  localparam integer CheckCycles = 200;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  // Inputs
  reg pctl_reg_valid = 1'b0;
  reg pctl_reg_write = 1'b0;
  reg [7:0] pctl_reg_addr = 8'd0;
  reg [31:0] pctl_reg_wdata = 32'd0;
  reg [3:0] pctl_reg_strb = 4'd0;
  reg epoch_boundary = 1'b0;
  reg [1023:0] inst_count = {32{32'h0001_0000}};
  reg [255:0] part_weight = {32{8'd1}};
  reg [47:0] umon_bind_active = 48'd0;
  reg [255:0] umon_rd_data = 256'd0;
  reg upd_grant = 1'b0;
  reg commit_pending = 1'b0;
  reg commit_rejected = 1'b0;
  reg cfg_apply = 1'b0;

  // Outputs
  wire [31:0] pctl_reg_rdata;
  wire pctl_reg_err;
  wire umon_rd_valid;
  wire [2:0] umon_rd_monitor;
  wire [4:0] umon_rd_entry;
  wire upd_req;
  wire upd_wr_valid;
  wire [19:0] upd_wr_addr;
  wire [31:0] upd_wr_data;
  wire upd_go;
  wire pctl_enable;
  wire pctl_done;

  bll_pctl u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .pctl_reg_valid(pctl_reg_valid),
      .pctl_reg_write(pctl_reg_write),
      .pctl_reg_addr(pctl_reg_addr),
      .pctl_reg_wdata(pctl_reg_wdata),
      .pctl_reg_strb(pctl_reg_strb),
      .pctl_reg_rdata(pctl_reg_rdata),
      .pctl_reg_err(pctl_reg_err),
      .epoch_boundary(epoch_boundary),
      .inst_count(inst_count),
      .part_weight(part_weight),
      .umon_bind_active(umon_bind_active),
      .umon_rd_valid(umon_rd_valid),
      .umon_rd_monitor(umon_rd_monitor),
      .umon_rd_entry(umon_rd_entry),
      .umon_rd_data(umon_rd_data),
      .upd_req(upd_req),
      .upd_grant(upd_grant),
      .upd_wr_valid(upd_wr_valid),
      .upd_wr_addr(upd_wr_addr),
      .upd_wr_data(upd_wr_data),
      .upd_go(upd_go),
      .commit_pending(commit_pending),
      .commit_rejected(commit_rejected),
      .cfg_apply(cfg_apply),
      .pctl_enable(pctl_enable),
      .pctl_done(pctl_done)
  );

  always #5 clk = !clk;

  wire [6:0] control = {pctl_reg_err, umon_rd_valid, upd_req, upd_wr_valid, upd_go, pctl_enable,
                        pctl_done};

  integer cycle;
  initial begin
    repeat (ResetCycles) @(posedge clk);
    #1 rst_n = 1'b1;

    // Control outputs sampled between edges, from the first cycle out of reset
    for (cycle = 0; cycle < CheckCycles; cycle = cycle + 1) begin
      @(negedge clk);
      if (^control === 1'bx) begin
        $display("FAIL: control outputs %b unknown %0d cycles after reset", control, cycle);
        $fatal(1);
      end
      if (cycle == 8) begin
        epoch_boundary = 1'b1;
      end else begin
        epoch_boundary = 1'b0;
      end
    end
    $display("PASS: bll_pctl control outputs known for %0d cycles after reset", CheckCycles);
    $finish;
  end

endmodule
