// One ASAP7 single-port macro picked by KIND, sized by bll_ram_tiles
module bll_ram_sp_tile (
    clk,
    ce,
    we,
    addr,
    wdata,
    rdata
);

  parameter KIND = 0;
  parameter ADDR_W = 8;
  parameter MACRO_W = 256;

  // Macro kinds
  localparam KIND_256X256 = 0;
  localparam KIND_256X32 = 1;
  localparam KIND_256X34 = 2;
  localparam KIND_2048X39 = 3;
  localparam KIND_128X64 = 4;
  localparam KIND_64X256 = 5;
  localparam KIND_64X21 = 6;
  localparam KIND_64X25 = 7;
  localparam KIND_64X28 = 8;


  input clk;
  input ce;
  input we;
  input [ADDR_W-1:0] addr;
  input [MACRO_W-1:0] wdata;
  output [MACRO_W-1:0] rdata;

  generate
    case (KIND)
      KIND_256X256: begin : g_256x256
        fakeram7_256x256 u_macro (
            .clk(clk),
            .ce_in(ce),
            .we_in(we),
            .addr_in(addr),
            .wd_in(wdata),
            .rd_out(rdata)
        );
      end
      KIND_256X32: begin : g_256x32
        fakeram7_256x32 u_macro (
            .clk(clk),
            .ce_in(ce),
            .we_in(we),
            .addr_in(addr),
            .wd_in(wdata),
            .rd_out(rdata)
        );
      end
      KIND_256X34: begin : g_256x34
        fakeram7_256x34 u_macro (
            .clk(clk),
            .ce_in(ce),
            .we_in(we),
            .addr_in(addr),
            .wd_in(wdata),
            .rd_out(rdata)
        );
      end
      KIND_2048X39: begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk(clk),
            .ce_in(ce),
            .we_in(we),
            .addr_in(addr),
            .wd_in(wdata),
            .rd_out(rdata)
        );
      end
      KIND_128X64: begin : g_128x64
        fakeram7_128x64 u_macro (
            .clk(clk),
            .ce_in(ce),
            .we_in(we),
            .addr_in(addr),
            .wd_in(wdata),
            .rd_out(rdata)
        );
      end
      KIND_64X256: begin : g_64x256
        fakeram7_64x256 u_macro (
            .clk(clk),
            .ce_in(ce),
            .we_in(we),
            .addr_in(addr),
            .wd_in(wdata),
            .rd_out(rdata)
        );
      end
      KIND_64X21: begin : g_64x21
        fakeram7_64x21 u_macro (
            .clk(clk),
            .ce_in(ce),
            .we_in(we),
            .addr_in(addr),
            .wd_in(wdata),
            .rd_out(rdata)
        );
      end
      KIND_64X25: begin : g_64x25
        fakeram7_64x25 u_macro (
            .clk(clk),
            .ce_in(ce),
            .we_in(we),
            .addr_in(addr),
            .wd_in(wdata),
            .rd_out(rdata)
        );
      end
      default:
      begin : g_64x28
        fakeram7_64x28 u_macro (
            .clk(clk),
            .ce_in(ce),
            .we_in(we),
            .addr_in(addr),
            .wd_in(wdata),
            .rd_out(rdata)
        );
      end
    endcase
  endgenerate

endmodule
