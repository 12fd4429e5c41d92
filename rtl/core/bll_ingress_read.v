`include "bll_defs.vh"

// Read side of the ingress: AR skid, reorder buffer entries and their data.
// Every accepted burst takes one ROB entry and is linked behind the other
// reads of its ID, and the rows of the line that it reads are kept with its
// line address. Line beats from the data unit or the fill queue are written
// into the ROB RAM, and the R channel sends the head read of each ID.
module bll_ingress_read #(
    parameter integer DATA_W      = 256,
    parameter integer PARTID_W    = 5,
    parameter integer NUM_PARTIDS = 1 << PARTID_W,
    parameter integer BEATS       = `BLL_LINE_BITS / DATA_W,
    parameter integer BEAT_W      = (BEATS > 2) ? 2 : 1
) (
    input wire clk,
    input wire rst_n,
    input wire init_done,

    // AR and R
    input  wire [     `BLL_AXI_ID_W-1:0] s_axi_arid,
    input  wire [       `BLL_ADDR_W-1:0] s_axi_araddr,
    input  wire [                   7:0] s_axi_arlen,
    input  wire [                   2:0] s_axi_arsize,
    input  wire [                   1:0] s_axi_arburst,
    input  wire [`BLL_USER_PARTID_W-1:0] ar_user_partid,
    input  wire                          s_axi_arvalid,
    output wire                          s_axi_arready,
    output wire [     `BLL_AXI_ID_W-1:0] s_axi_rid,
    output wire [            DATA_W-1:0] s_axi_rdata,
    output wire [                   1:0] s_axi_rresp,
    output wire                          s_axi_rlast,
    output wire                          s_axi_rvalid,
    input  wire                          s_axi_rready,

    // limits
    input  wire [NUM_PARTIDS*8-1:0] cfg_read_cap,
    output wire                     partid_error,

    // line data
    input  wire                     dt_rd_valid,
    input  wire [`BLL_HANDLE_W-1:0] dt_rd_handle,
    input  wire [       BEAT_W-1:0] dt_rd_beat,
    input  wire [       DATA_W-1:0] dt_rd_data,
    input  wire                     dt_rd_err,
    input  wire                     fq_rd_valid,
    output wire                     fq_rd_ready,
    input  wire [`BLL_HANDLE_W-1:0] fq_rd_handle,
    input  wire [       BEAT_W-1:0] fq_rd_beat,
    input  wire [       DATA_W-1:0] fq_rd_data,
    input  wire                     fq_rd_err,

    // entries for the issue side
    output wire                                   alloc_valid,
    output wire [             `BLL_ROB_IDX_W-1:0] alloc_index,
    output wire [              `BLL_IDSLOT_W-1:0] alloc_slot,
    output wire [                   PARTID_W-1:0] alloc_partid,
    output wire                                   alloc_issue,
    output wire [`BLL_NUM_ROB*`BLL_ROB_IDX_W-1:0] entry_next,
    output wire [               `BLL_NUM_ROB-1:0] entry_has_next,
    output wire                                   release_valid,
    output wire [             `BLL_ROB_IDX_W-1:0] release_index,
    input  wire                                   fetch_valid,
    input  wire [             `BLL_ROB_IDX_W-1:0] fetch_index,
    input  wire                                   fetch_new,
    input  wire                                   fresh_hold,
    output wire [                `BLL_LINE_W-1:0] fetch_line,
    output wire [                      BEATS-1:0] fetch_rows,
    output wire                                   fill_throttle
);

  localparam integer NumRob = `BLL_NUM_ROB;
  localparam integer RobW = `BLL_ROB_IDX_W;
  localparam integer NumSlots = `BLL_NUM_IDSLOT;
  localparam integer SlotW = `BLL_IDSLOT_W;
  localparam integer IdW = `BLL_AXI_ID_W;
  localparam integer LineW = `BLL_LINE_W;
  localparam integer OffsetW = `BLL_OFFSET_W;
  localparam integer HandleW = `BLL_HANDLE_W;
  localparam integer RowAddrW = RobW + BEAT_W;
  localparam integer ArW = IdW + LineW + OffsetW + 8 + 3 + 2 + 1 + PARTID_W;
  localparam integer FillW = HandleW + BEAT_W + DATA_W + 1;
  localparam integer StallLimit = 15;
  localparam [RobW:0] RobLimit = NumRob[RobW:0];
  localparam [`BLL_USER_PARTID_W-1:0] PartidLimit = NUM_PARTIDS[`BLL_USER_PARTID_W-1:0];

  integer cleared;
  integer slot;

  // AR skid with the burst decoded in front of it
  wire [PARTID_W-1:0] ar_partid_in;
  wire ar_partid_bad;
  wire ar_burst_error;
  wire ar_room;
  wire ar_push_valid = s_axi_arvalid && init_done && ar_room;
  wire ar_take;
  wire ar_skid_ready;
  wire [ArW-1:0] ar_skid_in;
  wire ar_head_valid;
  wire [ArW-1:0] ar_head;
  wire ar_accept;

  bll_ingress_decode #(
      .DATA_W(DATA_W)
  ) u_decode (
      .offset(s_axi_araddr[OffsetW-1:0]),
      .len   (s_axi_arlen),
      .size  (s_axi_arsize),
      .burst (s_axi_arburst),
      .error (ar_burst_error)
  );

  generate
    if (NUM_PARTIDS < 32) begin : g_partid_check
      assign ar_partid_bad = (ar_user_partid >= PartidLimit);
    end else begin : g_partid_full
      assign ar_partid_bad = 1'b0;
    end
  endgenerate
  assign ar_partid_in = ar_partid_bad ? {PARTID_W{1'b0}} : ar_user_partid[PARTID_W-1:0];
  assign ar_skid_in = {
    s_axi_arid,
    s_axi_araddr[`BLL_ADDR_W-1:OffsetW],
    s_axi_araddr[OffsetW-1:0],
    s_axi_arlen,
    s_axi_arsize,
    s_axi_arburst,
    ar_burst_error,
    ar_partid_in
  };

  bll_skid #(
      .WIDTH(ArW)
  ) u_ar_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(ar_push_valid),
      .s_ready(ar_skid_ready),
      .s_data (ar_skid_in),
      .m_valid(ar_head_valid),
      .m_ready(ar_accept),
      .m_data (ar_head)
  );

  assign s_axi_arready = ar_skid_ready && init_done && ar_room;
  assign ar_take = ar_push_valid && ar_skid_ready;
  assign partid_error = s_axi_arvalid && s_axi_arready && ar_partid_bad;

  wire [        IdW-1:0] head_id = ar_head[ArW-1-:IdW];
  wire [      LineW-1:0] head_line = ar_head[ArW-IdW-1-:LineW];
  wire [    OffsetW-1:0] head_offset = ar_head[PARTID_W+14+:OffsetW];
  wire [            7:0] head_len = ar_head[PARTID_W+6+:8];
  wire [            2:0] head_size = ar_head[PARTID_W+3+:3];
  wire [            1:0] head_burst = ar_head[PARTID_W+1+:2];
  wire                   head_error = ar_head[PARTID_W];
  wire [   PARTID_W-1:0] head_partid = ar_head[PARTID_W-1:0];

  // Entry state
  reg  [     NumRob-1:0] valid_reg;
  reg  [     NumRob-1:0] head_reg;
  reg  [     NumRob-1:0] started_reg;
  reg  [     NumRob-1:0] has_next_reg;
  reg  [     NumRob-1:0] burst_error_reg;
  reg  [     NumRob-1:0] data_error_reg;
  reg  [      BEATS-1:0] present_reg                                 [  0:NumRob-1];
  reg  [      SlotW-1:0] slot_reg                                    [  0:NumRob-1];
  reg  [   PARTID_W-1:0] partid_reg                                  [  0:NumRob-1];
  reg  [       RobW-1:0] next_reg                                    [  0:NumRob-1];
  reg  [      BEATS-1:0] needed_reg                                  [  0:NumRob-1];

  // Slot lists and PARTID counts
  reg  [       RobW-1:0] tail_reg                                    [0:NumSlots-1];
  reg  [         RobW:0] unsent_reg                                  [0:NumSlots-1];
  wire [NUM_PARTIDS-1:0] at_cap;

  // Free entry, lowest first
  // The pick is the R channel's prefix-OR round-robin with no pointer, and the
  // encode is an OR tree per bit, because a priority loop was mapped as a
  // chain of about 60 cells.
  function automatic [NumRob-1:0] index_mask;
    input integer bit_index;
    integer position;
    begin
      for (position = 0; position < NumRob; position = position + 1) begin
        index_mask[position] = ((position >> bit_index) & 1) == 1;
      end
    end
  endfunction

  wire [NumRob-1:0] free_grant;
  wire              free_found;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NumRob-1:0] free_mask_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  bll_ingress_pick #(
      .N(NumRob)
  ) u_free_pick (
      .request  (~valid_reg),
      .mask     ({NumRob{1'b0}}),
      .any      (free_found),
      .grant    (free_grant),
      .mask_next(free_mask_unused)
  );

  wire [RobW-1:0] free_index;

  genvar free_bit;
  generate
    for (free_bit = 0; free_bit < RobW; free_bit = free_bit + 1) begin : g_free_index
      assign free_index[free_bit] = |(free_grant & index_mask(free_bit));
    end
  endgenerate

  // ID slot
  wire                    lookup_hit;
  wire [       SlotW-1:0] lookup_slot;
  wire                    slot_free_any;
  wire [       SlotW-1:0] slot_free;
  wire [NumSlots*IdW-1:0] slot_id;
  wire                    release_fire;
  wire [        RobW-1:0] release_entry;
  wire [       SlotW-1:0] release_slot = slot_reg[release_entry];
  wire [       SlotW-1:0] accept_slot = lookup_hit ? lookup_slot : slot_free;

  // The PARTID cap and the ID slot are checked here rather than at the port,
  // so that ARREADY depends on registered state only. A head that fails
  // either check holds the reads behind it. The issue side holds a quiet
  // PARTID's read here for a cycle rather than let it into the entry table.
  assign ar_accept = ar_head_valid && free_found && !at_cap[head_partid] &&
      (lookup_hit || slot_free_any) && !fresh_hold;

  bll_ingress_idtab #(
      .COUNT_W(RobW + 1)
  ) u_idtab (
      .clk          (clk),
      .rst_n        (rst_n),
      .lookup_id    (head_id),
      .lookup_hit   (lookup_hit),
      .lookup_slot  (lookup_slot),
      .free_any     (slot_free_any),
      .free_slot    (slot_free),
      .alloc_valid  (ar_accept),
      .alloc_slot   (accept_slot),
      .alloc_id     (head_id),
      .release_valid(release_fire),
      .release_slot (release_slot),
      .slot_id      (slot_id)
  );


  // Incoming line beats, the data unit first. The fill queue sends only the
  // rows that the burst reads, so every fill row takes a write cycle.
  wire              fill_valid;
  wire [ FillW-1:0] fill_beat;
  wire [  RobW-1:0] fill_index = fill_beat[FillW-1-:RobW];
  wire [BEAT_W-1:0] fill_row = fill_beat[DATA_W+1+:BEAT_W];
  wire              fill_take = fill_valid && !dt_rd_valid;

  bll_skid #(
      .WIDTH(FillW)
  ) u_fill_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(fq_rd_valid),
      .s_ready(fq_rd_ready),
      .s_data ({fq_rd_handle, fq_rd_beat, fq_rd_err, fq_rd_data}),
      .m_valid(fill_valid),
      .m_ready(fill_take),
      .m_data (fill_beat)
  );

  wire in_valid = dt_rd_valid || fill_valid;
  wire [RobW-1:0] in_index = dt_rd_valid ? dt_rd_handle[RobW-1:0] : fill_index;
  wire [BEAT_W-1:0] in_beat = dt_rd_valid ? dt_rd_beat : fill_row;
  wire in_error = dt_rd_valid ? dt_rd_err : fill_beat[DATA_W];
  wire [DATA_W-1:0] in_data = dt_rd_valid ? dt_rd_data : fill_beat[DATA_W-1:0];

  // A waiting fill beat holds back new reads until it gets a ROB write cycle,
  // because hit data can otherwise take every write cycle for as long as hits
  // keep coming.
  reg [3:0] fill_stall_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      fill_stall_reg <= 4'd0;
    end else if (!fill_valid || fill_take) begin
      fill_stall_reg <= 4'd0;
    end else if (fill_stall_reg != StallLimit[3:0]) begin
      fill_stall_reg <= fill_stall_reg + 4'd1;
    end
  end
  assign fill_throttle = (fill_stall_reg == StallLimit[3:0]);

  // ROB data, one row per beat
  wire rob_read;
  wire [RowAddrW-1:0] rob_read_row;
  wire [DATA_W-1:0] rob_rdata;

  bll_ram_1r1w #(
      .DEPTH(NumRob * BEATS),
      .WIDTH(DATA_W)
  ) u_rob_ram (
      .clk  (clk),
      .we   (in_valid),
      .waddr({in_index, in_beat}),
      .wdata(in_data),
      .re   (rob_read),
      .raddr(rob_read_row),
      .rdata(rob_rdata)
  );

  // Line addresses and rows for issue and retry
  reg fetch_ram_reg;
  reg [LineW-1:0] fetch_line_reg;
  reg [BEATS-1:0] fetch_rows_reg;
  wire [LineW-1:0] line_rdata;
  wire [BEATS-1:0] rows_rdata;
  wire [BEATS-1:0] head_rows;

  bll_ram_1r1w #(
      .DEPTH(NumRob),
      .WIDTH(BEATS + LineW)
  ) u_line_ram (
      .clk  (clk),
      .we   (ar_accept),
      .waddr(free_index),
      .wdata({head_rows, head_line}),
      .re   (fetch_valid),
      .raddr(fetch_index),
      .rdata({rows_rdata, line_rdata})
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_ram_reg <= 1'b0;
    end else if (fetch_valid) begin
      fetch_ram_reg <= 1'b1;
    end else if (fetch_new) begin
      fetch_ram_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (fetch_new) begin
      fetch_line_reg <= head_line;
      fetch_rows_reg <= head_rows;
    end
  end

  assign fetch_line = fetch_ram_reg ? line_rdata : fetch_line_reg;
  assign fetch_rows = fetch_ram_reg ? rows_rdata : fetch_rows_reg;

  // R channel
  wire use_in;
  wire pick_valid;
  wire [RobW-1:0] pick_index;
  wire beat_fire;
  wire burst_done;
  wire [RobW-1:0] active_index;
  wire [NumRob*BEATS-1:0] present_flat;
  wire [NumRob*SlotW-1:0] slot_flat;
  wire [NumRob*PARTID_W-1:0] partid_flat;

  genvar flat;
  generate
    for (flat = 0; flat < NumRob; flat = flat + 1) begin : g_flat
      assign present_flat[flat*BEATS+:BEATS] = present_reg[flat];
      assign slot_flat[flat*SlotW+:SlotW] = slot_reg[flat];
      assign partid_flat[flat*PARTID_W+:PARTID_W] = partid_reg[flat];
    end
  endgenerate

  bll_ingress_rchan #(
      .DATA_W     (DATA_W),
      .PARTID_W   (PARTID_W),
      .NUM_PARTIDS(NUM_PARTIDS),
      .BEATS      (BEATS),
      .BEAT_W     (BEAT_W)
  ) u_rchan (
      .clk              (clk),
      .rst_n            (rst_n),
      .alloc_valid      (ar_accept),
      .alloc_index      (free_index),
      .alloc_offset     (head_offset),
      .alloc_len        (head_len),
      .alloc_size       (head_size),
      .alloc_burst      (head_burst),
      .entry_valid      (valid_reg),
      .entry_head       (head_reg),
      .entry_started    (started_reg),
      .entry_burst_error(burst_error_reg),
      .entry_data_error (data_error_reg),
      .entry_present    (present_flat),
      .entry_slot       (slot_flat),
      .entry_partid     (partid_flat),
      .slot_id          (slot_id),
      .in_valid         (in_valid),
      .in_index         (in_index),
      .in_beat          (in_beat),
      .in_error         (in_error),
      .in_data          (in_data),
      .rob_read         (rob_read),
      .rob_read_row     (rob_read_row),
      .rob_rdata        (rob_rdata),
      .use_in           (use_in),
      .pick_valid       (pick_valid),
      .pick_index       (pick_index),
      .beat_fire        (beat_fire),
      .burst_done       (burst_done),
      .active_index     (active_index),
      .release_fire     (release_fire),
      .release_entry    (release_entry),
      .s_axi_rid        (s_axi_rid),
      .s_axi_rdata      (s_axi_rdata),
      .s_axi_rresp      (s_axi_rresp),
      .s_axi_rlast      (s_axi_rlast),
      .s_axi_rvalid     (s_axi_rvalid),
      .s_axi_rready     (s_axi_rready)
  );

  assign release_valid = release_fire;
  assign release_index = release_entry;

  // The data unit sends every row of a hit line, also rows that the burst
  // does not read. A fill row marks the rows that the burst does not read as
  // present with it. An entry whose R burst has ended is kept until its last
  // row has arrived, so that a late row never lands in a reused entry.
  reg [NumRob-1:0] draining_reg;
  reg [ BEATS-1:0] in_present;
  reg [ BEATS-1:0] in_row;
  always @(*) begin
    in_row = {BEATS{1'b0}};
    in_row[in_beat] = 1'b1;
    if (!dt_rd_valid) begin
      in_row = in_row | ~needed_reg[in_index];
    end
    in_present = present_reg[in_index] | in_row;
  end
  wire drain_done = in_valid && draining_reg[in_index] && (&in_present);
  wire release_complete = burst_error_reg[release_entry] || (&present_reg[release_entry]) ||
      (in_valid && (in_index == release_entry) && (&in_present));

  // List links. A new read becomes the head of its ID when no older read of
  // that ID still has beats to send.
  wire [SlotW-1:0] done_slot = slot_reg[active_index];
  wire link_tail = lookup_hit && !(release_fire && (release_entry == tail_reg[accept_slot]));
  wire [RobW:0] unsent_after = unsent_reg[accept_slot] -
      {{RobW{1'b0}}, burst_done && (done_slot == accept_slot)};
  wire new_head = (unsent_after == {(RobW + 1) {1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {NumRob{1'b0}};
      draining_reg <= {NumRob{1'b0}};
      head_reg <= {NumRob{1'b0}};
      started_reg <= {NumRob{1'b0}};
      has_next_reg <= {NumRob{1'b0}};
      data_error_reg <= {NumRob{1'b0}};
      burst_error_reg <= {NumRob{1'b0}};
      for (cleared = 0; cleared < NumRob; cleared = cleared + 1) begin
        present_reg[cleared] <= {BEATS{1'b0}};
      end
    end else begin
      if (in_valid) begin
        present_reg[in_index] <= in_present;
        if (in_error) begin
          data_error_reg[in_index] <= 1'b1;
        end
      end
      if (use_in) begin
        started_reg[in_index] <= 1'b1;
      end
      if (pick_valid) begin
        started_reg[pick_index] <= 1'b1;
      end
      if (burst_done) begin
        head_reg[active_index] <= 1'b0;
        if (has_next_reg[active_index]) begin
          head_reg[next_reg[active_index]] <= 1'b1;
        end
      end
      if (release_fire) begin
        if (release_complete) begin
          valid_reg[release_entry] <= 1'b0;
        end else begin
          draining_reg[release_entry] <= 1'b1;
        end
      end
      if (drain_done) begin
        valid_reg[in_index] <= 1'b0;
        draining_reg[in_index] <= 1'b0;
      end
      if (ar_accept) begin
        valid_reg[free_index] <= 1'b1;
        head_reg[free_index] <= new_head;
        started_reg[free_index] <= 1'b0;
        has_next_reg[free_index] <= 1'b0;
        data_error_reg[free_index] <= 1'b0;
        burst_error_reg[free_index] <= head_error;
        present_reg[free_index] <= {BEATS{1'b0}};
        if (link_tail) begin
          has_next_reg[tail_reg[accept_slot]] <= 1'b1;
        end
      end
    end
  end

  // Rows of the line that the burst reads
  localparam [1:0] BurstFixed = 2'd0;
  localparam [1:0] BurstIncr = 2'd1;
  localparam integer RowLsb = $clog2(DATA_W / 8);
  wire [15:0] head_size_bytes = 16'd1 << head_size;
  wire [15:0] head_span = ({8'd0, head_len} + 16'd1) << head_size;
  wire [15:0] head_start = {{(16 - OffsetW) {1'b0}}, head_offset} & ~(head_size_bytes - 16'd1);
  wire [15:0] head_first = (head_burst == BurstIncr || head_burst == BurstFixed) ? head_start :
      (head_start & ~(head_span - 16'd1));
  wire [15:0] head_end = head_first + ((head_burst == BurstFixed) ? head_size_bytes : head_span) -
      16'd1;
  wire [15:0] head_first_row = head_first >> RowLsb;
  wire [15:0] head_last_row = head_end >> RowLsb;
  reg [BEATS-1:0] head_needed;

  always @(*) begin : b_head_needed
    integer row;
    for (row = 0; row < BEATS; row = row + 1) begin
      head_needed[row] = (head_first_row <= row[15:0]) && (row[15:0] <= head_last_row);
    end
  end

  assign head_rows = head_needed;

  always @(posedge clk) begin
    if (ar_accept) begin
      needed_reg[free_index] <= head_needed;
      slot_reg[free_index]   <= accept_slot;
      partid_reg[free_index] <= head_partid;
      if (link_tail) begin
        next_reg[tail_reg[accept_slot]] <= free_index;
      end
      tail_reg[accept_slot] <= free_index;
    end
  end

  // Unsent reads per slot and ROB entries per PARTID
  wire [PARTID_W-1:0] release_partid = partid_reg[release_entry];

  always @(posedge clk) begin
    for (slot = 0; slot < NumSlots; slot = slot + 1) begin
      if (!rst_n) begin
        unsent_reg[slot] <= {(RobW + 1) {1'b0}};
      end else if (ar_accept && (accept_slot == slot[SlotW-1:0])) begin
        if (!(burst_done && (done_slot == slot[SlotW-1:0]))) begin
          unsent_reg[slot] <= unsent_reg[slot] + {{RobW{1'b0}}, 1'b1};
        end
      end else if (burst_done && (done_slot == slot[SlotW-1:0])) begin
        unsent_reg[slot] <= unsent_reg[slot] - {{RobW{1'b0}}, 1'b1};
      end
    end
  end

  // Reads held from the AR handshake, skid included
  reg [RobW:0] held_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg <= {(RobW + 1) {1'b0}};
    end else begin
      held_reg <= held_reg + {{RobW{1'b0}}, ar_take} - {{RobW{1'b0}}, release_fire};
    end
  end

  assign ar_room = (held_reg != RobLimit);

  bll_ingress_cap #(
      .PARTID_W(PARTID_W),
      .COUNT_W (8)
  ) u_cap (
      .clk           (clk),
      .rst_n         (rst_n),
      .cap           (cfg_read_cap),
      .take          (ar_accept),
      .take_partid   (head_partid),
      .release_valid (release_fire),
      .release_partid(release_partid),
      .at_cap        (at_cap)
  );

  // Outputs to the issue side
  assign alloc_valid  = ar_accept;
  assign alloc_index  = free_index;
  assign alloc_slot   = accept_slot;
  assign alloc_partid = head_partid;
  assign alloc_issue  = !head_error;

  genvar link;
  generate
    for (link = 0; link < NumRob; link = link + 1) begin : g_link
      assign entry_next[link*RobW+:RobW] = next_reg[link];
    end
  endgenerate
  assign entry_has_next = has_next_reg;

endmodule
