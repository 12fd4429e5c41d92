// Behavioral models of the ASAP7 fakeram7 and fakeregfile macros for netlist simulation

module bll_model_sp #(
    parameter integer DEPTH = 256,
    parameter integer ADDR_W = 8,
    parameter integer WIDTH = 32
) (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [ADDR_W-1:0] addr_in,
    input wire [WIDTH-1:0] wd_in,
    output reg [WIDTH-1:0] rd_out
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // The read data holds through a write
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule

module bll_model_rf #(
    parameter integer DEPTH = 32,
    parameter integer ADDR_W = 5,
    parameter integer WIDTH = 46
) (
    input wire wclk,
    input wire wen_in,
    input wire [ADDR_W-1:0] waddr_in,
    input wire [WIDTH-1:0] wdata_in,
    input wire [WIDTH-1:0] wmask_in,
    input wire rclk,
    input wire ren_in,
    input wire [ADDR_W-1:0] raddr_in,
    output reg [WIDTH-1:0] rdata_out
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule

module fakeram7_256x256 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [7:0] addr_in,
    input wire [255:0] wd_in,
    output wire [255:0] rd_out
);

  bll_model_sp #(
      .DEPTH(256),
      .ADDR_W(8),
      .WIDTH(256)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram7_256x32 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [7:0] addr_in,
    input wire [31:0] wd_in,
    output wire [31:0] rd_out
);

  bll_model_sp #(
      .DEPTH(256),
      .ADDR_W(8),
      .WIDTH(32)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram7_256x34 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [7:0] addr_in,
    input wire [33:0] wd_in,
    output wire [33:0] rd_out
);

  bll_model_sp #(
      .DEPTH(256),
      .ADDR_W(8),
      .WIDTH(34)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram7_2048x39 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [10:0] addr_in,
    input wire [38:0] wd_in,
    output wire [38:0] rd_out
);

  bll_model_sp #(
      .DEPTH(2048),
      .ADDR_W(11),
      .WIDTH(39)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram7_128x64 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [6:0] addr_in,
    input wire [63:0] wd_in,
    output wire [63:0] rd_out
);

  bll_model_sp #(
      .DEPTH(128),
      .ADDR_W(7),
      .WIDTH(64)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram7_64x256 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [5:0] addr_in,
    input wire [255:0] wd_in,
    output wire [255:0] rd_out
);

  bll_model_sp #(
      .DEPTH(64),
      .ADDR_W(6),
      .WIDTH(256)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram7_64x21 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [5:0] addr_in,
    input wire [20:0] wd_in,
    output wire [20:0] rd_out
);

  bll_model_sp #(
      .DEPTH(64),
      .ADDR_W(6),
      .WIDTH(21)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram7_64x25 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [5:0] addr_in,
    input wire [24:0] wd_in,
    output wire [24:0] rd_out
);

  bll_model_sp #(
      .DEPTH(64),
      .ADDR_W(6),
      .WIDTH(25)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram7_64x28 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [5:0] addr_in,
    input wire [27:0] wd_in,
    output wire [27:0] rd_out
);

  bll_model_sp #(
      .DEPTH(64),
      .ADDR_W(6),
      .WIDTH(28)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeregfile_128x64 (
    input wire wclk,
    input wire wen_in,
    input wire [6:0] waddr_in,
    input wire [63:0] wdata_in,
    input wire [63:0] wmask_in,
    input wire rclk,
    input wire ren_in,
    input wire [6:0] raddr_in,
    output wire [63:0] rdata_out
);

  bll_model_rf #(
      .DEPTH(128),
      .ADDR_W(7),
      .WIDTH(64)
  ) u_model (
      .wclk(wclk),
      .wen_in(wen_in),
      .waddr_in(waddr_in),
      .wdata_in(wdata_in),
      .wmask_in(wmask_in),
      .rclk(rclk),
      .ren_in(ren_in),
      .raddr_in(raddr_in),
      .rdata_out(rdata_out)
  );

endmodule

module fakeregfile_64x64 (
    input wire wclk,
    input wire wen_in,
    input wire [5:0] waddr_in,
    input wire [63:0] wdata_in,
    input wire [63:0] wmask_in,
    input wire rclk,
    input wire ren_in,
    input wire [5:0] raddr_in,
    output wire [63:0] rdata_out
);

  bll_model_rf #(
      .DEPTH(64),
      .ADDR_W(6),
      .WIDTH(64)
  ) u_model (
      .wclk(wclk),
      .wen_in(wen_in),
      .waddr_in(waddr_in),
      .wdata_in(wdata_in),
      .wmask_in(wmask_in),
      .rclk(rclk),
      .ren_in(ren_in),
      .raddr_in(raddr_in),
      .rdata_out(rdata_out)
  );

endmodule

module fakeregfile_32x46 (
    input wire wclk,
    input wire wen_in,
    input wire [4:0] waddr_in,
    input wire [45:0] wdata_in,
    input wire [45:0] wmask_in,
    input wire rclk,
    input wire ren_in,
    input wire [4:0] raddr_in,
    output wire [45:0] rdata_out
);

  bll_model_rf #(
      .DEPTH(32),
      .ADDR_W(5),
      .WIDTH(46)
  ) u_model (
      .wclk(wclk),
      .wen_in(wen_in),
      .waddr_in(waddr_in),
      .wdata_in(wdata_in),
      .wmask_in(wmask_in),
      .rclk(rclk),
      .ren_in(ren_in),
      .raddr_in(raddr_in),
      .rdata_out(rdata_out)
  );

endmodule
