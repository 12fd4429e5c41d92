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
    input wire div_reset,
    input wire div_short,
    input wire div_saturate,
    input wire div_busy,
    input wire div_done,
    input wire score_done,
    input wire score_best_valid,
    input wire finish,
    input wire rebuilt,
    input wire [1:0] chosen_kind,
    input wire [3:0] chosen_m,
    input wire decision_start,
    input wire narrow_state,
    input wire rebuild_done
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

  // Divider: starts only when idle, answers once, in 1, 25 or 33 cycles.
  // An aborted decision resets the divider, which drops its answer.
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) div_start |-> !div_busy);
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) div_done |-> !div_busy);
  assert property (@(posedge clk) disable iff (!rst_n || div_reset || $time == 0)
      div_start && div_saturate |=> div_done);
  assert property (@(posedge clk) disable iff (!rst_n || div_reset || $time == 0)
      div_start && !div_saturate && !div_short |=> div_busy [* 32] ##1 div_done);
  assert property (@(posedge clk) disable iff (!rst_n || div_reset || $time == 0)
      div_start && !div_saturate && div_short |=> div_busy [* 24] ##1 div_done);

  // Sharing alone always qualifies, so step 7 ends with a chosen round
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) score_done |-> score_best_valid);

  // The partition array holds the chosen round's partitions when the results
  // are written, so after a wide rebuild a primary round needs the narrow one
  reg narrow_seen_reg;
  always @(posedge clk) begin
    if (!rst_n || decision_start) begin
      narrow_seen_reg <= 1'b0;
    end else if (narrow_state && rebuild_done) begin
      narrow_seen_reg <= 1'b1;
    end
  end
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      finish && rebuilt && chosen_kind == 2'd0 && chosen_m != 4'd0 |-> narrow_seen_reg);
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      finish && (chosen_kind != 2'd0 || chosen_m == 4'd0) |-> !narrow_seen_reg);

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
    .div_reset(sub_abort),
    .div_short(u_div.short),
    .div_saturate(u_div.saturate),
    .div_busy(u_div.busy),
    .div_done(u_div.done),
    .score_done(score_done),
    .score_best_valid(u_score.best_valid_reg),
    .finish(finish),
    .rebuilt(rebuilt_reg),
    .chosen_kind(chosen_kind),
    .chosen_m(chosen_m),
    .decision_start(decision_start),
    .narrow_state(state_reg == 4'd9),
    .rebuild_done(plan_rebuild_done)
);
