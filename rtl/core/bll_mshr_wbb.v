`include "bll_defs.vh"

// The 32-entry writeback buffer and the write records (96 in srv, 64 in edge). A buffer entry holds
// line data until the egress releases it after the last W beat, and its record
// holds the line address until memory's B. Records of one line go to memory in
// allocation order, and a miss waits on every record of its line that was valid
// when it was allocated, which is a level that a B simply clears.
module bll_mshr_wbb #(
    parameter integer DATA_W      = 256,
    parameter integer PARTID_W    = 5,
    parameter integer NUM_WREC    = `BLL_SRV_NUM_WREC,
    parameter integer NUM_PARTIDS = 1 << PARTID_W,
    parameter integer BEATS       = `BLL_LINE_BITS / DATA_W,
    parameter integer BEAT_W      = (BEATS > 2) ? 2 : 1,
    parameter integer WORDS_BEAT  = DATA_W / 64
) (
    input wire clk,
    input wire rst_n,

    // CAM query (T2) and registered result (T3)
    input  wire                      cam_valid,
    input  wire [   `BLL_LINE_W-1:0] cam_line,
    output wire                      cam_wrec_hit,
    output wire                      cam_wrec_full,
    output wire [`BLL_WBB_IDX_W-1:0] cam_wrec_wbb,

    // T4 operations
    input wire                       write_thru_valid,
    input wire                       write_thru_mark,
    input wire                       evict_valid,
    input wire                       alloc_read_valid,
    input wire                       alloc_read_copy,
    input wire [`BLL_MSHR_IDX_W-1:0] alloc_mshr,
    input wire [    `BLL_LINE_W-1:0] mop_line,
    input wire [       PARTID_W-1:0] mop_partid,
    input wire [`BLL_LINE_BYTES-1:0] mop_mask,
    input wire [ `BLL_LINE_BITS-1:0] mop_wdata,
    input wire [ `BLL_WBB_IDX_W-1:0] mop_copy_wbb,
    input wire [ `BLL_WBB_IDX_W-1:0] mop_wbb,
    input wire [    `BLL_LINE_W-1:0] mop_victim_line,
    input wire [       PARTID_W-1:0] mop_victim_partid,

    // levels
    output wire                       mshr_wbb_ok,
    output wire [ `BLL_WBB_IDX_W-1:0] mshr_wbb_free,
    output wire [  `BLL_NUM_MSHR-1:0] mshr_blocked,
    output wire [`BLL_WREC_IDX_W-1:0] write_thru_wrec,

    // fill credits
    input  wire                       credit_req,
    output wire                       credit_grant,
    output wire [ `BLL_WBB_IDX_W-1:0] credit_wbb,
    output wire [`BLL_WREC_IDX_W-1:0] credit_wrec,
    input  wire                       conv_valid,
    input  wire [                1:0] conv_kind,
    input  wire [ `BLL_WBB_IDX_W-1:0] conv_wbb,
    input  wire [`BLL_WREC_IDX_W-1:0] conv_wrec,
    input  wire [    `BLL_LINE_W-1:0] conv_line,
    input  wire [       PARTID_W-1:0] conv_partid,
    input  wire [`BLL_LINE_BYTES-1:0] conv_mask,

    // write-through lines from the line buffers
    input  wire                      wt_wr_valid,
    output wire                      wt_wr_ready,
    input  wire [`BLL_WBB_IDX_W-1:0] wt_wr_wbb,
    input  wire [`BLL_LINE_BITS-1:0] wt_wr_data,

    // victim rows from the data unit
    input wire                      wbb_wr_valid,
    input wire [`BLL_WBB_IDX_W-1:0] wbb_wr_idx,
    input wire [        BEAT_W-1:0] wbb_wr_beat,
    input wire [        DATA_W-1:0] wbb_wr_data,
    input wire [    WORDS_BEAT-1:0] wbb_wr_poison,
    input wire                      wbb_wr_last,

    // memory writes
    output wire [    NUM_PARTIDS-1:0] mw_pending,
    output wire [    NUM_PARTIDS-1:0] mw_urgent,
    input  wire                       mw_take,
    input  wire [       PARTID_W-1:0] mw_take_partid,
    output wire [`BLL_WREC_IDX_W-1:0] mw_wrec,
    output wire [ `BLL_WBB_IDX_W-1:0] mw_wbb,
    output wire [    `BLL_LINE_W-1:0] mw_line,
    output wire [`BLL_LINE_BYTES-1:0] mw_mask,
    input  wire                       mw_id_free,
    input  wire                       wbb_rd_valid,
    input  wire [ `BLL_WBB_IDX_W-1:0] wbb_rd_idx,
    input  wire [         BEAT_W-1:0] wbb_rd_beat,
    output wire [         DATA_W-1:0] wbb_rd_data,
    output wire [     WORDS_BEAT-1:0] wbb_rd_poison,
    input  wire                       wbb_release_valid,
    input  wire [ `BLL_WBB_IDX_W-1:0] wbb_release_idx,
    input  wire                       mem_b_valid,
    input  wire [`BLL_WREC_IDX_W-1:0] mem_b_wrec,
    input  wire                       mem_b_err,
    output wire                       b_err_valid,
    output wire [    `BLL_LINE_W-1:0] b_err_line,
    output wire [       PARTID_W-1:0] b_err_partid,

    // copies into the line buffers
    input  wire                       copy_req_valid,
    output wire                       copy_req_ready,
    input  wire [`BLL_MSHR_IDX_W-1:0] copy_req_mshr,
    input  wire [  `BLL_LB_IDX_W-1:0] copy_req_lb,
    input  wire [ `BLL_WBB_IDX_W-1:0] copy_req_wbb,
    output wire                       copy_done_valid,
    output wire [`BLL_MSHR_IDX_W-1:0] copy_done_mshr,
    output wire [  `BLL_LB_IDX_W-1:0] copy_done_lb,
    output wire                       copy_wr_valid,
    input  wire                       copy_wr_ready,
    output wire [  `BLL_LB_IDX_W-1:0] copy_wr_lb,
    output wire [         BEAT_W-1:0] copy_wr_beat,
    output wire [         DATA_W-1:0] copy_wr_data,
    output wire [     WORDS_BEAT-1:0] copy_wr_poison,

    // walk-end snapshot for MAINT_DONE
    input  wire mt_snap,
    input  wire conv_tracked,
    output wire mt_records_pending
);

  localparam integer NumWbb = `BLL_NUM_WBB;
  localparam integer NumWrec = NUM_WREC;
  localparam integer NumMshr = `BLL_NUM_MSHR;
  localparam integer WbbW = `BLL_WBB_IDX_W;
  localparam integer WrecW = $clog2(NUM_WREC);
  localparam integer WrecPortW = `BLL_WREC_IDX_W;
  localparam integer MshrW = `BLL_MSHR_IDX_W;
  localparam integer LineW = `BLL_LINE_W;
  localparam integer LineBytes = `BLL_LINE_BYTES;

  localparam [1:0] RecFree = 2'd0;
  localparam [1:0] RecReserved = 2'd1;
  localparam [1:0] RecLive = 2'd2;
  localparam [1:0] RecSent = 2'd3;

  localparam [1:0] ConvReturn = 2'd0;
  localparam [1:0] ConvVictim = 2'd1;
  localparam [1:0] ConvMerged = 2'd3;

  // Write records
  reg [1:0] rec_state_reg[0:NumWrec-1];
  reg [LineW-1:0] rec_line_reg[0:NumWrec-1];
  reg [PARTID_W-1:0] rec_partid_reg[0:NumWrec-1];
  reg [WbbW-1:0] rec_wbb_reg[0:NumWrec-1];
  reg [WrecW-1:0] rec_older_reg[0:NumWrec-1];
  reg [MshrW-1:0] rec_link_mshr_reg[0:NumWrec-1];
  reg [NumWrec-1:0] rec_has_data_reg;
  reg [NumWrec-1:0] rec_waits_reg;
  reg [NumWrec-1:0] rec_superseded_reg;
  reg [NumWrec-1:0] rec_link_reg;
  reg [NumWrec-1:0] rec_exempt_reg;
  reg [NumWrec-1:0] rec_wait_reg;

  // Writeback buffer entries
  reg [NumWbb-1:0] wbb_busy_reg;
  reg [NumWbb-1:0] wbb_ready_reg;
  reg [NumWbb-1:0] wbb_released_reg;
  reg [NumWbb-1:0] wbb_copy_pin_reg;
  reg [LineBytes-1:0] wbb_mask_reg[0:NumWbb-1];
  reg [WrecW-1:0] wbb_rec_reg[0:NumWbb-1];
  wire [WbbW-1:0] copy_done_wbb;

  // Priority encoders, shallow as in the MSHR table
  function automatic [WbbW:0] first_wbb;
    input [NumWbb-1:0] vector;
    reg [NumWbb-1:0] lowest;
    integer bit_index;
    begin
      lowest = vector & (~vector + 1'b1);
      first_wbb = {|vector, {WbbW{1'b0}}};
      for (bit_index = 0; bit_index < NumWbb; bit_index = bit_index + 1) begin
        first_wbb[WbbW-1:0] = first_wbb[WbbW-1:0] | ({WbbW{lowest[bit_index]}} & bit_index[WbbW-1:0]);
      end
    end
  endfunction

  function automatic [WrecW:0] first_wrec;
    input [NumWrec-1:0] vector;
    reg [NumWrec-1:0] lowest;
    integer bit_index;
    begin
      lowest = vector & (~vector + 1'b1);
      first_wrec = {|vector, {WrecW{1'b0}}};
      for (bit_index = 0; bit_index < NumWrec; bit_index = bit_index + 1) begin
        first_wrec[WrecW-1:0] = first_wrec[WrecW-1:0] | ({WrecW{lowest[bit_index]}} & bit_index[WrecW-1:0]);
      end
    end
  endfunction

  // Record indices between the units are `BLL_WREC_IDX_W bits wide, and
  // only the low bits that the record count needs are used here
  function automatic [WrecPortW-1:0] to_port;
    input [WrecW-1:0] index;
    begin
      to_port = {WrecPortW{1'b0}};
      to_port[WrecW-1:0] = index;
    end
  endfunction

  wire [WrecW-1:0] conv_rec = conv_wrec[WrecW-1:0];
  wire [WrecW-1:0] b_rec = mem_b_wrec[WrecW-1:0];

  localparam [NumWbb-1:0] OneWbb = {{(NumWbb - 1) {1'b0}}, 1'b1};
  localparam [NumWrec-1:0] OneWrec = {{(NumWrec - 1) {1'b0}}, 1'b1};

  // First two set bits, {second, first}, each {valid, index}
  function automatic [2*WbbW+1:0] first_two_wbb;
    input [NumWbb-1:0] vector;
    reg [WbbW:0] first;
    begin
      first = first_wbb(vector);
      first_two_wbb = {first_wbb(vector & ~(OneWbb << first[WbbW-1:0])), first};
    end
  endfunction

  function automatic [2*WrecW+1:0] first_two_wrec;
    input [NumWrec-1:0] vector;
    reg [WrecW:0] first;
    begin
      first = first_wrec(vector);
      first_two_wrec = {first_wrec(vector & ~(OneWrec << first[WrecW-1:0])), first};
    end
  endfunction

  // First two after one more bit is set
  function automatic [2*WbbW+1:0] add_wbb;
    input [2*WbbW+1:0] picks;
    input add_valid;
    input [WbbW-1:0] add_index;
    reg below_first;
    reg below_second;
    begin
      below_first = add_valid && (!picks[WbbW] || (add_index < picks[WbbW-1:0]));
      below_second = add_valid && !below_first
          && (!picks[2*WbbW+1] || (add_index < picks[2*WbbW:WbbW+1]));
      add_wbb = ({(2 * WbbW + 2) {below_first}} & {picks[WbbW:0], 1'b1, add_index})
          | ({(2 * WbbW + 2) {below_second}} & {1'b1, add_index, picks[WbbW:0]})
          | ({(2 * WbbW + 2) {!below_first && !below_second}} & picks);
    end
  endfunction

  function automatic [2*WrecW+1:0] add_wrec;
    input [2*WrecW+1:0] picks;
    input add_valid;
    input [WrecW-1:0] add_index;
    reg below_first;
    reg below_second;
    begin
      below_first = add_valid && (!picks[WrecW] || (add_index < picks[WrecW-1:0]));
      below_second = add_valid && !below_first
          && (!picks[2*WrecW+1] || (add_index < picks[2*WrecW:WrecW+1]));
      add_wrec = ({(2 * WrecW + 2) {below_first}} & {picks[WrecW:0], 1'b1, add_index})
          | ({(2 * WrecW + 2) {below_second}} & {1'b1, add_index, picks[WrecW:0]})
          | ({(2 * WrecW + 2) {!below_first && !below_second}} & picks);
    end
  endfunction

  // Record and entry vectors
  reg [NumWrec-1:0] rec_free_vec;
  reg [NumWrec-1:0] rec_live_vec;
  reg [NumWrec-1:0] rec_b_vec;
  reg [NumWrec-1:0] cam_match_vec;
  reg [NumWrec-1:0] line_match_vec;
  reg [NumWrec-1:0] victim_match_vec;
  reg [NumWrec-1:0] fill_match_vec;
  reg [NumWrec-1:0] send_vec;
  reg [NumWrec-1:0] urgent_vec;
  reg [NumWrec-1:0] take_vec;
  reg [NumWrec-1:0] take_urgent_vec;
  reg [NumMshr-1:0] blocked_vec;
  reg [NUM_PARTIDS-1:0] pending_vec;
  reg [NUM_PARTIDS-1:0] urgent_partid_vec;
  reg [NumWbb-1:0] pinned_vec;
  reg [NumWbb-1:0] wbb_free_now_vec;
  reg [NumWbb-1:0] wbb_busy_next;

  reg pin_t4_valid_reg;
  reg [WbbW-1:0] pin_t4_wbb_reg;
  reg cam_hit_reg;
  reg cam_full_reg;
  reg [WbbW-1:0] cam_wbb_reg;

  wire wbb_full = &wbb_busy_reg;

  // A full buffer waives tokens only while the egress has a write ID free.
  // Writes that wait for IDs would not drain it any faster without tokens.
  wire full_urgent = wbb_full && mw_id_free;
  wire release_now = wbb_release_valid;

  // Operation keys for the T4 record CAM
  // The records are compared with the operation line, the victim line and
  // the fill queue's own line (conv_line) side by side. EVICT and the
  // conversion's kind settle late in T4, so they only pick among the results
  // at the end, and a ConvVictim takes the victim line here rather than in
  // the fill queue. A read link uses the operation line match alone, because
  // ALLOC_READ is neither an EVICT nor a FILL_DONE, which keeps the victim
  // line out of the blocked level.
  wire new_record_from_mop = write_thru_valid || evict_valid;
  wire new_record_from_conv = conv_valid && (conv_kind != ConvReturn);
  wire use_conv_key = conv_valid && !evict_valid;
  wire conv_victim = (conv_kind == ConvVictim);
  wire key_victim = evict_valid || (use_conv_key && conv_victim);
  wire key_fill = use_conv_key && !conv_victim;
  wire key_line = !evict_valid && !use_conv_key;
  wire [LineW-1:0] op_key = ({LineW{key_line}} & mop_line)
      | ({LineW{key_victim}} & mop_victim_line) | ({LineW{key_fill}} & conv_line);
  wire link_read = alloc_read_valid && !alloc_read_copy;

  always @(*) begin : b_vectors
    integer index;

    for (index = 0; index < NumWrec; index = index + 1) begin
      rec_free_vec[index] = (rec_state_reg[index] == RecFree);
      rec_live_vec[index] = rec_state_reg[index][1];
      rec_b_vec[index] = mem_b_valid && (b_rec == index[WrecW-1:0]);
      cam_match_vec[index] = rec_live_vec[index] && !rec_b_vec[index]
          && (rec_line_reg[index] == cam_line);
      line_match_vec[index] = rec_live_vec[index] && !rec_b_vec[index]
          && (rec_line_reg[index] == mop_line);
      victim_match_vec[index] = rec_live_vec[index] && !rec_b_vec[index]
          && (rec_line_reg[index] == mop_victim_line);
      fill_match_vec[index] = rec_live_vec[index] && !rec_b_vec[index]
          && (rec_line_reg[index] == conv_line);
      send_vec[index] = (rec_state_reg[index] == RecLive) && !rec_waits_reg[index]
          && wbb_ready_reg[rec_wbb_reg[index]];
      urgent_vec[index] = send_vec[index] && (rec_link_reg[index] || full_urgent ||
          rec_exempt_reg[index] || rec_wait_reg[index]);
    end

    pending_vec = {NUM_PARTIDS{1'b0}};
    urgent_partid_vec = {NUM_PARTIDS{1'b0}};
    for (index = 0; index < NumWrec; index = index + 1) begin
      if (send_vec[index]) begin
        pending_vec[rec_partid_reg[index]] = 1'b1;
      end
      if (urgent_vec[index]) begin
        urgent_partid_vec[rec_partid_reg[index]] = 1'b1;
      end
    end
  end

  // The egress grants from this cycle's vectors and takes in the next. We
  // take from the vectors of the grant cycle, so that the record and its
  // class (urgent or not) are the ones the grant saw. A link or a buffer that
  // stops being full in the grant cycle counts from the next grant on.
  reg [NumWrec-1:0] grant_send_reg;
  reg [NumWrec-1:0] grant_urgent_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      grant_send_reg   <= {NumWrec{1'b0}};
      grant_urgent_reg <= {NumWrec{1'b0}};
    end else begin
      grant_send_reg   <= send_vec;
      grant_urgent_reg <= urgent_vec;
    end
  end

  always @(*) begin : b_take
    integer index;
    for (index = 0; index < NumWrec; index = index + 1) begin
      take_vec[index] = grant_send_reg[index] && (rec_partid_reg[index] == mw_take_partid);
      take_urgent_vec[index] = take_vec[index] && grant_urgent_reg[index];
    end
  end

  // Blocked MSHRs as the records will stand after this edge, registered so
  // that the table's read requests start from a flop. A record linked now
  // counts for the new MSHR only, and a record that sees its B drops out.
  reg [NumMshr-1:0] blocked_reg;

  always @(*) begin : b_blocked
    integer index;

    blocked_vec = {NumMshr{1'b0}};
    for (index = 0; index < NumWrec; index = index + 1) begin
      if (rec_live_vec[index] && !rec_b_vec[index] && rec_link_reg[index]
          && !(link_read && line_match_vec[index])) begin
        blocked_vec[rec_link_mshr_reg[index]] = 1'b1;
      end
    end
    if (link_read && (|line_match_vec)) begin
      blocked_vec[alloc_mshr] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      blocked_reg <= {NumMshr{1'b0}};
    end else begin
      blocked_reg <= blocked_vec;
    end
  end

  assign mshr_blocked = blocked_reg;
  assign mw_pending = pending_vec;
  assign mw_urgent = urgent_partid_vec;

  // Memory write take, urgent records first. The egress grant arrives
  // registered, and the record goes back from registers a cycle later.
  wire [WrecW:0] take_any = first_wrec(take_vec);
  wire [WrecW:0] take_urgent = first_wrec(take_urgent_vec);
  wire [WrecW-1:0] take_index = take_urgent[WrecW] ? take_urgent[WrecW-1:0] : take_any[WrecW-1:0];
  wire take_valid = mw_take && take_any[WrecW];

  reg [WrecW-1:0] out_wrec_reg;
  reg [WbbW-1:0] out_wbb_reg;
  reg [LineW-1:0] out_line_reg;
  reg [LineBytes-1:0] out_mask_reg;

  always @(posedge clk) begin
    if (take_valid) begin
      out_wrec_reg <= take_index;
      out_wbb_reg  <= rec_wbb_reg[take_index];
      out_line_reg <= rec_line_reg[take_index];
      out_mask_reg <= wbb_mask_reg[rec_wbb_reg[take_index]];
    end
  end

  assign mw_wrec = to_port(out_wrec_reg);
  assign mw_wbb  = out_wbb_reg;
  assign mw_line = out_line_reg;
  assign mw_mask = out_mask_reg;

  // Youngest record of the CAM line and whether it still holds a whole line
  wire [WrecW:0] cam_young = first_wrec(cam_match_vec & ~rec_superseded_reg);
  wire [WrecW-1:0] cam_young_index = cam_young[WrecW-1:0];
  wire [WbbW-1:0] cam_young_wbb = rec_wbb_reg[cam_young_index];
  wire cam_young_full = cam_young[WrecW] && rec_has_data_reg[cam_young_index]
      && wbb_ready_reg[cam_young_wbb] && (&wbb_mask_reg[cam_young_wbb])
      && !(release_now && (wbb_release_idx == cam_young_wbb));

  always @(posedge clk) begin
    if (!rst_n) begin
      cam_hit_reg <= 1'b0;
      cam_full_reg <= 1'b0;
      cam_wbb_reg <= {WbbW{1'b0}};
      pin_t4_valid_reg <= 1'b0;
      pin_t4_wbb_reg <= {WbbW{1'b0}};
    end else begin
      cam_hit_reg <= cam_valid && (|cam_match_vec);
      cam_full_reg <= cam_valid && cam_young_full;
      cam_wbb_reg <= cam_young_wbb;
      pin_t4_valid_reg <= cam_full_reg;
      pin_t4_wbb_reg <= cam_wbb_reg;
    end
  end

  assign cam_wrec_hit  = cam_hit_reg;
  assign cam_wrec_full = cam_full_reg;
  assign cam_wrec_wbb  = cam_wbb_reg;

  // An entry reported as a copy source stays put through T3 and T4, and a
  // copy in progress keeps it until the copy ends.
  always @(*) begin : b_pins
    integer index;

    for (index = 0; index < NumWbb; index = index + 1) begin
      pinned_vec[index] = wbb_copy_pin_reg[index]
          || (cam_full_reg && (cam_wbb_reg == index[WbbW-1:0]))
          || (pin_t4_valid_reg && (pin_t4_wbb_reg == index[WbbW-1:0]));
      wbb_free_now_vec[index] = wbb_busy_reg[index] && !pinned_vec[index]
          && (wbb_released_reg[index] || (release_now && (wbb_release_idx == index[WbbW-1:0])));
    end
  end

  // Allocation: an operation takes the first free entry and record, a fill
  // credit the first or, when an operation takes that one, the second.
  reg wbb_first_valid_reg;
  reg [WbbW-1:0] wbb_first_reg;
  reg wbb_second_valid_reg;
  reg [WbbW-1:0] wbb_second_reg;
  reg rec_first_valid_reg;
  reg [WrecW-1:0] rec_first_reg;
  reg rec_second_valid_reg;
  reg [WrecW-1:0] rec_second_reg;
  reg wbb_ok_reg;

  wire grant_wbb_valid = new_record_from_mop ? wbb_second_valid_reg : wbb_first_valid_reg;
  wire grant_rec_valid = new_record_from_mop ? rec_second_valid_reg : rec_first_valid_reg;
  assign credit_grant = credit_req && grant_wbb_valid && grant_rec_valid;
  assign credit_wbb   = new_record_from_mop ? wbb_second_reg : wbb_first_reg;
  wire [WrecW-1:0] credit_rec = new_record_from_mop ? rec_second_reg : rec_first_reg;
  assign credit_wrec = to_port(credit_rec);
  assign write_thru_wrec = to_port(rec_first_reg);

  wire [WbbW-1:0] new_wbb = evict_valid ? mop_wbb : wbb_first_reg;
  wire [WrecW-1:0] new_rec = new_record_from_mop ? rec_first_reg : conv_rec;
  wire new_record = new_record_from_mop || new_record_from_conv;
  wire credit_return = conv_valid && (conv_kind == ConvReturn);

  // The new record waits for the youngest live record of its line
  // Every record but the youngest of a line is superseded, so at most one bit
  // of each vector is set and its index is an OR of the set positions. Each
  // key's vector is reduced to its own valid and index before the keys pick,
  // so that no late select sits in front of the 96-way OR trees.
  wire [NumWrec-1:0] line_young_vec = line_match_vec & ~rec_superseded_reg;
  wire [NumWrec-1:0] victim_young_vec = victim_match_vec & ~rec_superseded_reg;
  wire [NumWrec-1:0] fill_young_vec = fill_match_vec & ~rec_superseded_reg;
  reg [WrecW-1:0] line_young_index;
  reg [WrecW-1:0] victim_young_index;
  reg [WrecW-1:0] fill_young_index;

  always @(*) begin : b_op_young
    integer index;

    line_young_index   = {WrecW{1'b0}};
    victim_young_index = {WrecW{1'b0}};
    fill_young_index   = {WrecW{1'b0}};
    for (index = 0; index < NumWrec; index = index + 1) begin
      line_young_index = line_young_index | ({WrecW{line_young_vec[index]}} & index[WrecW-1:0]);
      victim_young_index = victim_young_index
          | ({WrecW{victim_young_vec[index]}} & index[WrecW-1:0]);
      fill_young_index = fill_young_index | ({WrecW{fill_young_vec[index]}} & index[WrecW-1:0]);
    end
  end

  // The picks are AND-OR rather than muxes, so that opt_share does not move
  // the late keys in front of the OR trees
  wire [NumWrec-1:0] op_young_vec = ({NumWrec{key_line}} & line_young_vec)
      | ({NumWrec{key_victim}} & victim_young_vec) | ({NumWrec{key_fill}} & fill_young_vec);
  wire op_young_valid = (key_line && (|line_young_vec)) || (key_victim && (|victim_young_vec))
      || (key_fill && (|fill_young_vec));
  wire [WrecW-1:0] op_young_index = ({WrecW{key_line}} & line_young_index)
      | ({WrecW{key_victim}} & victim_young_index) | ({WrecW{key_fill}} & fill_young_index);

  always @(*) begin
    wbb_busy_next = (wbb_busy_reg & ~wbb_free_now_vec);
    if (new_record_from_mop) begin
      wbb_busy_next[new_wbb] = 1'b1;
    end
    if (credit_grant) begin
      wbb_busy_next[credit_wbb] = 1'b1;
    end
    if (credit_return) begin
      wbb_busy_next[conv_wbb] = 1'b0;
    end
  end

  // Free picks for the next cycle
  // The T4 operation and the fill conversion come too late for a priority
  // pick, so we pick from the state at the start of the cycle for none, one
  // or two allocations and let them select. Allocations always take the
  // registered first and second picks (EVICT uses mshr_wbb_free), and a
  // returned credit is merged in by comparing its index with the picks.
  wire [NumWbb-1:0] wbb_open = ~wbb_busy_reg | wbb_free_now_vec;
  wire [NumWbb-1:0] wbb_open_less_one = wbb_open & ~(OneWbb << wbb_first_reg);
  wire [NumWbb-1:0] wbb_open_less_two = wbb_open_less_one & ~(OneWbb << wbb_second_reg);
  wire [NumWrec-1:0] rec_open = rec_free_vec | rec_b_vec;
  wire [NumWrec-1:0] rec_open_less_one = rec_open & ~(OneWrec << rec_first_reg);
  wire [NumWrec-1:0] rec_open_less_two = rec_open_less_one & ~(OneWrec << rec_second_reg);

  wire [2*WbbW+1:0] wbb_picks_none = first_two_wbb(wbb_open);
  wire [2*WbbW+1:0] wbb_picks_one = first_two_wbb(wbb_open_less_one);
  wire [2*WbbW+1:0] wbb_picks_two = first_two_wbb(wbb_open_less_two);
  wire [2*WrecW+1:0] rec_picks_none = first_two_wrec(rec_open);
  wire [2*WrecW+1:0] rec_picks_one = first_two_wrec(rec_open_less_one);
  wire [2*WrecW+1:0] rec_picks_two = first_two_wrec(rec_open_less_two);

  // The selects are written as AND-OR rather than as muxes. Yosys shares the
  // logic of mux inputs behind the select (opt_share), which would put the
  // late select in front of a single priority pick again.
  wire take_two = new_record_from_mop && credit_grant;
  wire take_one = (new_record_from_mop || credit_grant) && !take_two;
  wire take_none = !new_record_from_mop && !credit_grant;
  wire [2*WbbW+1:0] wbb_picks = ({(2 * WbbW + 2) {take_two}} & wbb_picks_two)
      | ({(2 * WbbW + 2) {take_one}} & wbb_picks_one)
      | ({(2 * WbbW + 2) {take_none}} & wbb_picks_none);
  wire [2*WrecW+1:0] rec_picks = ({(2 * WrecW + 2) {take_two}} & rec_picks_two)
      | ({(2 * WrecW + 2) {take_one}} & rec_picks_one)
      | ({(2 * WrecW + 2) {take_none}} & rec_picks_none);

  wire [2*WbbW+1:0] wbb_picks_next = add_wbb(wbb_picks, credit_return, conv_wbb);
  wire [2*WrecW+1:0] rec_picks_next = add_wrec(rec_picks, credit_return, conv_rec);
  wire [WbbW:0] wbb_first_next = wbb_picks_next[WbbW:0];
  wire [WbbW:0] wbb_second_next = wbb_picks_next[2*WbbW+1:WbbW+1];
  wire [WrecW:0] rec_first_next = rec_picks_next[WrecW:0];
  wire [WrecW:0] rec_second_next = rec_picks_next[2*WrecW+1:WrecW+1];

  // A fill waiting for a credit keeps the last entry for itself
  wire enough_for_op = wbb_first_next[WbbW] && rec_first_next[WrecW]
      && (!credit_req || (wbb_second_next[WbbW] && rec_second_next[WrecW]));

  always @(posedge clk) begin
    if (!rst_n) begin
      wbb_first_valid_reg <= 1'b0;
      wbb_second_valid_reg <= 1'b0;
      rec_first_valid_reg <= 1'b0;
      rec_second_valid_reg <= 1'b0;
      wbb_ok_reg <= 1'b0;
    end else begin
      wbb_first_valid_reg <= wbb_first_next[WbbW];
      wbb_second_valid_reg <= wbb_second_next[WbbW];
      rec_first_valid_reg <= rec_first_next[WrecW];
      rec_second_valid_reg <= rec_second_next[WrecW];
      wbb_ok_reg <= enough_for_op;
    end
    wbb_first_reg  <= wbb_first_next[WbbW-1:0];
    wbb_second_reg <= wbb_second_next[WbbW-1:0];
    rec_first_reg  <= rec_first_next[WrecW-1:0];
    rec_second_reg <= rec_second_next[WrecW-1:0];
  end

  assign mshr_wbb_ok   = wbb_ok_reg;
  assign mshr_wbb_free = wbb_first_reg;

  // Record state
  always @(posedge clk) begin : b_records
    integer index;

    if (!rst_n) begin
      for (index = 0; index < NumWrec; index = index + 1) begin
        rec_state_reg[index] <= RecFree;
      end
      rec_link_reg <= {NumWrec{1'b0}};
      rec_exempt_reg <= {NumWrec{1'b0}};
      rec_waits_reg <= {NumWrec{1'b0}};
      rec_has_data_reg <= {NumWrec{1'b0}};
      rec_superseded_reg <= {NumWrec{1'b0}};
    end else begin
      for (index = 0; index < NumWrec; index = index + 1) begin
        if (rec_waits_reg[index] && mem_b_valid && (rec_older_reg[index] == b_rec)) begin
          rec_waits_reg[index] <= 1'b0;
        end
        if (link_read && line_match_vec[index]) begin
          rec_link_reg[index] <= 1'b1;
        end
        if (new_record && op_young_vec[index]) begin
          rec_superseded_reg[index] <= 1'b1;
        end
      end
      if (take_valid) begin
        rec_state_reg[take_index] <= RecSent;
      end
      if (mem_b_valid) begin
        rec_state_reg[b_rec] <= RecFree;
        rec_link_reg[b_rec]  <= 1'b0;
      end
      if (release_now && (rec_wbb_reg[wbb_rec_reg[wbb_release_idx]] == wbb_release_idx)) begin
        rec_has_data_reg[wbb_rec_reg[wbb_release_idx]] <= 1'b0;
      end
      if (credit_grant) begin
        rec_state_reg[credit_rec] <= RecReserved;
        rec_link_reg[credit_rec] <= 1'b0;
        rec_waits_reg[credit_rec] <= 1'b0;
        rec_superseded_reg[credit_rec] <= 1'b0;
        rec_has_data_reg[credit_rec] <= 1'b0;
      end
      if (credit_return) begin
        rec_state_reg[conv_rec] <= RecFree;
      end
      if (new_record) begin
        rec_state_reg[new_rec] <= RecLive;
        rec_link_reg[new_rec] <= 1'b0;
        rec_exempt_reg[new_rec] <= evict_valid || write_thru_mark;
        rec_waits_reg[new_rec] <= op_young_valid;
        rec_superseded_reg[new_rec] <= 1'b0;
        rec_has_data_reg[new_rec] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin : b_record_fields
    integer index;

    for (index = 0; index < NumWrec; index = index + 1) begin
      if (link_read && line_match_vec[index]) begin
        rec_link_mshr_reg[index] <= alloc_mshr;
      end
    end
    if (new_record) begin
      rec_line_reg[new_rec] <= op_key;
      rec_partid_reg[new_rec] <= new_record_from_mop ?
          (evict_valid ? mop_victim_partid : mop_partid) : conv_partid;
      rec_older_reg[new_rec] <= op_young_index;
    end
    if (new_record_from_mop) begin
      rec_wbb_reg[new_rec] <= new_wbb;
    end
    if (credit_grant) begin
      rec_wbb_reg[credit_rec] <= credit_wbb;
    end
  end

  // Writeback buffer entries
  wire line_ram_mop_write = write_thru_valid;
  assign wt_wr_ready = !line_ram_mop_write;
  wire line_ram_wt_write = wt_wr_valid && !line_ram_mop_write;

  always @(posedge clk) begin : b_entries
    integer index;

    if (!rst_n) begin
      wbb_busy_reg <= {NumWbb{1'b0}};
      wbb_ready_reg <= {NumWbb{1'b0}};
      wbb_released_reg <= {NumWbb{1'b0}};
      wbb_copy_pin_reg <= {NumWbb{1'b0}};
    end else begin
      wbb_busy_reg <= wbb_busy_next;
      for (index = 0; index < NumWbb; index = index + 1) begin
        if (wbb_free_now_vec[index]) begin
          wbb_released_reg[index] <= 1'b0;
          wbb_ready_reg[index] <= 1'b0;
        end
      end
      if (release_now && pinned_vec[wbb_release_idx]) begin
        wbb_released_reg[wbb_release_idx] <= 1'b1;
      end
      if (wbb_wr_valid && wbb_wr_last) begin
        wbb_ready_reg[wbb_wr_idx] <= 1'b1;
      end
      if (line_ram_wt_write) begin
        wbb_ready_reg[wt_wr_wbb] <= 1'b1;
      end
      if (alloc_read_valid && alloc_read_copy) begin
        wbb_copy_pin_reg[mop_copy_wbb] <= 1'b1;
      end
      if (copy_done_valid) begin
        wbb_copy_pin_reg[copy_done_wbb] <= 1'b0;
      end
      if (credit_grant) begin
        wbb_ready_reg[credit_wbb] <= 1'b0;
        wbb_released_reg[credit_wbb] <= 1'b0;
      end
      if (new_record_from_mop) begin
        wbb_ready_reg[new_wbb] <= write_thru_valid;
        wbb_released_reg[new_wbb] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (new_record_from_mop) begin
      wbb_mask_reg[new_wbb] <= write_thru_valid ? mop_mask : {LineBytes{1'b1}};
      wbb_rec_reg[new_wbb]  <= new_rec;
    end
    if (new_record_from_conv) begin
      wbb_mask_reg[conv_wbb] <= (conv_kind == ConvMerged) ? conv_mask : {LineBytes{1'b1}};
      wbb_rec_reg[conv_wbb]  <= conv_rec;
    end
  end

  // Line data and the copy engine
  bll_mshr_wbb_data #(
      .DATA_W(DATA_W),
      .BEATS(BEATS),
      .BEAT_W(BEAT_W),
      .WORDS_BEAT(WORDS_BEAT)
  ) u_data (
      .clk(clk),
      .rst_n(rst_n),
      .mop_entry_valid(new_record_from_mop),
      .mop_entry_wbb(new_wbb),
      .mop_entry_from_line(write_thru_valid),
      .conv_entry_valid(new_record_from_conv),
      .conv_entry_wbb(conv_wbb),
      .conv_entry_from_line(conv_kind != ConvVictim),
      .mop_line_valid(line_ram_mop_write),
      .mop_line_wbb(wbb_first_reg),
      .mop_line_data(mop_wdata),
      .wt_wr_valid(wt_wr_valid),
      .wt_wr_wbb(wt_wr_wbb),
      .wt_wr_data(wt_wr_data),
      .wbb_wr_valid(wbb_wr_valid),
      .wbb_wr_idx(wbb_wr_idx),
      .wbb_wr_beat(wbb_wr_beat),
      .wbb_wr_data(wbb_wr_data),
      .wbb_wr_poison(wbb_wr_poison),
      .wbb_rd_valid(wbb_rd_valid),
      .wbb_rd_idx(wbb_rd_idx),
      .wbb_rd_beat(wbb_rd_beat),
      .wbb_rd_data(wbb_rd_data),
      .wbb_rd_poison(wbb_rd_poison),
      .copy_req_valid(copy_req_valid),
      .copy_req_ready(copy_req_ready),
      .copy_req_mshr(copy_req_mshr),
      .copy_req_lb(copy_req_lb),
      .copy_req_wbb(copy_req_wbb),
      .copy_done_valid(copy_done_valid),
      .copy_done_mshr(copy_done_mshr),
      .copy_done_lb(copy_done_lb),
      .copy_done_wbb(copy_done_wbb),
      .copy_wr_valid(copy_wr_valid),
      .copy_wr_ready(copy_wr_ready),
      .copy_wr_lb(copy_wr_lb),
      .copy_wr_beat(copy_wr_beat),
      .copy_wr_data(copy_wr_data),
      .copy_wr_poison(copy_wr_poison)
  );

  // Walk-end snapshot: live records, and the writes that tracked fills make
  wire [NumWrec-1:0] rec_wait_now = mt_snap ? rec_live_vec : rec_wait_reg;
  reg  [NumWrec-1:0] rec_wait_next;

  always @(*) begin
    rec_wait_next = rec_wait_now & ~rec_b_vec;
    if (conv_tracked && new_record_from_conv) begin
      rec_wait_next[conv_rec] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_wait_reg <= {NumWrec{1'b0}};
    end else begin
      rec_wait_reg <= rec_wait_next;
    end
  end

  assign mt_records_pending = |rec_wait_reg;

  // Memory B errors
  assign b_err_valid = mem_b_valid && mem_b_err;
  assign b_err_line = rec_line_reg[b_rec];
  assign b_err_partid = rec_partid_reg[b_rec];

endmodule
