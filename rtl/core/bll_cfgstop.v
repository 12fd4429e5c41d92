`include "bll_defs.vh"

// Configuration stop of one slice. It keeps the slice's shadow and active
// copies of PART_CFG and the monitor bindings, copies shadow to active on the
// apply pulse, counts the slice's per-PARTID events and answers slice-local
// register reads. Error entries of the slice's units are queued here and
// forwarded to the register block one at a time.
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
    input  wire                       cfg_wr_valid,
    input  wire [`BLL_APB_ADDR_W-1:0] cfg_wr_addr,
    input  wire [               31:0] cfg_wr_data,
    input  wire                       cfg_apply,
    input  wire                       cfg_epoch,
    input  wire                       cfg_rd_valid,
    input  wire [                2:0] cfg_rd_slice,
    input  wire [`BLL_APB_ADDR_W-1:0] cfg_rd_addr,
    output wire                       cfg_rd_ack,
    output wire [               31:0] cfg_rd_data,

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
  localparam [3:0] LastKind = `BLL_CNT_STASH_FALLBACK;
  localparam integer UsedKinds = {28'd0, LastKind} + 1;
  localparam integer ErrW = `BLL_ERR_W + `BLL_LINE_W + PARTID_W + `BLL_WAY_W + 8;
  localparam integer PartCount = NUM_PARTIDS;
  localparam [5:0] NumParts = PartCount[5:0];
  localparam [`BLL_APB_ADDR_W-1:0] PartBase = `BLL_APB_ADDR_W'h01000;
  localparam [`BLL_APB_ADDR_W-1:0] UmonBase = `BLL_APB_ADDR_W'h00100;

  // PART_CFG fields
  reg [18:0] shadow_guarantee_reg[0:NUM_PARTIDS-1];
  reg [18:0] shadow_ceiling_reg[0:NUM_PARTIDS-1];
  reg [6:0] shadow_reserve_reg[0:NUM_PARTIDS-1];
  reg [6:0] shadow_cap_reg[0:NUM_PARTIDS-1];
  reg [31:0] shadow_fill_bw_reg[0:NUM_PARTIDS-1];
  reg [31:0] shadow_wb_bw_reg[0:NUM_PARTIDS-1];
  reg [15:0] shadow_stash_reg[0:NUM_PARTIDS-1];
  reg [7:0] shadow_weight_reg[0:NUM_PARTIDS-1];
  reg [7:0] shadow_read_cap_reg[0:NUM_PARTIDS-1];
  reg [5:0] shadow_write_cap_reg[0:NUM_PARTIDS-1];
  reg [5:0] shadow_umon_reg[0:7];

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

  wire                       part_write = cfg_wr_valid &&
      (cfg_wr_addr[`BLL_APB_ADDR_W-1:10] == PartBase[`BLL_APB_ADDR_W-1:10]);
  wire [PARTID_W-1:0] part_index = cfg_wr_addr[5+:PARTID_W];
  wire [2:0] part_field = cfg_wr_addr[4:2];
  wire part_in_range = ({1'b0, cfg_wr_addr[9:5]} < NumParts);
  wire umon_write = cfg_wr_valid &&
      (cfg_wr_addr[`BLL_APB_ADDR_W-1:5] == UmonBase[`BLL_APB_ADDR_W-1:5]);

  // Shadow writes and apply
  integer part;
  integer mon;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (part = 0; part < NUM_PARTIDS; part = part + 1) begin
        shadow_guarantee_reg[part] <= 19'd0;
        shadow_ceiling_reg[part] <= CeilingReset;
        shadow_reserve_reg[part] <= `BLL_RST_MSHR_RES;
        shadow_cap_reg[part] <= `BLL_RST_MSHR_CAP;
        shadow_fill_bw_reg[part] <= 32'h8010_0000;
        shadow_wb_bw_reg[part] <= 32'h8010_0000;
        shadow_stash_reg[part] <= 16'd0;
        shadow_weight_reg[part] <= `BLL_RST_WEIGHT;
        shadow_read_cap_reg[part] <= 8'd128;
        shadow_write_cap_reg[part] <= 6'd32;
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
        shadow_umon_reg[mon] <= 6'd0;
        active_umon_reg[mon] <= 6'd0;
      end
      apply_reg <= 1'b0;
      epoch_reg <= 1'b0;
    end else begin
      apply_reg <= cfg_apply;
      epoch_reg <= cfg_epoch;

      if (part_write && part_in_range) begin
        case (part_field)
          3'd0: shadow_guarantee_reg[part_index] <= cfg_wr_data[18:0];
          3'd1: shadow_ceiling_reg[part_index] <= cfg_wr_data[18:0];
          3'd2: begin
            shadow_reserve_reg[part_index] <= cfg_wr_data[6:0];
            shadow_cap_reg[part_index] <= cfg_wr_data[14:8];
          end
          3'd3: shadow_fill_bw_reg[part_index] <= cfg_wr_data & 32'h80FF_FFFF;
          3'd4: shadow_wb_bw_reg[part_index] <= cfg_wr_data & 32'h80FF_FFFF;
          3'd5: shadow_stash_reg[part_index] <= cfg_wr_data[15:0];
          3'd6: shadow_weight_reg[part_index] <= cfg_wr_data[7:0];
          default: begin
            shadow_read_cap_reg[part_index]  <= cfg_wr_data[7:0];
            shadow_write_cap_reg[part_index] <= cfg_wr_data[21:16];
          end
        endcase
      end
      if (umon_write) begin
        shadow_umon_reg[cfg_wr_addr[4:2]] <= {cfg_wr_data[31], cfg_wr_data[4:0]};
      end

      // every stop sees the apply pulse in the same cycle
      if (cfg_apply) begin
        for (part = 0; part < NUM_PARTIDS; part = part + 1) begin
          active_guarantee_reg[part] <= shadow_guarantee_reg[part];
          active_ceiling_reg[part] <= shadow_ceiling_reg[part];
          active_reserve_reg[part] <= shadow_reserve_reg[part];
          active_cap_reg[part] <= shadow_cap_reg[part];
          active_fill_bw_reg[part] <= shadow_fill_bw_reg[part];
          active_wb_bw_reg[part] <= shadow_wb_bw_reg[part];
          active_stash_reg[part] <= shadow_stash_reg[part];
          active_weight_reg[part] <= shadow_weight_reg[part];
          active_read_cap_reg[part] <= shadow_read_cap_reg[part];
          active_write_cap_reg[part] <= shadow_write_cap_reg[part];
        end
        for (mon = 0; mon < 8; mon = mon + 1) begin
          active_umon_reg[mon] <= shadow_umon_reg[mon];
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

  // Event counters, one per event type and PARTID
  wire [CountW-1:0] count_value[0:`BLL_NUM_CNT*NUM_PARTIDS-1];
  wire [15:0] occupancy_value[0:NUM_PARTIDS-1];
  wire [18:0] view_value[0:NUM_PARTIDS-1];
  wire [15:0] stash_occ_value[0:NUM_PARTIDS-1];
  genvar kind;
  generate
    for (index = 0; index < NUM_PARTIDS; index = index + 1) begin : g_part_count
      localparam [PARTID_W-1:0] PartId = index;
      for (kind = 0; kind < `BLL_NUM_CNT; kind = kind + 1) begin : g_kind
        if (kind == `BLL_CNT_OCCUPANCY ||
            (kind >= UsedKinds && kind != `BLL_CNT_UNREGULATED)) begin : g_unused
          assign count_value[kind*NUM_PARTIDS+index] = {CountW{1'b0}};
        end else begin : g_counter
          reg [CountW-1:0] count_reg;
          always @(posedge clk) begin
            if (!rst_n) begin
              count_reg <= {CountW{1'b0}};
            end else if (ev_valid[kind] && ev_partid[kind*PARTID_W+:PARTID_W] == PartId) begin
              count_reg <= count_reg + 1'b1;
            end
          end
          assign count_value[kind*NUM_PARTIDS+index] = count_reg;
        end
      end

      // the ring stop and the stash unit keep the levels
      assign occupancy_value[index] = occupancy[index*16+:16];
      assign view_value[index] = view[index*19+:19];
      assign stash_occ_value[index] = stash_occ[index*16+:16];
    end
  endgenerate

  // Byte offsets and counter slots with no counter behind them
  wire unused_inputs = &{
    1'b0,
    cfg_wr_addr[1:0],
    ev_valid[`BLL_NUM_CNT-1:UsedKinds],
    ev_valid[`BLL_CNT_OCCUPANCY],
    ev_partid[`BLL_NUM_CNT*PARTID_W-1:(UsedKinds)*PARTID_W],
    ev_partid[PARTID_W-1:0]
  };

  // Slice-local reads, address registered, data one cycle later
  reg read_valid_reg;
  reg [11:0] read_offset_reg;
  reg ack_reg;
  reg [31:0] ack_data_reg;
  // The slice number comes in as a port, so all slices share one module
  wire read_hit = cfg_rd_valid && (cfg_rd_slice == slice_id) &&
      (cfg_rd_addr[`BLL_APB_ADDR_W-1:12] == {5'h02, slice_id});
  wire [PARTID_W-1:0] read_part = read_offset_reg[6+:PARTID_W];
  wire [3:0] read_kind = read_offset_reg[5:2];
  wire read_part_ok = ({1'b0, read_offset_reg[10:6]} < NumParts);
  reg [31:0] read_value;

  always @(*) begin
    read_value = 32'd0;
    if (!read_offset_reg[11]) begin
      if (read_part_ok) begin
        if (read_kind == `BLL_CNT_OCCUPANCY) begin
          read_value = {16'd0, occupancy_value[read_part]};
        end else if (read_kind == `BLL_CNT_VIEW) begin
          read_value = {13'd0, view_value[read_part]};
        end else if (read_kind == `BLL_CNT_STASH_OCC) begin
          read_value = {16'd0, stash_occ_value[read_part]};
        end else begin
          read_value = count_value[{read_kind, read_part}];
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
