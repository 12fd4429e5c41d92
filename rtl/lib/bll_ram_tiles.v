// Macro array behind both RAM wrappers when BLL_USE_MACROS is defined.
// It picks the cheapest ASAP7 macro kind for DEPTH x WIDTH, tiles the array
// with it in rows and columns, and selects the read row a cycle later.
// REGFILE 0 uses the single-port fakeram7 kinds, with raddr as the one
// address and re as the enable. REGFILE 1 uses the fakeregfile kinds.
module bll_ram_tiles (
    clk,
    we,
    waddr,
    wdata,
    re,
    raddr,
    rdata
);

  parameter DEPTH = 256;
  parameter WIDTH = 32;
  parameter REGFILE = 0;

  localparam ADDR_W = $clog2(DEPTH);

  input clk;
  input we;
  input [ADDR_W-1:0] waddr;
  input [WIDTH-1:0] wdata;
  input re;
  input [ADDR_W-1:0] raddr;
  output [WIDTH-1:0] rdata;

  // Macro kinds, numbered as in bll_ram_sp_tile and bll_ram_1r1w_tile
  function integer kind_count;
    input integer regfile;
    begin
      kind_count = regfile ? 3 : 9;
    end
  endfunction

  function integer kind_depth;
    input integer regfile;
    input integer kind;
    begin
      if (regfile) begin
        case (kind)
          0: kind_depth = 128;
          1: kind_depth = 64;
          default: kind_depth = 32;
        endcase
      end else begin
        case (kind)
          3: kind_depth = 2048;
          4: kind_depth = 128;
          5, 6, 7, 8: kind_depth = 64;
          default: kind_depth = 256;
        endcase
      end
    end
  endfunction

  function integer kind_width;
    input integer regfile;
    input integer kind;
    begin
      if (regfile) begin
        kind_width = (kind == 2) ? 46 : 64;
      end else begin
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
    end
  endfunction

  // Cost is the macro bits spent plus a charge per instance for the
  // periphery (2048 bits for a fakeram7, 1024 for a fakeregfile), which
  // keeps shallow arrays off many small macros.
  function integer best_kind;
    input integer regfile;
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
      for (kind = 0; kind < kind_count(regfile); kind = kind + 1) begin
        rows = (depth + kind_depth(regfile, kind) - 1) / kind_depth(regfile, kind);
        cols = (width + kind_width(regfile, kind) - 1) / kind_width(regfile, kind);
        cost = rows * cols *
            (kind_depth(regfile, kind) * kind_width(regfile, kind) + (regfile ? 1024 : 2048));
        if (kind == 0 || cost < best_cost) begin
          best_kind = kind;
          best_cost = cost;
        end
      end
    end
  endfunction

  localparam KIND = best_kind(REGFILE, DEPTH, WIDTH);
  localparam MACRO_DEPTH = kind_depth(REGFILE, KIND);
  localparam MACRO_W = kind_width(REGFILE, KIND);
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
  generate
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
  endgenerate

  // Macro array. The register files read before they write in a cycle,
  // which keeps the old-data rule for a same-address read and write.
  genvar row_index;
  genvar col_index;
  generate
    for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row
      for (col_index = 0; col_index < COLS; col_index = col_index + 1) begin : g_col
        if (REGFILE) begin : g_regfile
          bll_ram_1r1w_tile #(
              .KIND(KIND),
              .ADDR_W(MACRO_ADDR_W),
              .MACRO_W(MACRO_W)
          ) u_tile (
              .clk  (clk),
              .we   (we && (write_row == row_index)),
              .waddr(macro_waddr),
              .wdata(wdata_padded[col_index*MACRO_W+:MACRO_W]),
              .re   (re && (read_row == row_index)),
              .raddr(macro_raddr),
              .rdata(row_data[(row_index*COLS+col_index)*MACRO_W+:MACRO_W])
          );
        end else begin : g_single
          bll_ram_sp_tile #(
              .KIND(KIND),
              .ADDR_W(MACRO_ADDR_W),
              .MACRO_W(MACRO_W)
          ) u_tile (
              .clk  (clk),
              .ce   (re && (read_row == row_index)),
              .we   (we),
              .addr (macro_raddr),
              .wdata(wdata_padded[col_index*MACRO_W+:MACRO_W]),
              .rdata(row_data[(row_index*COLS+col_index)*MACRO_W+:MACRO_W])
          );
        end
      end
    end
  endgenerate

  // Read row select
  always @(posedge clk) begin
    if (re) begin
      read_row_reg <= read_row;
    end
  end

  assign rdata = row_data[read_row_reg*COLS*MACRO_W+:WIDTH];

endmodule
