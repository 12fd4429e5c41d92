// Synchronous FIFO in flops with first-word fall-through.
// Any DEPTH of two or more is supported because the pointers wrap by compare,
// not by overflow. s_ready depends only on registered state.
module bll_fifo #(
    parameter DEPTH = 4,
    parameter WIDTH = 8
) (
    input clk,
    input rst_n,
    input s_valid,
    output s_ready,
    input [WIDTH-1:0] s_data,
    output m_valid,
    input m_ready,
    output [WIDTH-1:0] m_data,
    output [$clog2(DEPTH+1)-1:0] count
);

  localparam PTR_W = $clog2(DEPTH);
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [PTR_W-1:0] LAST = LAST_INDEX[PTR_W-1:0];
  localparam integer DEPTH_VALUE = DEPTH;
  localparam [COUNT_W-1:0] FULL = DEPTH_VALUE[COUNT_W-1:0];

  reg [WIDTH-1:0] storage[0:DEPTH-1];
  reg [PTR_W-1:0] write_ptr_reg;
  reg [PTR_W-1:0] read_ptr_reg;
  reg [COUNT_W-1:0] count_reg;
  reg [PTR_W-1:0] write_ptr_next;
  reg [PTR_W-1:0] read_ptr_next;
  reg [COUNT_W-1:0] count_next;

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  assign s_ready = (count_reg != FULL);
  assign m_valid = (count_reg != {COUNT_W{1'b0}});
  assign m_data  = storage[read_ptr_reg];
  assign count   = count_reg;

  // Pointer and count update
  always @(*) begin
    write_ptr_next = write_ptr_reg;
    read_ptr_next = read_ptr_reg;
    count_next = count_reg;
    if (push) begin
      write_ptr_next = (write_ptr_reg == LAST) ? {PTR_W{1'b0}} : write_ptr_reg + 1'b1;
    end
    if (pop) begin
      read_ptr_next = (read_ptr_reg == LAST) ? {PTR_W{1'b0}} : read_ptr_reg + 1'b1;
    end
    if (push && !pop) begin
      count_next = count_reg + 1'b1;
    end else if (pop && !push) begin
      count_next = count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg <= {PTR_W{1'b0}};
      read_ptr_reg <= {PTR_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      write_ptr_reg <= write_ptr_next;
      read_ptr_reg <= read_ptr_next;
      count_reg <= count_next;
    end
  end

  // Storage
  always @(posedge clk) begin
    if (push) begin
      storage[write_ptr_reg] <= s_data;
    end
  end

endmodule
