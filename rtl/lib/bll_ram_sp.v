// Single-port RAM wrapper, one-cycle registered read, read-first.
// Simulation uses a plain array that cocotb can reach through VPI. With
// BLL_USE_MACROS defined at build time, arrays over 4096 bits are tiled with
// the cheapest fit of ASAP7 fakeram7 macros and smaller ones stay in flops.
module bll_ram_sp (
    clk,
    en,
    we,
    addr,
    wdata,
    rdata
);

  parameter DEPTH = 256;
  parameter WIDTH = 32;

  localparam ADDR_W = $clog2(DEPTH);
  localparam NUM_KINDS = 9;

  input clk;
  input en;
  input we;
  input [ADDR_W-1:0] addr;
  input [WIDTH-1:0] wdata;
  output [WIDTH-1:0] rdata;

  // Macro table, same order as bll_ram_sp_tile
  function integer kind_depth;
    input integer kind;
    begin
      case (kind)
        3: kind_depth = 2048;
        4: kind_depth = 128;
        5, 6, 7, 8: kind_depth = 64;
        default: kind_depth = 256;
      endcase
    end
  endfunction

  function integer kind_width;
    input integer kind;
    begin
      case (kind)
        0: kind_width = 256;
        1: kind_width = 32;
        2: kind_width = 34;
        3: kind_width = 39;
        4: kind_width = 64;
        5: kind_width = 256;
        6: kind_width = 21;
        7: kind_width = 25;
        default: kind_width = 28;
      endcase
    end
  endfunction

  // Cost is the macro bits spent plus 2048 bits per instance, which stands
  // in for the periphery and keeps shallow arrays off many small macros.
  function integer best_kind;
    input integer depth;
    input integer width;
    integer kind;
    integer rows;
    integer cols;
    integer cost;
    integer best_cost;
    begin
      best_kind = 0;
      best_cost = 0;
      for (kind = 0; kind < NUM_KINDS; kind = kind + 1) begin
        rows = (depth + kind_depth(kind) - 1) / kind_depth(kind);
        cols = (width + kind_width(kind) - 1) / kind_width(kind);
        cost = rows * cols * (kind_depth(kind) * kind_width(kind) + 2048);
        if (kind == 0 || cost < best_cost) begin
          best_kind = kind;
          best_cost = cost;
        end
      end
    end
  endfunction

`ifdef BLL_USE_MACROS
  localparam FLOP_LIMIT = 4096;
  localparam USE_MACROS = (DEPTH * WIDTH > FLOP_LIMIT);
`else
  localparam USE_MACROS = 0;
`endif

  generate
    if (USE_MACROS) begin : g_macro
      localparam KIND = best_kind(DEPTH, WIDTH);
      localparam MACRO_DEPTH = kind_depth(KIND);
      localparam MACRO_W = kind_width(KIND);
      localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
      localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
      localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam PAD_W = COLS * MACRO_W - WIDTH;

      wire [MACRO_ADDR_W-1:0] macro_addr;
      wire [ROW_W-1:0] row;
      wire [COLS*MACRO_W-1:0] wdata_padded;
      wire [ROWS*COLS*MACRO_W-1:0] row_data;
      reg [ROW_W-1:0] row_reg;

      // Address split
      if (ADDR_W > MACRO_ADDR_W) begin : g_rows
        assign macro_addr = addr[MACRO_ADDR_W-1:0];
        assign row = addr[ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_one_row
        assign macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr};
        assign row = {ROW_W{1'b0}};
      end

      if (PAD_W > 0) begin : g_pad
        assign wdata_padded = {{PAD_W{1'b0}}, wdata};
      end else begin : g_no_pad
        assign wdata_padded = wdata;
      end

      // Macro array
      genvar row_index;
      genvar col_index;
      for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row
        for (col_index = 0; col_index < COLS; col_index = col_index + 1) begin : g_col
          bll_ram_sp_tile #(
              .KIND(KIND)
          ) u_tile (
              .clk  (clk),
              .ce   (en && (row == row_index)),
              .we   (we),
              .addr (macro_addr),
              .wdata(wdata_padded[col_index*MACRO_W+:MACRO_W]),
              .rdata(row_data[(row_index*COLS+col_index)*MACRO_W+:MACRO_W])
          );
        end
      end

      // Read row select
      always @(posedge clk) begin
        if (en) begin
          row_reg <= row;
        end
      end

      assign rdata = row_data[row_reg*COLS*MACRO_W+:WIDTH];
    end else begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1]  /*verilator public_flat_rw*/;
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem[addr] <= wdata;
          end
          rdata_reg <= mem[addr];
        end
      end

      assign rdata = rdata_reg;
    end
  endgenerate

endmodule
