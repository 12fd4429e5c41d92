// One-read one-write RAM wrapper with a one-cycle registered read.
// A read and a write to the same address in one cycle return the old data.
// With BLL_USE_MACROS defined at build time, arrays over 4096 bits are tiled
// with ASAP7 fakeregfile macros and smaller ones stay in flops.
module bll_ram_1r1w (
    clk,
    we,
    waddr,
    wdata,
    re,
    raddr,
    rdata
);

  parameter DEPTH = 64;
  parameter WIDTH = 64;

  localparam ADDR_W = $clog2(DEPTH);
  localparam NUM_KINDS = 3;

  input clk;
  input we;
  input [ADDR_W-1:0] waddr;
  input [WIDTH-1:0] wdata;
  input re;
  input [ADDR_W-1:0] raddr;
  output [WIDTH-1:0] rdata;

  // Macro table, same order as bll_ram_1r1w_tile
  function integer kind_depth;
    input integer kind;
    begin
      case (kind)
        0: kind_depth = 128;
        1: kind_depth = 64;
        default: kind_depth = 32;
      endcase
    end
  endfunction

  function integer kind_width;
    input integer kind;
    begin
      kind_width = (kind == 2) ? 46 : 64;
    end
  endfunction

  // Cost is the macro bits spent plus 1024 bits per instance for periphery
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
        cost = rows * cols * (kind_depth(kind) * kind_width(kind) + 1024);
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

      wire [MACRO_ADDR_W-1:0] macro_waddr;
      wire [MACRO_ADDR_W-1:0] macro_raddr;
      wire [ROW_W-1:0] write_row;
      wire [ROW_W-1:0] read_row;
      wire [COLS*MACRO_W-1:0] wdata_padded;
      wire [ROWS*COLS*MACRO_W-1:0] row_data;
      reg [ROW_W-1:0] read_row_reg;

      // Address split
      if (ADDR_W > MACRO_ADDR_W) begin : g_rows
        assign macro_waddr = waddr[MACRO_ADDR_W-1:0];
        assign macro_raddr = raddr[MACRO_ADDR_W-1:0];
        assign write_row = waddr[ADDR_W-1:MACRO_ADDR_W];
        assign read_row = raddr[ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_one_row
        assign macro_waddr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, waddr};
        assign macro_raddr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, raddr};
        assign write_row = {ROW_W{1'b0}};
        assign read_row = {ROW_W{1'b0}};
      end

      if (PAD_W > 0) begin : g_pad
        assign wdata_padded = {{PAD_W{1'b0}}, wdata};
      end else begin : g_no_pad
        assign wdata_padded = wdata;
      end

      // Macro array. The register files read before they write in a cycle,
      // which keeps the old-data rule for a same-address read and write.
      genvar row_index;
      genvar col_index;
      for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row
        for (col_index = 0; col_index < COLS; col_index = col_index + 1) begin : g_col
          bll_ram_1r1w_tile #(
              .KIND(KIND)
          ) u_tile (
              .clk  (clk),
              .we   (we && (write_row == row_index)),
              .waddr(macro_waddr),
              .wdata(wdata_padded[col_index*MACRO_W+:MACRO_W]),
              .re   (re && (read_row == row_index)),
              .raddr(macro_raddr),
              .rdata(row_data[(row_index*COLS+col_index)*MACRO_W+:MACRO_W])
          );
        end
      end

      // Read row select
      always @(posedge clk) begin
        if (re) begin
          read_row_reg <= read_row;
        end
      end

      assign rdata = row_data[read_row_reg*COLS*MACRO_W+:WIDTH];
    end else begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1]  /*verilator public_flat_rw*/;
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (we) begin
          mem[waddr] <= wdata;
        end
      end

      always @(posedge clk) begin
        if (re) begin
          rdata_reg <= mem[raddr];
        end
      end

      assign rdata = rdata_reg;
    end
  endgenerate

endmodule
