`include "bll_defs.vh"

// Eight utility monitors of a slice. Demand accesses decided at T4 in one of
// the 32 sampled sets are matched against the bindings and queued, and each
// (access, monitor) pair then reads its shadow row, finds the stack position
// of its partial tag, writes the row back in recency order and counts the
// position. Counters go to the snapshot and clear at every epoch pulse.
module bll_umon #(
    parameter integer SET_W    = 11,
    parameter integer PARTID_W = 5
) (
    input  wire clk,
    input  wire rst_n,
    output wire init_done,

    // T4 events of the tagpipe
    input wire [         `BLL_NUM_CNT-1:0] ev_valid,
    input wire [`BLL_NUM_CNT*PARTID_W-1:0] ev_partid,
    input wire [          `BLL_LINE_W-1:0] ev_line,

    // active bindings and the epoch pulse
    input wire [8*6-1:0] act_umon_bind,
    input wire           act_epoch,

    // slice-window reads, data one cycle later
    input  wire [ 2:0] win_rd_monitor,
    input  wire [ 4:0] win_rd_entry,
    output wire [31:0] win_rd_data,

    // read-out bus, data two cycles later
    input  wire        umon_rd_valid,
    input  wire [ 2:0] umon_rd_monitor,
    input  wire [ 4:0] umon_rd_entry,
    output wire [31:0] umon_rd_data
);

  localparam integer MONITORS = 8;
  localparam integer ENTRIES = 16;
  localparam integer PTAG_W = 10;
  localparam integer ENTRY_W = PTAG_W + 1;
  localparam integer ROW_W = ENTRIES * ENTRY_W;
  localparam integer ROWS = 256;
  localparam integer ROW_ADDR_W = 8;
  localparam integer QUEUE_DEPTH = 4;
  localparam integer KINDS = 18;
  localparam integer MISS_KIND = 16;
  localparam integer LINE_W = `BLL_LINE_W;
  localparam integer TAG_W = LINE_W - SET_W;
  localparam integer FOLD_W = 3 * PTAG_W;
  localparam integer PartPad = 6 - PARTID_W;
  localparam integer MiddleValue = ((1 << (SET_W - 5)) - 1) & ~31;
  localparam [SET_W-1:0] MiddleMask = MiddleValue[SET_W-1:0];

  // Init walk over the shadow rows
  reg [ROW_ADDR_W:0] walk_row_reg;
  wire walking = !walk_row_reg[ROW_ADDR_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_row_reg <= {(ROW_ADDR_W + 1) {1'b0}};
    end else if (walking) begin
      walk_row_reg <= walk_row_reg + {{ROW_ADDR_W{1'b0}}, 1'b1};
    end
  end
  assign init_done = !walking;

  // Rebinding
  reg [8*6-1:0] bind_prev_reg;
  wire [MONITORS-1:0] kill;

  always @(posedge clk) begin
    if (!rst_n) begin
      bind_prev_reg <= {8 * 6{1'b0}};
    end else begin
      bind_prev_reg <= act_umon_bind;
    end
  end

  genvar mon;
  generate
    for (mon = 0; mon < MONITORS; mon = mon + 1) begin : g_kill
      assign kill[mon] = act_umon_bind[mon*6+:6] != bind_prev_reg[mon*6+:6];
    end
  endgenerate

  // Tap register
  wire demand = ev_valid[`BLL_CNT_READ_HIT] || ev_valid[`BLL_CNT_READ_MISS] ||
      ev_valid[`BLL_CNT_WRITE_HIT] || ev_valid[`BLL_CNT_WRITE_MISS];
  reg tap_valid_reg;
  reg [PARTID_W-1:0] tap_partid_reg;
  reg [LINE_W-1:0] tap_line_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tap_valid_reg <= 1'b0;
    end else begin
      tap_valid_reg <= demand && init_done;
    end
  end

  // The four demand events carry the same PARTID
  always @(posedge clk) begin
    tap_partid_reg <= ev_partid[`BLL_CNT_READ_HIT*PARTID_W+:PARTID_W];
    tap_line_reg   <= ev_line;
  end

  // Sampled set, partial tag and matching monitors
  wire [SET_W-1:0] tap_set = tap_line_reg[SET_W-1:0];
  wire [FOLD_W-1:0] tap_tag = {{(FOLD_W - TAG_W) {1'b0}}, tap_line_reg[LINE_W-1:SET_W]};
  wire [PTAG_W-1:0] tap_ptag = tap_tag[0+:PTAG_W] ^ tap_tag[PTAG_W+:PTAG_W] ^
      tap_tag[2*PTAG_W+:PTAG_W];
  wire [4:0] tap_sample_set = tap_set[4:0];
  wire tap_sampled = (tap_set[4:0] == tap_set[SET_W-1:SET_W-5]) &&
      ((tap_set & MiddleMask) == {SET_W{1'b0}});
  wire [5:0] tap_partid_wide = {{PartPad{1'b0}}, tap_partid_reg};
  wire [MONITORS-1:0] tap_mask;

  generate
    for (mon = 0; mon < MONITORS; mon = mon + 1) begin : g_match
      wire [5:0] binding = act_umon_bind[mon*6+:6];
      assign tap_mask[mon] = tap_valid_reg && tap_sampled && binding[5] &&
          ({1'b0, binding[4:0]} == tap_partid_wide);
    end
  endgenerate

  // Queue of sampled accesses, each with the monitors still to serve
  reg [MONITORS-1:0] queue_mask_reg[0:QUEUE_DEPTH-1];
  reg [4:0] queue_set_reg[0:QUEUE_DEPTH-1];
  reg [PTAG_W-1:0] queue_ptag_reg[0:QUEUE_DEPTH-1];
  reg [1:0] head_reg;
  reg [2:0] queue_count_reg;

  wire queue_full = (queue_count_reg == 3'd4);
  wire push = (|tap_mask) && !queue_full;
  wire [MONITORS-1:0] drop_mask = queue_full ? tap_mask : {MONITORS{1'b0}};
  wire [1:0] tail = head_reg + queue_count_reg[1:0];

  // U0: lowest remaining monitor of the oldest entry
  wire head_present = (queue_count_reg != 3'd0);
  wire [MONITORS-1:0] head_mask = queue_mask_reg[head_reg];
  wire [MONITORS-1:0] head_pick = head_mask & (~head_mask + {{(MONITORS - 1) {1'b0}}, 1'b1});
  wire [MONITORS-1:0] head_rest = head_mask & ~head_pick & ~kill;
  wire issue = head_present && (|head_mask);
  wire pop = head_present && (head_rest == {MONITORS{1'b0}});
  reg [2:0] issue_monitor;
  integer bit_index;

  always @(*) begin
    issue_monitor = 3'd0;
    for (bit_index = MONITORS - 1; bit_index >= 0; bit_index = bit_index - 1) begin
      if (head_mask[bit_index]) begin
        issue_monitor = bit_index[2:0];
      end
    end
  end

  integer slot;
  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg <= 2'd0;
      queue_count_reg <= 3'd0;
    end else begin
      head_reg <= head_reg + {1'b0, pop};
      queue_count_reg <= queue_count_reg + {2'd0, push} - {2'd0, pop};
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < QUEUE_DEPTH; slot = slot + 1) begin
      queue_mask_reg[slot] <= queue_mask_reg[slot] & ~kill;
    end
    if (issue) begin
      queue_mask_reg[head_reg] <= head_rest;
    end
    if (push) begin
      queue_mask_reg[tail] <= tap_mask;
      queue_set_reg[tail]  <= tap_sample_set;
      queue_ptag_reg[tail] <= tap_ptag;
    end
  end

  wire [ROW_ADDR_W-1:0] issue_row = {issue_monitor, queue_set_reg[head_reg]};

  // Shadow array and row flags
  wire ram_we;
  wire [ROW_ADDR_W-1:0] ram_waddr;
  wire [ROW_W-1:0] ram_wdata;
  wire [ROW_W-1:0] ram_rdata;

  bll_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(ROW_W)
  ) u_shadow_ram (
      .clk(clk),
      .we(ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata),
      .re(issue),
      .raddr(issue_row),
      .rdata(ram_rdata)
  );

  // U1 registers
  reg u1_valid_reg;
  reg [2:0] u1_monitor_reg;
  reg [4:0] u1_set_reg;
  reg [PTAG_W-1:0] u1_ptag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      u1_valid_reg <= 1'b0;
    end else begin
      u1_valid_reg <= issue && !kill[issue_monitor];
    end
  end

  always @(posedge clk) begin
    u1_monitor_reg <= issue_monitor;
    u1_set_reg <= queue_set_reg[head_reg];
    u1_ptag_reg <= queue_ptag_reg[head_reg];
  end

  // U2 registers
  reg u2_valid_reg;
  reg [2:0] u2_monitor_reg;
  reg [4:0] u2_set_reg;
  reg [PTAG_W-1:0] u2_ptag_reg;
  reg [ROW_W-1:0] u2_row_reg;
  reg u2_hit_reg;
  reg [3:0] u2_position_reg;
  wire [ROW_W-1:0] u2_new_row;

  // Last row written, for a U1 read that met the write in the RAM
  reg last_valid_reg;
  reg [ROW_ADDR_W-1:0] last_row_reg;
  reg [ROW_W-1:0] last_data_reg;

  reg [ROWS-1:0] row_flag_reg;

  // U1: row select and compare
  wire [ROW_ADDR_W-1:0] u1_row = {u1_monitor_reg, u1_set_reg};
  wire [ROW_ADDR_W-1:0] u2_row = {u2_monitor_reg, u2_set_reg};
  wire u1_from_u2 = u2_valid_reg && (u2_row == u1_row);
  wire u1_from_last = last_valid_reg && (last_row_reg == u1_row);
  wire [ROW_W-1:0] u1_ram_row = row_flag_reg[u1_row] ? ram_rdata : {ROW_W{1'b0}};
  wire [ROW_W-1:0] u1_old_row = u1_from_u2 ? u2_new_row :
      (u1_from_last ? last_data_reg : u1_ram_row);
  wire [ENTRIES-1:0] u1_hits;
  wire [ENTRIES-1:0] u1_valids;
  reg [3:0] u1_position;

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_compare
      assign u1_valids[entry] = u1_old_row[entry*ENTRY_W+PTAG_W];
      assign u1_hits[entry] = u1_valids[entry] &&
          (u1_old_row[entry*ENTRY_W+:PTAG_W] == u1_ptag_reg);
    end
  endgenerate

  always @(*) begin
    u1_position = 4'd0;
    for (bit_index = ENTRIES - 1; bit_index >= 0; bit_index = bit_index - 1) begin
      if (u1_hits[bit_index]) begin
        u1_position = bit_index[3:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      u2_valid_reg <= 1'b0;
    end else begin
      u2_valid_reg <= u1_valid_reg && !kill[u1_monitor_reg];
    end
  end

  always @(posedge clk) begin
    u2_monitor_reg <= u1_monitor_reg;
    u2_set_reg <= u1_set_reg;
    u2_ptag_reg <= u1_ptag_reg;
    u2_row_reg <= u1_old_row;
    u2_hit_reg <= |u1_hits;
    u2_position_reg <= u1_position;
  end

  // U2: move the hit entry, or the new tag, to position 0
  assign u2_new_row[0+:ENTRY_W] = {1'b1, u2_ptag_reg};
  generate
    for (entry = 1; entry < ENTRIES; entry = entry + 1) begin : g_shift
      localparam [3:0] Position = entry;
      wire keep = u2_hit_reg && (u2_position_reg < Position);
      assign u2_new_row[entry*ENTRY_W+:ENTRY_W] = keep ? u2_row_reg[entry*ENTRY_W+:ENTRY_W] :
          u2_row_reg[(entry-1)*ENTRY_W+:ENTRY_W];
    end
  endgenerate

  assign ram_we = walking || u2_valid_reg;
  assign ram_waddr = walking ? walk_row_reg[ROW_ADDR_W-1:0] : u2_row;
  assign ram_wdata = walking ? {ROW_W{1'b0}} : u2_new_row;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_valid_reg <= 1'b0;
    end else begin
      last_valid_reg <= u2_valid_reg;
    end
  end

  always @(posedge clk) begin
    last_row_reg  <= u2_row;
    last_data_reg <= u2_new_row;
  end

  // A cleared flag wins over the write of the same cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      row_flag_reg <= {ROWS{1'b0}};
    end else begin
      if (u2_valid_reg) begin
        row_flag_reg[u2_row] <= 1'b1;
      end
      for (slot = 0; slot < MONITORS; slot = slot + 1) begin
        if (kill[slot]) begin
          row_flag_reg[slot*32+:32] <= 32'd0;
        end
      end
    end
  end

  // Drops are counted in the U2 cycle, so an access counts in one epoch
  // whether it was queued or dropped.
  reg [MONITORS-1:0] drop_d1_reg;
  reg [MONITORS-1:0] drop_d2_reg;
  reg [MONITORS-1:0] drop_d3_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      drop_d1_reg <= {MONITORS{1'b0}};
      drop_d2_reg <= {MONITORS{1'b0}};
      drop_d3_reg <= {MONITORS{1'b0}};
    end else begin
      drop_d1_reg <= drop_mask;
      drop_d2_reg <= drop_d1_reg & ~kill;
      drop_d3_reg <= drop_d2_reg & ~kill;
    end
  end

  // Counters and snapshots
  wire [4:0] u2_kind = u2_hit_reg ? {1'b0, u2_position_reg} : MISS_KIND[4:0];
  wire [KINDS*32-1:0] count_words[0:MONITORS-1];
  wire [32*32-1:0] snapshot_words[0:MONITORS-1];
  wire [31:0] u2_count = count_words[u2_monitor_reg][u2_kind*32+:32];
  wire [31:0] u2_count_next = (&u2_count) ? u2_count : u2_count + 32'd1;

  genvar kind;
  generate
    for (mon = 0; mon < MONITORS; mon = mon + 1) begin : g_monitor
      localparam [2:0] MonitorId = mon;
      wire [KINDS*32-1:0] snapshot_flat;

      for (kind = 0; kind < KINDS; kind = kind + 1) begin : g_kind
        localparam [4:0] KindId = kind;
        reg [31:0] count_reg;
        reg [31:0] snapshot_reg;
        reg [31:0] count_next;

        always @(*) begin
          count_next = count_reg;
          if (kind == KINDS - 1) begin
            if (drop_d3_reg[mon] && !(&count_reg)) begin
              count_next = count_reg + 32'd1;
            end
          end else if (u2_valid_reg && (u2_monitor_reg == MonitorId) && (u2_kind == KindId)) begin
            count_next = u2_count_next;
          end
        end

        always @(posedge clk) begin
          if (!rst_n) begin
            count_reg <= 32'd0;
            snapshot_reg <= 32'd0;
          end else begin
            count_reg <= (act_epoch || kill[mon]) ? 32'd0 : count_next;
            if (act_epoch) begin
              snapshot_reg <= count_next;
            end
          end
        end

        assign count_words[mon][kind*32+:32] = count_reg;
        assign snapshot_flat[kind*32+:32] = snapshot_reg;
      end

      assign snapshot_words[mon] = {{(32 - KINDS) * 32{1'b0}}, snapshot_flat};
    end
  endgenerate

  // Snapshot reads
  reg [31:0] win_data_reg;
  reg bus_valid_reg;
  reg [2:0] bus_monitor_reg;
  reg [4:0] bus_entry_reg;
  reg [31:0] bus_data_reg;

  always @(posedge clk) begin
    win_data_reg <= snapshot_words[win_rd_monitor][win_rd_entry*32+:32];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      bus_valid_reg <= 1'b0;
    end else begin
      bus_valid_reg <= umon_rd_valid;
    end
  end

  always @(posedge clk) begin
    bus_monitor_reg <= umon_rd_monitor;
    bus_entry_reg   <= umon_rd_entry;
    if (bus_valid_reg) begin
      bus_data_reg <= snapshot_words[bus_monitor_reg][bus_entry_reg*32+:32];
    end
  end

  assign win_rd_data  = win_data_reg;
  assign umon_rd_data = bus_data_reg;

  // Only the four demand events are sampled, and they share one PARTID
  wire unused_events = &{1'b0, ev_valid, ev_partid};

endmodule
