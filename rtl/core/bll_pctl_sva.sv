// Checkers for the partition controller
module bll_pctl_sva (
    input wire clk,
    input wire rst_n,
    input wire upd_req,
    input wire upd_grant,
    input wire upd_wr_valid,
    input wire [19:0] upd_wr_addr,
    input wire upd_go,
    input wire umon_rd_valid,
    input wire [4:0] umon_rd_entry,
    input wire pctl_done,
    input wire busy,
    input wire [31:0] cycle_count,
    input wire div_start,
    input wire div_saturate,
    input wire div_busy,
    input wire div_done
);

  localparam [31:0] DecisionBudget = 32'd20000;

  wire unused_address = &{1'b0, upd_wr_addr[9:5], upd_wr_addr[2]};

  // Update words and GO only on a granted bus, on consecutive cycles
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (upd_wr_valid || upd_go) |-> upd_grant);
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) !(upd_wr_valid && upd_go));
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) upd_go |-> !upd_req);
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      upd_wr_valid |=> (upd_wr_valid || upd_go));

  // Words go only to GUARANTEE and CEILING of PART_CFG
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      upd_wr_valid |-> (upd_wr_addr[19:10] == 10'h004) && (upd_wr_addr[4:3] == 2'b00) &&
      (upd_wr_addr[1:0] == 2'b00));

  // Read-out asks for hits and misses only
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      umon_rd_valid |-> umon_rd_entry <= 5'd16);

  // Divider: starts only when idle, answers once, in 1 or 33 cycles
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) div_start |-> !div_busy);
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) div_done |-> !div_busy);
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      div_start && div_saturate |=> div_done);
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      div_start && !div_saturate |=> div_busy [* 32] ##1 div_done);

  // Decision budget and a one-cycle done pulse
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      busy |-> cycle_count < DecisionBudget);
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) pctl_done |=> !pctl_done);

endmodule

bind bll_pctl bll_pctl_sva u_pctl_sva (
    .clk(clk),
    .rst_n(rst_n),
    .upd_req(upd_req),
    .upd_grant(upd_grant),
    .upd_wr_valid(upd_wr_valid),
    .upd_wr_addr(upd_wr_addr),
    .upd_go(upd_go),
    .umon_rd_valid(umon_rd_valid),
    .umon_rd_entry(umon_rd_entry),
    .pctl_done(pctl_done),
    .busy(u_regs.busy_reg),
    .cycle_count(cycle_count_reg),
    .div_start(u_div.start),
    .div_saturate(u_div.saturate),
    .div_busy(u_div.busy),
    .div_done(u_div.done)
);
