`include "bll_defs.vh"

// Byte offset of the next beat of a burst that stays inside one line
module bll_ingress_step (
    input  wire [`BLL_OFFSET_W-1:0] offset,
    input  wire [              3:0] len,
    input  wire [              2:0] size,
    input  wire [              1:0] burst,
    output wire [`BLL_OFFSET_W-1:0] next_offset
);

  localparam [1:0] BurstFixed = 2'd0;
  localparam [1:0] BurstWrap = 2'd2;

  // Only bursts that passed bll_ingress_decode get here, so the window of a
  // WRAP burst is at most the line and its length fits in four bits. The
  // carry out of the line after the last INCR beat is dropped.
  wire [6:0] size_bytes = 7'd1 << size;
  wire [6:0] aligned = {1'b0, offset} & ~(size_bytes - 7'd1);
  wire [6:0] incremented = aligned + size_bytes;
  wire [6:0] window = ({3'd0, len} + 7'd1) << size;
  wire [6:0] window_mask = window - 7'd1;
  wire [6:0] wrapped = ({1'b0, offset} & ~window_mask) | (incremented & window_mask);

  reg  [6:0] next_value;

  always @(*) begin
    case (burst)
      BurstFixed: next_value = {1'b0, offset};
      BurstWrap: next_value = wrapped;
      default: next_value = incremented;
    endcase
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [6:0] next_full = next_value;
  /* verilator lint_on UNUSEDSIGNAL */
  assign next_offset = next_full[`BLL_OFFSET_W-1:0];

endmodule
