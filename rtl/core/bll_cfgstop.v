`include "bll_defs.vh"

// Configuration stop of one slice. It keeps the slice's active copy of
// PART_CFG and the monitor bindings, loaded from the register block's shadow
// broadcast on the apply pulse, counts the slice's per-PARTID events and
// answers slice-local register reads. The eight requester event kinds share
// one RAM row per PARTID, updated by a read-modify-write pipe. Error entries
// of the slice's units are queued here and forwarded to the register block
// one at a time.
module bll_cfgstop #(
    parameter integer NUM_SLICES  = 8,
    parameter integer SET_W       = 11,
    parameter integer PARTID_W    = 5,
    parameter integer NUM_PARTIDS = 1 << PARTID_W
) (
    input wire clk,
    input wire rst_n,
    input wire [2:0] slice_id,

    // configuration bus from the register block
    input  wire [NUM_PARTIDS*`BLL_ROW_W-1:0] cfg_shadow,
    input  wire [                   8*6-1:0] cfg_shadow_bind,
    input  wire                              cfg_apply,
    input  wire                              cfg_epoch,
    input  wire                              cfg_rd_valid,
    input  wire [                       2:0] cfg_rd_slice,
    input  wire [       `BLL_APB_ADDR_W-1:0] cfg_rd_addr,
    output wire                              cfg_rd_ack,
    output wire [                      31:0] cfg_rd_data,

    // active configuration
    output wire                      act_apply,
    output wire                      act_epoch,
    output wire [NUM_PARTIDS*19-1:0] act_guarantee,
    output wire [NUM_PARTIDS*19-1:0] act_ceiling,
    output wire [ NUM_PARTIDS*7-1:0] act_mshr_reserve,
    output wire [ NUM_PARTIDS*7-1:0] act_mshr_cap,
    output wire [NUM_PARTIDS*32-1:0] act_fill_bw,
    output wire [NUM_PARTIDS*32-1:0] act_wb_bw,
    output wire [NUM_PARTIDS*16-1:0] act_stash_quota,
    output wire [ NUM_PARTIDS*8-1:0] act_weight,
    output wire [ NUM_PARTIDS*8-1:0] act_read_cap,
    output wire [ NUM_PARTIDS*6-1:0] act_write_cap,
    output wire [           8*6-1:0] act_umon_bind,

    // occupancy and event counters
    input wire                             init_done,
    input wire                             slice_idle,
    input wire                             slice_reclaim,
    input wire [         `BLL_NUM_CNT-1:0] ev_valid,
    input wire [`BLL_NUM_CNT*PARTID_W-1:0] ev_partid,
    input wire [       NUM_PARTIDS*16-1:0] occupancy,
    input wire [       NUM_PARTIDS*19-1:0] view,
    input wire [       NUM_PARTIDS*16-1:0] stash_occ,
    input wire [                     31:0] umon_snapshot,

    // error sources in the slice
    input wire [              2:0] src_err_valid,
    input wire [ 3*`BLL_ERR_W-1:0] src_err_type,
    input wire [3*`BLL_LINE_W-1:0] src_err_line,
    input wire [   3*PARTID_W-1:0] src_err_partid,
    input wire [ 3*`BLL_WAY_W-1:0] src_err_way,
    input wire [          3*8-1:0] src_err_syndrome,

    // error entries to the register block
    output wire                   err_lost,
    output wire                   err_valid,
    input  wire                   err_ready,
    output wire [ `BLL_ERR_W-1:0] err_type,
    output wire [`BLL_LINE_W-1:0] err_line,
    output wire [   PARTID_W-1:0] err_partid,
    output wire [ `BLL_WAY_W-1:0] err_way,
    output wire [            7:0] err_syndrome
);

  localparam integer TotalLines = NUM_SLICES * (1 << SET_W) * `BLL_WAYS;
  localparam [18:0] CeilingReset = TotalLines[18:0];
  localparam integer CountW = 32;
  localparam integer ErrW = `BLL_ERR_W + `BLL_LINE_W + PARTID_W + `BLL_WAY_W + 8;
  localparam integer PartCount = NUM_PARTIDS;
  localparam [5:0] NumParts = PartCount[5:0];
  localparam integer RowW = `BLL_ROW_W;

  // Requester kinds, one RAM column each
  localparam integer Columns = 8;
  localparam integer CountRowW = Columns * CountW;
  localparam integer CountBits = NUM_PARTIDS * CountRowW;
  localparam integer FlopLimit = 4096;
  localparam [Columns*4-1:0] ColumnKinds = {
    `BLL_CNT_STASH_FALLBACK,
    `BLL_CNT_NACK,
    `BLL_CNT_BYPASS,
    `BLL_CNT_FILL,
    `BLL_CNT_WRITE_MISS,
    `BLL_CNT_WRITE_HIT,
    `BLL_CNT_READ_MISS,
    `BLL_CNT_READ_HIT
  };

  // Kinds with their own PARTID, one flop array each
  localparam integer Singles = 5;
  localparam [Singles*4-1:0] SingleKinds = {
    `BLL_CNT_UNREGULATED,
    `BLL_CNT_STASH_UNREAD,
    `BLL_CNT_STASH_HIT,
    `BLL_CNT_EVICTED,
    `BLL_CNT_WRITEBACK
  };

  // Active PART_CFG and bindings
  reg [18:0] active_guarantee_reg[0:NUM_PARTIDS-1];
  reg [18:0] active_ceiling_reg[0:NUM_PARTIDS-1];
  reg [6:0] active_reserve_reg[0:NUM_PARTIDS-1];
  reg [6:0] active_cap_reg[0:NUM_PARTIDS-1];
  reg [31:0] active_fill_bw_reg[0:NUM_PARTIDS-1];
  reg [31:0] active_wb_bw_reg[0:NUM_PARTIDS-1];
  reg [15:0] active_stash_reg[0:NUM_PARTIDS-1];
  reg [7:0] active_weight_reg[0:NUM_PARTIDS-1];
  reg [7:0] active_read_cap_reg[0:NUM_PARTIDS-1];
  reg [5:0] active_write_cap_reg[0:NUM_PARTIDS-1];
  reg [5:0] active_umon_reg[0:7];
  reg apply_reg;
  reg epoch_reg;

  // Apply, every stop loads the broadcast in the same cycle
  integer part;
  integer mon;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (part = 0; part < NUM_PARTIDS; part = part + 1) begin
        active_guarantee_reg[part] <= 19'd0;
        active_ceiling_reg[part] <= CeilingReset;
        active_reserve_reg[part] <= `BLL_RST_MSHR_RES;
        active_cap_reg[part] <= `BLL_RST_MSHR_CAP;
        active_fill_bw_reg[part] <= 32'h8010_0000;
        active_wb_bw_reg[part] <= 32'h8010_0000;
        active_stash_reg[part] <= 16'd0;
        active_weight_reg[part] <= `BLL_RST_WEIGHT;
        active_read_cap_reg[part] <= 8'd128;
        active_write_cap_reg[part] <= 6'd32;
      end
      for (mon = 0; mon < 8; mon = mon + 1) begin
        active_umon_reg[mon] <= 6'd0;
      end
      apply_reg <= 1'b0;
      epoch_reg <= 1'b0;
    end else begin
      apply_reg <= cfg_apply;
      epoch_reg <= cfg_epoch;
      if (cfg_apply) begin
        for (part = 0; part < NUM_PARTIDS; part = part + 1) begin
          active_guarantee_reg[part] <= cfg_shadow[part*RowW+`BLL_ROW_GUARANTEE+:19];
          active_ceiling_reg[part] <= cfg_shadow[part*RowW+`BLL_ROW_CEILING+:19];
          active_reserve_reg[part] <= cfg_shadow[part*RowW+`BLL_ROW_RESERVE+:7];
          active_cap_reg[part] <= cfg_shadow[part*RowW+`BLL_ROW_CAP+:7];
          active_fill_bw_reg[part] <= cfg_shadow[part*RowW+`BLL_ROW_FILL_BW+:32];
          active_wb_bw_reg[part] <= cfg_shadow[part*RowW+`BLL_ROW_WB_BW+:32];
          active_stash_reg[part] <= cfg_shadow[part*RowW+`BLL_ROW_STASH+:16];
          active_weight_reg[part] <= cfg_shadow[part*RowW+`BLL_ROW_WEIGHT+:8];
          active_read_cap_reg[part] <= cfg_shadow[part*RowW+`BLL_ROW_READ_CAP+:8];
          active_write_cap_reg[part] <= cfg_shadow[part*RowW+`BLL_ROW_WRITE_CAP+:6];
        end
        for (mon = 0; mon < 8; mon = mon + 1) begin
          active_umon_reg[mon] <= cfg_shadow_bind[mon*6+:6];
        end
      end
    end
  end

  // Active outputs
  genvar index;
  generate
    for (index = 0; index < NUM_PARTIDS; index = index + 1) begin : g_active
      assign act_guarantee[index*19+:19]   = active_guarantee_reg[index];
      assign act_ceiling[index*19+:19]     = active_ceiling_reg[index];
      assign act_mshr_reserve[index*7+:7]  = active_reserve_reg[index];
      assign act_mshr_cap[index*7+:7]      = active_cap_reg[index];
      assign act_fill_bw[index*32+:32]     = active_fill_bw_reg[index];
      assign act_wb_bw[index*32+:32]       = active_wb_bw_reg[index];
      assign act_stash_quota[index*16+:16] = active_stash_reg[index];
      assign act_weight[index*8+:8]        = active_weight_reg[index];
      assign act_read_cap[index*8+:8]      = active_read_cap_reg[index];
      assign act_write_cap[index*6+:6]     = active_write_cap_reg[index];
    end
    for (index = 0; index < 8; index = index + 1) begin : g_umon
      assign act_umon_bind[index*6+:6] = active_umon_reg[index];
    end
  endgenerate
  assign act_apply = apply_reg;
  assign act_epoch = epoch_reg;

  // Slice-local reads, address registered, data one cycle later
  // The slice number comes in as a port, so all slices share one module
  wire read_hit = cfg_rd_valid && (cfg_rd_slice == slice_id) &&
      (cfg_rd_addr[`BLL_APB_ADDR_W-1:12] == {5'h02, slice_id});
  wire [PARTID_W-1:0] read_request_part = cfg_rd_addr[6+:PARTID_W];
  reg read_valid_reg;
  reg [11:0] read_offset_reg;
  wire [PARTID_W-1:0] read_part = read_offset_reg[6+:PARTID_W];
  wire [3:0] read_kind = read_offset_reg[5:2];
  wire read_part_ok = ({1'b0, read_offset_reg[10:6]} < NumParts);

  // Requester events of one cycle, registered
  reg [Columns-1:0] column_event;
  reg [PARTID_W-1:0] column_partid;
  integer column;
  always @(*) begin
    column_event  = {Columns{1'b0}};
    column_partid = {PARTID_W{1'b0}};
    for (column = 0; column < Columns; column = column + 1) begin
      column_event[column] = ev_valid[ColumnKinds[column*4+:4]];
      column_partid = column_partid | ({PARTID_W{column_event[column]}} &
          ev_partid[ColumnKinds[column*4+:4]*PARTID_W+:PARTID_W]);
    end
  end

  reg event_valid_reg;
  reg [Columns-1:0] event_columns_reg;
  reg [PARTID_W-1:0] event_partid_reg;
  reg update_valid_reg;
  reg [Columns-1:0] update_columns_reg;
  reg [PARTID_W-1:0] update_partid_reg;

  // Forward register, the row written in the cycle before
  reg forward_valid_reg;
  reg [PARTID_W-1:0] forward_partid_reg;
  reg [CountRowW-1:0] forward_row_reg;

  // Rows written since reset. A row whose bit is clear reads as 0.
  reg [NUM_PARTIDS-1:0] written_reg;

  wire [CountRowW-1:0] update_rdata;
  wire [CountRowW-1:0] read_rdata;
  wire forward_update = forward_valid_reg && (forward_partid_reg == update_partid_reg);
  wire [CountRowW-1:0] update_base = forward_update ? forward_row_reg :
      (written_reg[update_partid_reg] ? update_rdata : {CountRowW{1'b0}});

  reg [CountRowW-1:0] update_row;
  integer add;
  always @(*) begin
    for (add = 0; add < Columns; add = add + 1) begin
      update_row[add*CountW+:CountW] = update_base[add*CountW+:CountW] +
          {{(CountW - 1) {1'b0}}, update_columns_reg[add]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      event_valid_reg <= 1'b0;
      event_columns_reg <= {Columns{1'b0}};
      event_partid_reg <= {PARTID_W{1'b0}};
      update_valid_reg <= 1'b0;
      update_columns_reg <= {Columns{1'b0}};
      update_partid_reg <= {PARTID_W{1'b0}};
      forward_valid_reg <= 1'b0;
      forward_partid_reg <= {PARTID_W{1'b0}};
      written_reg <= {NUM_PARTIDS{1'b0}};
    end else begin
      event_valid_reg <= |column_event;
      event_columns_reg <= column_event;
      event_partid_reg <= column_partid;
      update_valid_reg <= event_valid_reg;
      update_columns_reg <= event_columns_reg;
      update_partid_reg <= event_partid_reg;
      forward_valid_reg <= update_valid_reg;
      forward_partid_reg <= update_partid_reg;
      if (update_valid_reg) begin
        written_reg[update_partid_reg] <= 1'b1;
      end
    end
  end

  // The forwarded row is data and needs no reset
  always @(posedge clk) begin
    if (update_valid_reg) begin
      forward_row_reg <= update_row;
    end
  end

  // Requester rows. Events may use the RAM read port in any cycle, so a
  // second copy, written with every update, serves the register reads. Rows
  // that stay in flops need no second copy.
  reg [CountRowW-1:0] read_row;
  generate
    if (CountBits > FlopLimit) begin : g_count_ram
      bll_ram_1r1w #(
          .DEPTH(NUM_PARTIDS),
          .WIDTH(CountRowW)
      ) u_update_ram (
          .clk  (clk),
          .we   (update_valid_reg),
          .waddr(update_partid_reg),
          .wdata(update_row),
          .re   (event_valid_reg),
          .raddr(event_partid_reg),
          .rdata(update_rdata)
      );

      bll_ram_1r1w #(
          .DEPTH(NUM_PARTIDS),
          .WIDTH(CountRowW)
      ) u_read_ram (
          .clk  (clk),
          .we   (update_valid_reg),
          .waddr(update_partid_reg),
          .wdata(update_row),
          .re   (read_hit),
          .raddr(read_request_part),
          .rdata(read_rdata)
      );

      always @(*) begin
        read_row = {CountRowW{1'b0}};
        if (forward_valid_reg && (forward_partid_reg == read_part)) begin
          read_row = forward_row_reg;
        end else if (written_reg[read_part]) begin
          read_row = read_rdata;
        end
      end
    end else begin : g_count_flops
      reg [CountRowW-1:0] row_reg[0:NUM_PARTIDS-1];
      reg [CountRowW-1:0] rdata_reg;

      always @(posedge clk) begin
        if (update_valid_reg) begin
          row_reg[update_partid_reg] <= update_row;
        end
        if (event_valid_reg) begin
          rdata_reg <= row_reg[event_partid_reg];
        end
      end

      assign update_rdata = rdata_reg;
      assign read_rdata   = row_reg[read_part];

      always @(*) begin
        read_row = written_reg[read_part] ? read_rdata : {CountRowW{1'b0}};
      end
    end
  endgenerate

  // Kinds with their own PARTID, events registered before the increment
  wire [CountW-1:0] single_value[0:Singles-1];
  genvar single;
  generate
    for (single = 0; single < Singles; single = single + 1) begin : g_single
      localparam [3:0] Kind = SingleKinds[single*4+:4];
      reg [CountW-1:0] count_reg[0:NUM_PARTIDS-1];
      reg event_reg;
      reg [PARTID_W-1:0] event_part_reg;
      integer entry;

      always @(posedge clk) begin
        if (!rst_n) begin
          for (entry = 0; entry < NUM_PARTIDS; entry = entry + 1) begin
            count_reg[entry] <= {CountW{1'b0}};
          end
          event_reg <= 1'b0;
          event_part_reg <= {PARTID_W{1'b0}};
        end else begin
          event_reg <= ev_valid[Kind];
          event_part_reg <= ev_partid[Kind*PARTID_W+:PARTID_W];
          if (event_reg) begin
            count_reg[event_part_reg] <= count_reg[event_part_reg] + 1'b1;
          end
        end
      end

      assign single_value[single] = count_reg[read_part];
    end
  endgenerate

  // Counter slot of a read
  reg [CountW-1:0] count_value;
  integer slot;
  always @(*) begin
    count_value = {CountW{1'b0}};
    for (slot = 0; slot < Columns; slot = slot + 1) begin
      if (read_kind == ColumnKinds[slot*4+:4]) begin
        count_value = read_row[slot*CountW+:CountW];
      end
    end
    for (slot = 0; slot < Singles; slot = slot + 1) begin
      if (read_kind == SingleKinds[slot*4+:4]) begin
        count_value = single_value[slot];
      end
    end
  end

  // Byte offsets and counter slots with no counter behind them
  wire unused_inputs = &{
    1'b0,
    ev_valid[`BLL_CNT_OCCUPANCY],
    ev_valid[`BLL_CNT_VIEW],
    ev_valid[`BLL_CNT_STASH_OCC],
    ev_partid[`BLL_CNT_OCCUPANCY*PARTID_W+:PARTID_W],
    ev_partid[`BLL_CNT_VIEW*PARTID_W+:PARTID_W],
    ev_partid[`BLL_CNT_STASH_OCC*PARTID_W+:PARTID_W],
    read_request_part
  };

  reg ack_reg;
  reg [31:0] ack_data_reg;
  reg [31:0] read_value;

  always @(*) begin
    read_value = 32'd0;
    if (!read_offset_reg[11]) begin
      if (read_part_ok) begin
        if (read_kind == `BLL_CNT_OCCUPANCY) begin
          read_value = {16'd0, occupancy[read_part*16+:16]};
        end else if (read_kind == `BLL_CNT_VIEW) begin
          read_value = {13'd0, view[read_part*19+:19]};
        end else if (read_kind == `BLL_CNT_STASH_OCC) begin
          read_value = {16'd0, stash_occ[read_part*16+:16]};
        end else begin
          read_value = count_value;
        end
      end
    end else if (read_offset_reg == 12'h800) begin
      read_value = {29'd0, slice_reclaim, slice_idle, init_done};
    end else if (read_offset_reg[11:10] == 2'b11) begin
      read_value = umon_snapshot;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg <= 1'b0;
      read_offset_reg <= 12'd0;
      ack_reg <= 1'b0;
      ack_data_reg <= 32'd0;
    end else begin
      read_valid_reg <= read_hit;
      if (read_hit) begin
        read_offset_reg <= cfg_rd_addr[11:0];
      end
      ack_reg <= read_valid_reg;
      if (read_valid_reg) begin
        ack_data_reg <= read_value;
      end
    end
  end
  assign cfg_rd_ack  = ack_reg;
  assign cfg_rd_data = ack_data_reg;

  // Error queue in arrival order, the sources of one cycle in index order
  reg [ErrW-1:0] queue_reg[0:3];
  reg [1:0] head_reg;
  reg [2:0] count_reg;
  reg lost_reg;
  wire [ErrW-1:0] source_entry[0:2];
  wire pop = err_valid && err_ready;

  genvar source;
  generate
    for (source = 0; source < 3; source = source + 1) begin : g_source
      assign source_entry[source] = {
        src_err_type[source*`BLL_ERR_W+:`BLL_ERR_W],
        src_err_line[source*`BLL_LINE_W+:`BLL_LINE_W],
        src_err_partid[source*PARTID_W+:PARTID_W],
        src_err_way[source*`BLL_WAY_W+:`BLL_WAY_W],
        src_err_syndrome[source*8+:8]
      };
    end
  endgenerate

  // Room counts the entry leaving this cycle
  wire [2:0] room = 3'd4 - count_reg + {2'd0, pop};
  wire [2:0] before_one = {2'd0, src_err_valid[0] && (room != 3'd0)};
  wire take_one = src_err_valid[1] && (before_one < room);
  wire [2:0] before_two = before_one + {2'd0, take_one};
  wire take_two = src_err_valid[2] && (before_two < room);
  wire [2:0] taken = before_two + {2'd0, take_two};
  wire [1:0] tail = head_reg + count_reg[1:0];

  always @(posedge clk) begin
    if (before_one != 3'd0) begin
      queue_reg[tail] <= source_entry[0];
    end
    if (take_one) begin
      queue_reg[tail+before_one[1:0]] <= source_entry[1];
    end
    if (take_two) begin
      queue_reg[tail+before_two[1:0]] <= source_entry[2];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg  <= 2'd0;
      count_reg <= 3'd0;
      lost_reg  <= 1'b0;
    end else begin
      if (pop) begin
        head_reg <= head_reg + 2'd1;
      end
      count_reg <= count_reg + taken - {2'd0, pop};
      lost_reg  <= ({2'd0, src_err_valid[0]} + {2'd0, src_err_valid[1]} +
                   {2'd0, src_err_valid[2]}) != taken;
    end
  end

  assign err_valid = count_reg != 3'd0;
  assign {err_type, err_line, err_partid, err_way, err_syndrome} = queue_reg[head_reg];
  assign err_lost = lost_reg;

endmodule
