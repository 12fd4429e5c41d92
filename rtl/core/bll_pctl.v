`include "bll_defs.vh"

// Partition controller. Body to follow, the ports are final.
module bll_pctl #(
    parameter integer NUM_SLICES  = 8,
    parameter integer PARTID_W    = 5,
    parameter integer NUM_PARTIDS = 1 << PARTID_W,
    parameter integer UMON_RD_LAT = `BLL_UMON_RD_LAT
) (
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

    // inputs from the register block
    input wire                     epoch_boundary,
    input wire [NUM_PARTIDS*32-1:0] inst_count,
    input wire [ NUM_PARTIDS*8-1:0] part_weight,
    input wire [              47:0] umon_bind_active,

    // monitor read-out
    output wire                     umon_rd_valid,
    output wire [              2:0] umon_rd_monitor,
    output wire [              4:0] umon_rd_entry,
    input  wire [NUM_SLICES*32-1:0] umon_rd_data,

    // updates through the configuration bus
    output wire                       upd_req,
    input  wire                       upd_grant,
    output wire                       upd_wr_valid,
    output wire [`BLL_APB_ADDR_W-1:0] upd_wr_addr,
    output wire [               31:0] upd_wr_data,
    output wire                       upd_go,
    input  wire                       commit_pending,
    input  wire                       commit_rejected,
    input  wire                       cfg_apply,

    output wire pctl_enable,
    output wire pctl_done
);

  assign pctl_reg_rdata = 32'd0;
  assign pctl_reg_err = 1'b0;
  assign umon_rd_valid = 1'b0;
  assign umon_rd_monitor = 3'd0;
  assign umon_rd_entry = 5'd0;
  assign upd_req = 1'b0;
  assign upd_wr_valid = 1'b0;
  assign upd_wr_addr = {`BLL_APB_ADDR_W{1'b0}};
  assign upd_wr_data = 32'd0;
  assign upd_go = 1'b0;
  assign pctl_enable = 1'b0;
  assign pctl_done = 1'b0;

  wire unused_inputs = &{
    1'b0,
    clk,
    rst_n,
    pctl_reg_valid,
    pctl_reg_write,
    pctl_reg_addr,
    pctl_reg_wdata,
    pctl_reg_strb,
    epoch_boundary,
    inst_count,
    part_weight,
    umon_bind_active,
    umon_rd_data,
    upd_grant,
    commit_pending,
    commit_rejected,
    cfg_apply
  };

endmodule
