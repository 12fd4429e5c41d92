// One ASAP7 register-file macro picked by KIND, sized by bll_ram_tiles
module bll_ram_1r1w_tile (
    clk,
    we,
    waddr,
    wdata,
    re,
    raddr,
    rdata
);

  parameter KIND = 0;
  parameter ADDR_W = 7;
  parameter MACRO_W = 64;

  // Macro kinds
  localparam KIND_128X64 = 0;
  localparam KIND_64X64 = 1;
  localparam KIND_32X46 = 2;


  input clk;
  input we;
  input [ADDR_W-1:0] waddr;
  input [MACRO_W-1:0] wdata;
  input re;
  input [ADDR_W-1:0] raddr;
  output [MACRO_W-1:0] rdata;

  // The write mask is tied to all ones because every write covers the whole
  // macro word. Byte writes are built by read-modify-write above this level.
  wire [MACRO_W-1:0] write_mask = {MACRO_W{1'b1}};

  generate
    case (KIND)
      KIND_128X64: begin : g_128x64
        fakeregfile_128x64 u_macro (
            .wclk(clk),
            .wen_in(we),
            .waddr_in(waddr),
            .wdata_in(wdata),
            .wmask_in(write_mask),
            .rclk(clk),
            .ren_in(re),
            .raddr_in(raddr),
            .rdata_out(rdata)
        );
      end
      KIND_64X64: begin : g_64x64
        fakeregfile_64x64 u_macro (
            .wclk(clk),
            .wen_in(we),
            .waddr_in(waddr),
            .wdata_in(wdata),
            .wmask_in(write_mask),
            .rclk(clk),
            .ren_in(re),
            .raddr_in(raddr),
            .rdata_out(rdata)
        );
      end
      default:
      begin : g_32x46
        fakeregfile_32x46 u_macro (
            .wclk(clk),
            .wen_in(we),
            .waddr_in(waddr),
            .wdata_in(wdata),
            .wmask_in(write_mask),
            .rclk(clk),
            .ren_in(re),
            .raddr_in(raddr),
            .rdata_out(rdata)
        );
      end
    endcase
  endgenerate

endmodule
