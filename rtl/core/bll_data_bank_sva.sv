// Sequencer and queue checks for bll_data_bank
module bll_data_bank_sva #(
    parameter integer BEATS  = 2,
    parameter integer BEAT_W = 1
) (
    input wire clk,
    input wire rst_n,
    input wire [2:0] state_reg,
    input wire from_read,
    input wire update_behind_read,
    input wire read_push,
    input wire read_queue_ready,
    input wire update_push,
    input wire update_queue_ready,
    input wire head_valid,
    input wire head_pop,
    input wire drain,
    input wire seq_read,
    input wire seq_write,
    input wire [BEATS-1:0] fix_pending_reg,
    input wire err_push,
    input wire err_ready_in,
    input wire iop_push,
    input wire iop_ready_in,
    input wire wres_push,
    input wire wres_ready_in,
    input wire fill_done_push,
    input wire fill_done_ready_in,
    input wire slot_alloc,
    input wire slot_free,
    input wire [1:0] open_ops_reg,
    input wire ret_valid,
    input wire ret_done,
    input wire lb_rd_valid,
    input wire lb_grant,
    input wire victim_grant,
    input wire victim_request,
    input wire lb_request,
    input wire ram_en,
    input wire ram_we,
    input wire spec_reg,
    input wire spec_take,
    input wire start_op,
    input wire give_way,
    input wire fill_started,
    input wire [2:0] yields_reg,
    input wire [BEAT_W-1:0] seq_row,
    input wire [BEAT_W-1:0] write_row
);

  // Checks start after time zero. The simulator's random start state can
  // show a clock edge there with rst_n high, before any reset was applied.
  wire checking = rst_n && ($time != 0);

  localparam [2:0] S_WRITE = 3'd3;
  localparam [2:0] S_VICTIM = 3'd4;
  localparam [2:0] S_LB_WAIT = 3'd5;
  localparam [2:0] S_FILL = 3'd6;

  // Queues never overflow
  a_read_queue_room :
  assert property (@(posedge clk) disable iff (!checking) read_push |-> read_queue_ready);

  a_update_queue_room :
  assert property (@(posedge clk) disable iff (!checking) update_push |-> update_queue_ready);

  a_err_queue_room :
  assert property (@(posedge clk) disable iff (!checking) err_push |-> err_ready_in);

  a_iop_queue_room :
  assert property (@(posedge clk) disable iff (!checking) iop_push |-> iop_ready_in);

  a_wres_queue_room :
  assert property (@(posedge clk) disable iff (!checking) wres_push |-> wres_ready_in);

  a_fill_done_queue_room :
  assert property (@(posedge clk) disable iff (!checking) fill_done_push |-> fill_done_ready_in);

  // An update never starts or ends while a read of its set and way waits
  a_update_after_reads :
  assert property (@(posedge clk) disable iff (!checking)
      (state_reg == 3'd0) && !from_read && (seq_read || seq_write || lb_rd_valid || head_pop) |->
      !update_behind_read);

  a_pop_needs_head :
  assert property (@(posedge clk) disable iff (!checking) head_pop |-> head_valid);

  // One RAM access a cycle, and fixes never meet a locked phase
  a_one_access :
  assert property (@(posedge clk) disable iff (!checking) !(drain && (seq_read || seq_write)));

  a_no_fix_in_locked_phase :
  assert property (@(posedge clk) disable iff (!checking)
      drain |-> (state_reg != S_WRITE && state_reg != S_VICTIM && state_reg != S_FILL));

  a_one_fix :
  assert property (@(posedge clk) disable iff (!checking) $onehot0(fix_pending_reg));

  // Every decided access reaches the RAM pins in the next cycle, and only a
  // read can go there without a decision
  a_ram_enable :
  assert property (@(posedge clk) disable iff (!checking)
      (drain || seq_read || seq_write) |=> ram_en);

  // The reset edge clears the write enable, so a write decided in a reset
  // cycle from the state before the reset never reaches the RAM.
  a_ram_write :
  assert property (@(posedge clk) disable iff (!checking) ram_we == $past(
      rst_n && (drain || seq_write)
  ));

  a_write_row :
  assert property (@(posedge clk) disable iff (!checking) seq_write |-> write_row == seq_row);

  a_early_read_only :
  assert property (@(posedge clk) disable iff (!checking) spec_reg |-> ram_en && !ram_we);

  a_early_read_taken_idle :
  assert property (@(posedge clk) disable iff (!checking)
      spec_take |-> spec_reg && (state_reg == 3'd0 || state_reg == S_LB_WAIT));

  // A waiting fill gives way to a read at the head, without the port, its
  // victim read-out done once, and never past four reads
  a_give_way_read_head :
  assert property (@(posedge clk) disable iff (!checking) give_way |-> head_valid && from_read);

  a_fill_keeps_head :
  assert property (@(posedge clk) disable iff (!checking)
      (state_reg == S_LB_WAIT && !give_way) || state_reg == S_FILL |-> !from_read);

  a_give_way_no_request :
  assert property (@(posedge clk) disable iff (!checking) give_way |-> !lb_request);

  a_victim_before_start :
  assert property (@(posedge clk) disable iff (!checking) state_reg == S_VICTIM |-> !fill_started);

  a_yields_bound :
  assert property (@(posedge clk) disable iff (!checking) yields_reg <= 3'd4);

  a_fill_holds_after_yields :
  assert property (@(posedge clk) disable iff (!checking)
      fill_started && yields_reg == 3'd4 |-> !start_op);

  // Locked phases run one row a cycle
  a_victim_streams :
  assert property (@(posedge clk) disable iff (!checking) state_reg == S_VICTIM |-> seq_read);

  a_fill_streams :
  assert property (@(posedge clk) disable iff (!checking) state_reg == S_FILL |-> seq_write);

  a_lb_read_owner :
  assert property (@(posedge clk) disable iff (!checking)
      lb_rd_valid |-> (state_reg == S_FILL || lb_grant));

  a_lb_grant_requested :
  assert property (@(posedge clk) disable iff (!checking) lb_grant |-> lb_request);

  a_victim_grant_requested :
  assert property (@(posedge clk) disable iff (!checking) victim_grant |-> victim_request);

  // Return slots
  a_slot_alloc_free :
  assert property (@(posedge clk) disable iff (!checking) slot_alloc |-> slot_free);

  a_ret_done_ready :
  assert property (@(posedge clk) disable iff (!checking) ret_done |-> ret_valid);

  a_open_ops_bound :
  assert property (@(posedge clk) disable iff (!checking) open_ops_reg <= 2'd2);

endmodule

bind bll_data_bank bll_data_bank_sva #(
    .BEATS (BEATS),
    .BEAT_W(BEAT_W)
) u_bll_data_bank_sva (
    .clk(clk),
    .rst_n(rst_n),
    .state_reg(state_reg),
    .from_read(u_queues.from_read),
    .update_behind_read(u_queues.update_behind_read),
    .read_push(u_queues.read_push),
    .read_queue_ready(u_queues.read_queue_ready),
    .update_push(u_queues.update_push),
    .update_queue_ready(u_queues.update_queue_ready),
    .head_valid(head_valid),
    .head_pop(head_pop),
    .drain(drain),
    .seq_read(seq_read),
    .seq_write(seq_write),
    .fix_pending_reg(fix_pending_reg),
    .err_push(err_push),
    .err_ready_in(u_results.err_ready_in),
    .iop_push(iop_push),
    .iop_ready_in(u_results.iop_ready_in),
    .wres_push(wres_push),
    .wres_ready_in(u_results.wres_ready_in),
    .fill_done_push(fill_done_push),
    .fill_done_ready_in(u_results.fill_done_ready_in),
    .slot_alloc(slot_alloc),
    .slot_free(slot_free),
    .open_ops_reg(u_results.open_ops_reg),
    .ret_valid(ret_valid),
    .ret_done(ret_done),
    .lb_rd_valid(lb_rd_valid),
    .lb_grant(lb_grant),
    .victim_grant(victim_grant),
    .victim_request(victim_request),
    .lb_request(lb_request),
    .ram_en(ram_en),
    .ram_we(ram_we),
    .spec_reg(spec_reg),
    .spec_take(spec_take),
    .start_op(start_op),
    .give_way(give_way),
    .fill_started(fill_started),
    .yields_reg(u_seq.yields_reg),
    .seq_row(seq_row),
    .write_row(write_row)
);
