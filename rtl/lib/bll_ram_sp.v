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

  input clk;
  input en;
  input we;
  input [ADDR_W-1:0] addr;
  input [WIDTH-1:0] wdata;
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
          .REGFILE(0)
      ) u_tiles (
          .clk  (clk),
          .we   (we),
          .waddr(addr),
          .wdata(wdata),
          .re   (en),
          .raddr(addr),
          .rdata(rdata)
      );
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
