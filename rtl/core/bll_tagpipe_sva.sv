`include "bll_defs.vh"

// Checks for bll_tagpipe: handshakes, interlock, queues, locks and victims
module bll_tagpipe_sva #(
    parameter integer SET_W = 11
) (
    input wire clk,
    input wire rst_n,
    input wire init_done,

    input wire ig_req_valid,
    input wire ig_req_ready,
    input wire fq_req_valid,
    input wire fq_req_ready,
    input wire dt_iop_valid,
    input wire dt_iop_ready,
    input wire mt_iop_valid,
    input wire mt_iop_ready,
    input wire dt_rmw_valid,

    input wire                  tp_rsp_valid,
    input wire [`BLL_RSP_W-1:0] tp_rsp_code,
    input wire                  mop_valid,
    input wire [`BLL_MOP_W-1:0] mop_op,
    input wire                  mop_installed,
    input wire [`BLL_WAY_W-1:0] mop_way,
    input wire                  dop_valid,
    input wire [`BLL_DOP_W-1:0] dop_op,
    input wire [     SET_W-1:0] dop_set,
    input wire [`BLL_WAY_W-1:0] dop_way,
    input wire [`BLL_BANKS-1:0] dt_bank_afull,
    input wire                  occ_inc_valid,
    input wire                  occ_dec_valid,

    // internal state
    input wire                 t1_valid_reg,
    input wire                 t2_valid_reg,
    input wire                 t3_valid_reg,
    input wire                 t4_valid_reg,
    input wire                 wr_valid_reg,
    input wire [    SET_W-1:0] t1_set,
    input wire [    SET_W-1:0] t2_set,
    input wire [    SET_W-1:0] t3_set,
    input wire [    SET_W-1:0] t4_set,
    input wire [    SET_W-1:0] wr_set_reg,
    input wire [          2:0] t4_src,
    input wire [          3:0] stage_writer,
    input wire [4*`BLL_LINE_W-1:0] stage_line,
    input wire                 sc_push_valid,
    input wire                 sc_push_ready,
    input wire [          5:0] grant,
    input wire [`BLL_WAYS-1:0] t3_hit_mask,
    input wire [         11:0] wq_count_all,
    input wire [         15:0] slot_valid_all,
    input wire [ 16*SET_W-1:0] slot_set_all,
    input wire [          7:0] lock_valid,
    input wire [  8*SET_W-1:0] lock_set,
    input wire [          3:0] lock_count,
    input wire [          3:0] lock_reserved_reg,

    input wire [`BLL_WAYS*`BLL_TAG_ENTRY_W-1:0] t4_entries_reg,
    input wire [                 `BLL_WAYS-1:0] t4_over_ceiling_mask_reg,
    input wire [                 `BLL_WAYS-1:0] t4_over_guarantee_mask_reg,
    input wire [                 `BLL_WAYS-1:0] t4_own_mask_reg,
    input wire                                  t4_own_only_reg,
    input wire                                  t4_hit_reg
);

  localparam integer ENTRY_W = `BLL_TAG_ENTRY_W;
  localparam integer VALID_BIT = 30;
  localparam [2:0] CODE_FILL = 3'd1;
  localparam [2:0] CODE_IG = 3'd4;

  // Checks start after time zero. The simulator's random start state can
  // show a clock edge there with rst_n high, before any reset was applied.
  wire checking = rst_n && ($time != 0);

  // Nothing is taken before the init walk ends
  a_no_take_before_init :
  assert property (@(posedge clk) disable iff (!checking)
      !init_done |-> !ig_req_ready && !fq_req_ready && !dt_iop_ready && !mt_iop_ready);

  a_init_done_holds :
  assert property (@(posedge clk) disable iff (!checking) init_done |=> init_done);

  a_no_lookup_before_init :
  assert property (@(posedge clk) disable iff (!checking) !init_done |-> grant == 6'd0);

  // One grant a cycle
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!checking) $onehot0(grant));

  // Two requests of one set in T1 to T4 are reads of different lines
  wire [4:0] stage_valid = {wr_valid_reg, t4_valid_reg, t3_valid_reg, t2_valid_reg, t1_valid_reg};
  wire [5*SET_W-1:0] stage_set = {wr_set_reg, t4_set, t3_set, t2_set, t1_set};
  reg interlock_ok;
  integer first;
  integer second;
  always @(*) begin
    interlock_ok = 1'b1;
    for (first = 0; first < 4; first = first + 1) begin
      for (second = first + 1; second < 4; second = second + 1) begin
        if (stage_valid[first] && stage_valid[second] &&
            (stage_set[first*SET_W+:SET_W] == stage_set[second*SET_W+:SET_W]) &&
            (stage_writer[first] || stage_writer[second] ||
             (stage_line[first*`BLL_LINE_W+:`BLL_LINE_W] ==
              stage_line[second*`BLL_LINE_W+:`BLL_LINE_W]))) begin
          interlock_ok = 1'b0;
        end
      end
    end
  end

  a_interlock :
  assert property (@(posedge clk) disable iff (!checking) interlock_ok);

  // A queued row and a tag writer of its set never overlap, and a new row of
  // a set replaces the queued one
  reg queue_overlap;
  reg queue_duplicate;
  reg lock_duplicate;
  integer slot;
  integer stage;
  integer other;
  always @(*) begin
    queue_overlap   = 1'b0;
    queue_duplicate = 1'b0;
    lock_duplicate  = 1'b0;
    for (slot = 0; slot < 16; slot = slot + 1) begin
      for (stage = 0; stage < 4; stage = stage + 1) begin
        if (slot_valid_all[slot] && stage_valid[stage] && stage_writer[stage] &&
            (slot_set_all[slot*SET_W+:SET_W] == stage_set[stage*SET_W+:SET_W])) begin
          queue_overlap = 1'b1;
        end
      end
      for (other = slot + 1; other < 16; other = other + 1) begin
        if (slot_valid_all[slot] && slot_valid_all[other] &&
            (slot_set_all[slot*SET_W+:SET_W] == slot_set_all[other*SET_W+:SET_W])) begin
          queue_duplicate = 1'b1;
        end
      end
    end
    for (slot = 0; slot < 8; slot = slot + 1) begin
      for (other = slot + 1; other < 8; other = other + 1) begin
        if (lock_valid[slot] && lock_valid[other] &&
            (lock_set[slot*SET_W+:SET_W] == lock_set[other*SET_W+:SET_W])) begin
          lock_duplicate = 1'b1;
        end
      end
    end
  end

  a_no_writer_over_queued_write :
  assert property (@(posedge clk) disable iff (!checking) !queue_overlap);

  a_one_queued_write_per_set :
  assert property (@(posedge clk) disable iff (!checking) !queue_duplicate);

  a_one_lock_per_set :
  assert property (@(posedge clk) disable iff (!checking) !lock_duplicate);

  // Queue and lock bounds
  genvar bank;
  generate
    for (bank = 0; bank < 4; bank = bank + 1) begin : g_queue
      a_queue_bound :
      assert property (@(posedge clk) disable iff (!checking)
          wq_count_all[bank*3+:3] <= `BLL_TAG_WQ_DEPTH);

      a_queue_room_for_write :
      assert property (@(posedge clk) disable iff (!checking)
          wr_valid_reg && (wr_set_reg[1:0] == bank) |-> wq_count_all[bank*3+:3] < `BLL_TAG_WQ_DEPTH);
    end
  endgenerate

  a_lock_bound :
  assert property (@(posedge clk) disable iff (!checking)
      ({1'b0, lock_count} + {1'b0, lock_reserved_reg}) <= 5'd8);

  // At most one hit way
  a_hit_onehot :
  assert property (@(posedge clk) disable iff (!checking) t3_valid_reg |-> $onehot0(t3_hit_mask));

  // A fill pass never finds its own line
  a_fill_misses :
  assert property (@(posedge clk) disable iff (!checking)
      t4_valid_reg && (t4_src == CODE_FILL) |-> !t4_hit_reg);

  // Victims: another owner's line only when the flags say it may go, and no
  // other owner's line or free way while the requester is held to its own lines
  wire [ENTRY_W-1:0] victim_entry = t4_entries_reg[mop_way*ENTRY_W+:ENTRY_W];
  wire installing = mop_valid && (mop_op == `BLL_MOP_FILL_DONE) && mop_installed;

  a_victim_over_quota :
  assert property (@(posedge clk) disable iff (!checking)
      installing && victim_entry[VALID_BIT] && !t4_own_mask_reg[mop_way] |->
      t4_over_ceiling_mask_reg[mop_way] || t4_over_guarantee_mask_reg[mop_way]);

  a_victim_own_at_ceiling :
  assert property (@(posedge clk) disable iff (!checking)
      installing && t4_own_only_reg |-> victim_entry[VALID_BIT] && t4_own_mask_reg[mop_way]);

  // Operations and responses
  a_fill_pairs :
  assert property (@(posedge clk) disable iff (!checking)
      dop_valid && (dop_op == `BLL_DOP_FILL) |-> installing && (dop_way == mop_way));

  a_ingress_answered :
  assert property (@(posedge clk) disable iff (!checking)
      t4_valid_reg && (t4_src == CODE_IG) |-> tp_rsp_valid);

  a_fill_decided :
  assert property (@(posedge clk) disable iff (!checking)
      t4_valid_reg && (t4_src == CODE_FILL) |-> mop_valid && (mop_op == `BLL_MOP_FILL_DONE));

  a_outputs_only_from_t4 :
  assert property (@(posedge clk) disable iff (!checking)
      !t4_valid_reg |-> !tp_rsp_valid && !mop_valid && !dop_valid && !occ_inc_valid && !occ_dec_valid);

  // A data operation passed T0 four cycles ago while its bank had room. A
  // reset in those cycles empties the pipeline, so an operation behind one
  // is an error too, and the bank flags sampled before it are never used.
  reg [`BLL_BANKS-1:0] afull_history[0:3];
  reg [3:0] checked_history_reg;
  integer age;
  always @(posedge clk) begin
    afull_history[0] <= dt_bank_afull;
    for (age = 1; age < 4; age = age + 1) begin
      afull_history[age] <= afull_history[age-1];
    end
    checked_history_reg <= {checked_history_reg[2:0], checking};
  end

  wire [`BLL_BANKS-1:0] afull_at_t0 = afull_history[3];

  a_data_bank_room :
  assert property (@(posedge clk) disable iff (!checking)
      dop_valid |-> checked_history_reg == 4'hf && !afull_at_t0[dop_set[1:0]]);

  a_data_set_from_t4 :
  assert property (@(posedge clk) disable iff (!checking) dop_valid |-> dop_set == t4_set);

  a_late_accept_is_write_hit :
  assert property (@(posedge clk) disable iff (!checking)
      tp_rsp_valid && (tp_rsp_code == `BLL_RSP_ACCEPT_LATE) |->
      dop_valid && (dop_op == `BLL_DOP_WRITE));

  // Inputs from the other units
  a_ig_held :
  assert property (@(posedge clk) disable iff (!checking)
      ig_req_valid && !ig_req_ready |=> ig_req_valid);

  a_fill_held :
  assert property (@(posedge clk) disable iff (!checking)
      fq_req_valid && !fq_req_ready |=> fq_req_valid);

  a_iop_held :
  assert property (@(posedge clk) disable iff (!checking)
      dt_iop_valid && !dt_iop_ready |=> dt_iop_valid);

  a_mt_held :
  assert property (@(posedge clk) disable iff (!checking)
      mt_iop_valid && !mt_iop_ready |=> mt_iop_valid);

  // The stash-clear holder always has room for a read hit's request
  a_stash_clear_room :
  assert property (@(posedge clk) disable iff (!checking) sc_push_valid |-> sc_push_ready);

  a_rmw_has_lock :
  assert property (@(posedge clk) disable iff (!checking) dt_rmw_valid |-> |lock_valid);

endmodule

bind bll_tagpipe bll_tagpipe_sva #(
    .SET_W(SET_W)
) u_bll_tagpipe_sva (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .ig_req_valid(ig_req_valid),
    .ig_req_ready(ig_req_ready),
    .fq_req_valid(fq_req_valid),
    .fq_req_ready(fq_req_ready),
    .dt_iop_valid(dt_iop_valid),
    .dt_iop_ready(dt_iop_ready),
    .mt_iop_valid(mt_iop_valid),
    .mt_iop_ready(mt_iop_ready),
    .dt_rmw_valid(dt_rmw_valid),
    .tp_rsp_valid(tp_rsp_valid),
    .tp_rsp_code(tp_rsp_code),
    .mop_valid(mop_valid),
    .mop_op(mop_op),
    .mop_installed(mop_installed),
    .mop_way(mop_way),
    .dop_valid(dop_valid),
    .dop_op(dop_op),
    .dop_set(dop_set),
    .dop_way(dop_way),
    .dt_bank_afull(dt_bank_afull),
    .occ_inc_valid(occ_inc_valid),
    .occ_dec_valid(occ_dec_valid),
    .t1_valid_reg(t1_valid_reg),
    .t2_valid_reg(t2_valid_reg),
    .t3_valid_reg(t3_valid_reg),
    .t4_valid_reg(t4_valid_reg),
    .wr_valid_reg(wr_valid),
    .t1_set(t1_set),
    .t2_set(t2_set),
    .t3_set(t3_set),
    .t4_set(t4_set),
    .wr_set_reg(wr_set),
    .t4_src(t4_src),
    .stage_writer({t4_writer, t3_writer, t2_writer, t1_writer}),
    .stage_line({
      t4_payload_reg[P_LINE+:LINE_W],
      t3_payload_reg[P_LINE+:LINE_W],
      t2_payload_reg[P_LINE+:LINE_W],
      t1_payload_reg[P_LINE+:LINE_W]
    }),
    .sc_push_valid(sc_push_valid),
    .sc_push_ready(u_admit.sc_push_room),
    .grant(u_admit.grant),
    .t3_hit_mask(t3_hit_mask),
    .wq_count_all(wq_count_all),
    .slot_valid_all(slot_valid_all),
    .slot_set_all(slot_set_all),
    .lock_valid(u_admit.lock_valid),
    .lock_set(u_admit.lock_set),
    .lock_count(u_admit.lock_count),
    .lock_reserved_reg(u_admit.lock_reserved_reg),
    .t4_entries_reg(t4_entries),
    .t4_over_ceiling_mask_reg(t4_over_ceiling_mask),
    .t4_over_guarantee_mask_reg(t4_over_guarantee_mask),
    .t4_own_mask_reg(t4_own_mask),
    .t4_own_only_reg(t4_own_only_reg),
    .t4_hit_reg(t4_hit)
);
