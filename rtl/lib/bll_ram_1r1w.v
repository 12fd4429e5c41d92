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

  input clk;
  input we;
  input [ADDR_W-1:0] waddr;
  input [WIDTH-1:0] wdata;
  input re;
  input [ADDR_W-1:0] raddr;
  output [WIDTH-1:0] rdata;

`ifdef BLL_USE_MACROS
  localparam FLOP_LIMIT = 4096;
  localparam USE_MACROS = (DEPTH * WIDTH > FLOP_LIMIT);
`else
  localparam USE_MACROS = 0;
`endif

  generate
    if (USE_MACROS) begin : g_macro
      bll_ram_tiles #(
          .DEPTH  (DEPTH),
          .WIDTH  (WIDTH),
          .REGFILE(1)
      ) u_tiles (
          .clk  (clk),
          .we   (we),
          .waddr(waddr),
          .wdata(wdata),
          .re   (re),
          .raddr(raddr),
          .rdata(rdata)
      );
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
