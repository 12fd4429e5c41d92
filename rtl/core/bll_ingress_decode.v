`include "bll_defs.vh"

// Checks that an AXI burst stays inside the 64-byte line of its start
// address. Anything else is an error burst, answered with SLVERR.
module bll_ingress_decode #(
    parameter integer DATA_W = 256
) (
    input  wire [`BLL_OFFSET_W-1:0] offset,
    input  wire [              7:0] len,
    input  wire [              2:0] size,
    input  wire [              1:0] burst,
    output wire                     error
);

  localparam integer BytesBeat = DATA_W / 8;
  localparam integer MaxSizeValue = $clog2(BytesBeat);
  localparam [2:0] MaxSize = MaxSizeValue[2:0];
  localparam [1:0] BurstFixed = 2'd0;
  localparam [1:0] BurstIncr = 2'd1;
  localparam [1:0] BurstWrap = 2'd2;
  localparam [15:0] LineBytes = `BLL_LINE_BYTES;

  wire [15:0] size_bytes = 16'd1 << size;
  wire [15:0] span = ({8'd0, len} + 16'd1) << size;
  wire [15:0] aligned_offset = {10'd0, offset} & ~(size_bytes - 16'd1);
  wire [15:0] incr_end = aligned_offset + span;
  wire wrap_len_ok = (len == 8'd1) || (len == 8'd3) || (len == 8'd7) || (len == 8'd15);
  wire wrap_aligned = (({10'd0, offset} & (size_bytes - 16'd1)) == 16'd0);

  reg bad;

  always @(*) begin
    bad = 1'b0;
    if (size > MaxSize) begin
      bad = 1'b1;
    end
    case (burst)
      BurstFixed: begin
        if (len != 8'd0) begin
          bad = 1'b1;
        end
      end
      BurstIncr: begin
        if (incr_end > LineBytes) begin
          bad = 1'b1;
        end
      end
      BurstWrap: begin
        if (!wrap_len_ok || !wrap_aligned || (span > LineBytes)) begin
          bad = 1'b1;
        end
      end
      default: bad = 1'b1;
    endcase
  end

  assign error = bad;

endmodule
