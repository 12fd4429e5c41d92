`include "bll_defs.vh"

// Write side of the ingress: AW and W skids, the write buffer and B.
// An accepted AW takes a write-buffer entry and queues its burst for the W
// merger, which gathers the beats and strobes of the burst into one line and
// a byte mask. B responses leave in AW order per ID once the tagpipe (or the
// data unit, for a deferred write) has answered.
module bll_ingress_write #(
    parameter integer DATA_W      = 256,
    parameter integer PARTID_W    = 5,
    parameter integer NUM_PARTIDS = 1 << PARTID_W,
    parameter integer BEATS       = `BLL_LINE_BITS / DATA_W,
    parameter integer BEAT_W      = (BEATS > 2) ? 2 : 1
) (
    input wire clk,
    input wire rst_n,
    input wire init_done,

    // AW, W and B
    input  wire [     `BLL_AXI_ID_W-1:0] s_axi_awid,
    input  wire [       `BLL_ADDR_W-1:0] s_axi_awaddr,
    input  wire [                   7:0] s_axi_awlen,
    input  wire [                   2:0] s_axi_awsize,
    input  wire [                   1:0] s_axi_awburst,
    input  wire [`BLL_USER_PARTID_W-1:0] aw_user_partid,
    input  wire                          aw_user_stash,
    input  wire                          s_axi_awvalid,
    output wire                          s_axi_awready,
    input  wire [            DATA_W-1:0] s_axi_wdata,
    input  wire [          DATA_W/8-1:0] s_axi_wstrb,
    input  wire                          s_axi_wvalid,
    output wire                          s_axi_wready,
    output wire [     `BLL_AXI_ID_W-1:0] s_axi_bid,
    output wire [                   1:0] s_axi_bresp,
    output wire                          s_axi_bvalid,
    input  wire                          s_axi_bready,

    // limits
    input  wire [NUM_PARTIDS*6-1:0] cfg_write_cap,
    output wire                     partid_error,

    // answers for writes
    input wire                       tp_rsp_valid,
    input wire                       tp_rsp_write,
    input wire [`BLL_WBUF_IDX_W-1:0] tp_rsp_handle,
    input wire [     `BLL_RSP_W-1:0] tp_rsp_code,
    input wire                       dt_wdone_valid,
    input wire [`BLL_WBUF_IDX_W-1:0] dt_wdone_handle,
    input wire                       dt_wdone_err,

    // entries for the issue side
    output wire                                     alloc_valid,
    output wire [              `BLL_WBUF_IDX_W-1:0] alloc_index,
    output wire [                `BLL_IDSLOT_W-1:0] alloc_slot,
    output wire [                     PARTID_W-1:0] alloc_partid,
    output wire                                     alloc_issue,
    output wire                                     ready_valid,
    output wire [              `BLL_WBUF_IDX_W-1:0] ready_index,
    output wire                                     ready_issue,
    output wire [`BLL_NUM_WBUF*`BLL_WBUF_IDX_W-1:0] entry_next,
    output wire [                `BLL_NUM_WBUF-1:0] entry_has_next,
    output wire                                     release_valid,
    output wire [              `BLL_WBUF_IDX_W-1:0] release_index,
    input  wire                                     fetch_valid,
    input  wire [              `BLL_WBUF_IDX_W-1:0] fetch_index,
    output wire [                  `BLL_LINE_W-1:0] fetch_line,
    output wire [              `BLL_LINE_BYTES-1:0] fetch_mask,
    output wire                                     fetch_stash,
    output wire [               `BLL_LINE_BITS-1:0] fetch_wdata
);

  localparam integer NumWbuf = `BLL_NUM_WBUF;
  localparam integer WbufW = `BLL_WBUF_IDX_W;
  localparam integer NumSlots = `BLL_NUM_IDSLOT;
  localparam integer SlotW = `BLL_IDSLOT_W;
  localparam integer IdW = `BLL_AXI_ID_W;
  localparam integer LineW = `BLL_LINE_W;
  localparam integer LineBytes = `BLL_LINE_BYTES;
  localparam integer LineBits = `BLL_LINE_BITS;
  localparam integer OffsetW = `BLL_OFFSET_W;
  localparam integer BeatBytes = DATA_W / 8;
  localparam integer RowLsb = $clog2(BeatBytes);
  localparam integer AwW = IdW + LineW + OffsetW + 8 + 3 + 2 + 1 + PARTID_W + 1;
  localparam integer WW = DATA_W + BeatBytes;
  localparam integer QueueW = WbufW + OffsetW + 8 + 3 + 2 + 1;
  localparam [1:0] RespOkay = 2'b00;
  localparam [1:0] RespSlverr = 2'b10;
  localparam [WbufW:0] WbufLimit = NumWbuf[WbufW:0];
  localparam [`BLL_USER_PARTID_W-1:0] PartidLimit = NUM_PARTIDS[`BLL_USER_PARTID_W-1:0];

  integer entry;
  integer row;
  integer lane;

  // AW skid with the burst decoded in front of it
  wire aw_partid_bad;
  wire aw_burst_error;
  wire [PARTID_W-1:0] aw_partid_in;
  wire aw_skid_ready;
  wire aw_head_valid;
  wire [AwW-1:0] aw_head;
  wire aw_accept;
  wire aw_room;
  wire aw_push_valid = s_axi_awvalid && init_done && aw_room;
  wire aw_take = aw_push_valid && aw_skid_ready;

  bll_ingress_decode #(
      .DATA_W(DATA_W)
  ) u_decode (
      .offset(s_axi_awaddr[OffsetW-1:0]),
      .len   (s_axi_awlen),
      .size  (s_axi_awsize),
      .burst (s_axi_awburst),
      .error (aw_burst_error)
  );

  generate
    if (NUM_PARTIDS < 32) begin : g_partid_check
      assign aw_partid_bad = (aw_user_partid >= PartidLimit);
    end else begin : g_partid_full
      assign aw_partid_bad = 1'b0;
    end
  endgenerate
  assign aw_partid_in = aw_partid_bad ? {PARTID_W{1'b0}} : aw_user_partid[PARTID_W-1:0];

  bll_skid #(
      .WIDTH(AwW)
  ) u_aw_skid (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(aw_push_valid),
      .s_ready(aw_skid_ready),
      .s_data({
        s_axi_awid,
        s_axi_awaddr[`BLL_ADDR_W-1:OffsetW],
        s_axi_awaddr[OffsetW-1:0],
        s_axi_awlen,
        s_axi_awsize,
        s_axi_awburst,
        aw_burst_error,
        aw_partid_in,
        aw_user_stash
      }),
      .m_valid(aw_head_valid),
      .m_ready(aw_accept),
      .m_data(aw_head)
  );

  assign s_axi_awready = aw_skid_ready && init_done && aw_room;
  assign partid_error  = s_axi_awvalid && s_axi_awready && aw_partid_bad;

  wire [        IdW-1:0] head_id = aw_head[AwW-1-:IdW];
  wire [      LineW-1:0] head_line = aw_head[AwW-IdW-1-:LineW];
  wire [    OffsetW-1:0] head_offset = aw_head[PARTID_W+15+:OffsetW];
  wire [            7:0] head_len = aw_head[PARTID_W+7+:8];
  wire [            2:0] head_size = aw_head[PARTID_W+4+:3];
  wire [            1:0] head_burst = aw_head[PARTID_W+2+:2];
  wire                   head_error = aw_head[PARTID_W+1];
  wire [   PARTID_W-1:0] head_partid = aw_head[1+:PARTID_W];
  wire                   head_stash = aw_head[0];

  // Entry state
  reg  [    NumWbuf-1:0] valid_reg;
  reg  [    NumWbuf-1:0] head_reg;
  reg  [    NumWbuf-1:0] has_next_reg;
  reg  [    NumWbuf-1:0] answered_reg;
  reg  [    NumWbuf-1:0] failed_reg;
  reg  [    NumWbuf-1:0] b_taken_reg;
  reg  [    NumWbuf-1:0] stash_reg;
  reg  [      SlotW-1:0] slot_reg                                    [ 0:NumWbuf-1];
  reg  [   PARTID_W-1:0] partid_reg                                  [ 0:NumWbuf-1];
  reg  [      LineW-1:0] line_reg                                    [ 0:NumWbuf-1];
  reg  [  LineBytes-1:0] mask_reg                                    [ 0:NumWbuf-1];
  reg  [      WbufW-1:0] next_reg                                    [ 0:NumWbuf-1];
  reg  [      WbufW-1:0] tail_reg                                    [0:NumSlots-1];
  wire [NUM_PARTIDS-1:0] at_cap;

  // Free entry
  reg  [      WbufW-1:0] free_index;
  reg                    free_found;
  always @(*) begin
    free_index = {WbufW{1'b0}};
    free_found = 1'b0;
    for (entry = NumWbuf - 1; entry >= 0; entry = entry - 1) begin
      if (!valid_reg[entry]) begin
        free_index = entry[WbufW-1:0];
        free_found = 1'b1;
      end
    end
  end

  // ID slot
  wire lookup_hit;
  wire [SlotW-1:0] lookup_slot;
  wire slot_free_any;
  wire [SlotW-1:0] slot_free;
  wire [NumSlots*IdW-1:0] slot_id;
  wire release_fire;
  wire [WbufW-1:0] release_entry;
  wire [SlotW-1:0] release_slot = slot_reg[release_entry];
  wire [SlotW-1:0] accept_slot = lookup_hit ? lookup_slot : slot_free;
  wire queue_ready;

  // The PARTID cap and the ID slot are checked at the skid head, as on the
  // read side, so that AWREADY depends on registered state only.
  assign aw_accept = aw_head_valid && free_found && queue_ready && !at_cap[head_partid] &&
      (lookup_hit || slot_free_any);

  bll_ingress_idtab #(
      .COUNT_W(WbufW + 1)
  ) u_idtab (
      .clk          (clk),
      .rst_n        (rst_n),
      .lookup_id    (head_id),
      .lookup_hit   (lookup_hit),
      .lookup_slot  (lookup_slot),
      .free_any     (slot_free_any),
      .free_slot    (slot_free),
      .alloc_valid  (aw_accept),
      .alloc_slot   (accept_slot),
      .alloc_id     (head_id),
      .release_valid(release_fire),
      .release_slot (release_slot),
      .slot_id      (slot_id)
  );


  // Bursts waiting for their W beats
  wire queue_valid;
  wire [QueueW-1:0] queue_head;
  wire queue_pop;

  bll_fifo #(
      .DEPTH(2),
      .WIDTH(QueueW)
  ) u_burst_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(aw_accept),
      .s_ready(queue_ready),
      .s_data ({free_index, head_offset, head_len, head_size, head_burst, head_error}),
      .m_valid(queue_valid),
      .m_ready(queue_pop),
      .m_data (queue_head),
      /* verilator lint_off PINCONNECTEMPTY */
      // The burst queue is read by valid alone, its count is not needed.
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  wire [  WbufW-1:0] burst_entry = queue_head[QueueW-1-:WbufW];
  wire [OffsetW-1:0] burst_offset = queue_head[14+:OffsetW];
  wire [        7:0] burst_len = queue_head[6+:8];
  wire [        2:0] burst_size = queue_head[3+:3];
  wire [        1:0] burst_type = queue_head[1+:2];
  wire               burst_error = queue_head[0];

  // W skid
  wire               w_skid_ready;
  wire               w_head_valid;
  wire [     WW-1:0] w_head;
  wire               w_beat = w_head_valid && queue_valid;

  bll_skid #(
      .WIDTH(WW)
  ) u_w_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_axi_wvalid && init_done),
      .s_ready(w_skid_ready),
      .s_data ({s_axi_wstrb, s_axi_wdata}),
      .m_valid(w_head_valid),
      .m_ready(queue_valid),
      .m_data (w_head)
  );

  assign s_axi_wready = w_skid_ready && init_done;

  wire [BeatBytes-1:0] beat_strobe = w_head[WW-1-:BeatBytes];
  wire [   DATA_W-1:0] beat_data = w_head[DATA_W-1:0];

  // Merge of one beat into the staging line
  reg                  first_reg;
  reg  [  OffsetW-1:0] offset_reg;
  reg  [          7:0] count_reg;
  reg  [ LineBits-1:0] stage_data_reg;
  reg  [LineBytes-1:0] stage_mask_reg;
  reg  [ LineBits-1:0] merged_data;
  reg  [LineBytes-1:0] merged_mask;

  wire [  OffsetW-1:0] beat_offset = first_reg ? burst_offset : offset_reg;
  wire [   BEAT_W-1:0] beat_row = beat_offset[OffsetW-1:RowLsb];
  wire                 beat_last = (count_reg == burst_len);
  wire [  OffsetW-1:0] beat_next_offset;

  bll_ingress_step u_step (
      .offset     (beat_offset),
      .len        (burst_len[3:0]),
      .size       (burst_size),
      .burst      (burst_type),
      .next_offset(beat_next_offset)
  );

  always @(*) begin
    merged_data = stage_data_reg;
    merged_mask = first_reg ? {LineBytes{1'b0}} : stage_mask_reg;
    for (row = 0; row < BEATS; row = row + 1) begin
      for (lane = 0; lane < BeatBytes; lane = lane + 1) begin
        if ((beat_row == row[BEAT_W-1:0]) && beat_strobe[lane]) begin
          merged_data[(row*BeatBytes+lane)*8+:8] = beat_data[lane*8+:8];
          merged_mask[row*BeatBytes+lane] = 1'b1;
        end
      end
    end
  end

  assign queue_pop = w_beat && beat_last;
  wire burst_complete = queue_pop;
  wire burst_empty = (merged_mask == {LineBytes{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      first_reg <= 1'b1;
      count_reg <= 8'd0;
    end else if (w_beat) begin
      first_reg <= beat_last;
      count_reg <= beat_last ? 8'd0 : count_reg + 8'd1;
    end
  end

  always @(posedge clk) begin
    if (w_beat) begin
      offset_reg <= beat_next_offset;
      stage_data_reg <= merged_data;
      stage_mask_reg <= merged_mask;
    end
  end

  // Line data, masks stay in flops
  wire [LineBits-1:0] wbuf_rdata;

  bll_ram_1r1w #(
      .DEPTH(NumWbuf),
      .WIDTH(LineBits)
  ) u_wbuf_ram (
      .clk  (clk),
      .we   (burst_complete && !burst_error),
      .waddr(burst_entry),
      .wdata(merged_data),
      .re   (fetch_valid),
      .raddr(fetch_index),
      .rdata(wbuf_rdata)
  );

  reg [LineW-1:0] fetch_line_reg;
  reg [LineBytes-1:0] fetch_mask_reg;
  reg fetch_stash_reg;

  always @(posedge clk) begin
    if (fetch_valid) begin
      fetch_line_reg  <= line_reg[fetch_index];
      fetch_mask_reg  <= mask_reg[fetch_index];
      fetch_stash_reg <= stash_reg[fetch_index];
    end
  end

  assign fetch_line  = fetch_line_reg;
  assign fetch_mask  = fetch_mask_reg;
  assign fetch_stash = fetch_stash_reg;
  assign fetch_wdata = wbuf_rdata;

  // Answers. An error burst or a burst without strobes never goes to the
  // tagpipe and is answered when its last beat arrives.
  wire [WbufW-1:0] rsp_entry = tp_rsp_handle;
  wire [WbufW-1:0] wdone_entry = dt_wdone_handle;
  wire rsp_accept = tp_rsp_valid && tp_rsp_write && (tp_rsp_code == `BLL_RSP_ACCEPT);
  wire local_answer = burst_complete && (burst_error || burst_empty);

  // B in AW order per ID
  reg b_valid_reg;
  reg [IdW-1:0] b_id_reg;
  reg [1:0] b_resp_reg;
  reg [WbufW-1:0] b_entry_reg;
  reg [NumWbuf-1:0] b_candidate;
  wire b_open = !b_valid_reg || s_axi_bready;
  wire b_pick = b_open && (|b_candidate);
  // Only the index of the grant is used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NumWbuf-1:0] b_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WbufW-1:0] b_index;

  always @(*) begin
    b_candidate = valid_reg & head_reg & answered_reg & ~b_taken_reg;
  end

  bll_rr_arb #(
      .N(NumWbuf)
  ) u_b_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (b_candidate),
      .advance    (b_pick),
      .grant      (b_grant),
      .grant_index(b_index)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
    end else if (b_open) begin
      b_valid_reg <= b_pick;
    end
  end

  always @(posedge clk) begin
    if (b_pick) begin
      b_id_reg <= slot_id[slot_reg[b_index]*IdW+:IdW];
      b_resp_reg <= failed_reg[b_index] ? RespSlverr : RespOkay;
      b_entry_reg <= b_index;
    end
  end

  assign s_axi_bvalid = b_valid_reg;
  assign s_axi_bid = b_id_reg;
  assign s_axi_bresp = b_resp_reg;
  assign release_fire = b_valid_reg && s_axi_bready;
  assign release_entry = b_entry_reg;
  assign release_valid = release_fire;
  assign release_index = release_entry;

  // Entry updates
  wire link_tail = lookup_hit && !(release_fire && (release_entry == tail_reg[accept_slot]));

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {NumWbuf{1'b0}};
      head_reg <= {NumWbuf{1'b0}};
      has_next_reg <= {NumWbuf{1'b0}};
      answered_reg <= {NumWbuf{1'b0}};
      failed_reg <= {NumWbuf{1'b0}};
      b_taken_reg <= {NumWbuf{1'b0}};
    end else begin
      if (rsp_accept) begin
        answered_reg[rsp_entry] <= 1'b1;
      end
      if (dt_wdone_valid) begin
        answered_reg[wdone_entry] <= 1'b1;
        failed_reg[wdone_entry]   <= dt_wdone_err;
      end
      if (local_answer) begin
        answered_reg[burst_entry] <= 1'b1;
        failed_reg[burst_entry]   <= burst_error;
      end
      if (b_pick) begin
        b_taken_reg[b_index] <= 1'b1;
      end
      if (release_fire) begin
        valid_reg[release_entry] <= 1'b0;
        if (has_next_reg[release_entry]) begin
          head_reg[next_reg[release_entry]] <= 1'b1;
        end
      end
      if (aw_accept) begin
        valid_reg[free_index] <= 1'b1;
        head_reg[free_index] <= !link_tail;
        has_next_reg[free_index] <= 1'b0;
        answered_reg[free_index] <= 1'b0;
        failed_reg[free_index] <= 1'b0;
        b_taken_reg[free_index] <= 1'b0;
        if (link_tail) begin
          has_next_reg[tail_reg[accept_slot]] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (aw_accept) begin
      slot_reg[free_index]   <= accept_slot;
      partid_reg[free_index] <= head_partid;
      line_reg[free_index]   <= head_line;
      stash_reg[free_index]  <= head_stash;
      if (link_tail) begin
        next_reg[tail_reg[accept_slot]] <= free_index;
      end
      tail_reg[accept_slot] <= free_index;
    end
    if (burst_complete) begin
      mask_reg[burst_entry] <= merged_mask;
    end
  end

  // Writes held from the AW handshake, skid included
  reg [WbufW:0] held_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg <= {(WbufW + 1) {1'b0}};
    end else begin
      held_reg <= held_reg + {{WbufW{1'b0}}, aw_take} - {{WbufW{1'b0}}, release_fire};
    end
  end

  assign aw_room = (held_reg != WbufLimit);

  // Write-buffer entries per PARTID
  wire [PARTID_W-1:0] release_partid = partid_reg[release_entry];

  bll_ingress_cap #(
      .PARTID_W(PARTID_W),
      .COUNT_W (6)
  ) u_cap (
      .clk           (clk),
      .rst_n         (rst_n),
      .cap           (cfg_write_cap),
      .take          (aw_accept),
      .take_partid   (head_partid),
      .release_valid (release_fire),
      .release_partid(release_partid),
      .at_cap        (at_cap)
  );

  // Outputs to the issue side
  assign alloc_valid  = aw_accept;
  assign alloc_index  = free_index;
  assign alloc_slot   = accept_slot;
  assign alloc_partid = head_partid;
  assign alloc_issue  = !head_error;
  assign ready_valid  = burst_complete;
  assign ready_index  = burst_entry;
  assign ready_issue  = !burst_error && !burst_empty;

  genvar link;
  generate
    for (link = 0; link < NumWbuf; link = link + 1) begin : g_link
      assign entry_next[link*WbufW+:WbufW] = next_reg[link];
    end
  endgenerate
  assign entry_has_next = has_next_reg;

endmodule
