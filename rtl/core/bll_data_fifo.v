// Operation queue of a data bank, a first-word fall-through FIFO in flops.
// The entry behind the tail is written whenever s_load is high. s_valid, the
// late queue choice of an arriving operation, only sets push_reg, and the tail
// moves from that flop in the next cycle. The count and the head include the
// entry of push_reg, so an entry shows in the cycle after s_valid as usual.
module bll_data_fifo #(
    parameter integer DEPTH = 4,
    parameter integer WIDTH = 8
) (
    input wire clk,
    input wire rst_n,

    input  wire                       s_load,
    input  wire                       s_valid,
    output wire                       s_ready,
    input  wire [          WIDTH-1:0] s_data,
    output wire                       m_valid,
    input  wire                       m_ready,
    output wire [          WIDTH-1:0] m_data,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer COUNT_W = $clog2(DEPTH + 1);
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [PTR_W-1:0] LAST = LAST_INDEX[PTR_W-1:0];
  localparam integer DEPTH_VALUE = DEPTH;
  localparam [COUNT_W-1:0] FULL = DEPTH_VALUE[COUNT_W-1:0];

  reg [WIDTH-1:0] storage[0:DEPTH-1];
  reg [PTR_W-1:0] write_ptr_reg;
  reg [PTR_W-1:0] read_ptr_reg;
  reg [COUNT_W-1:0] count_reg;
  reg push_reg;
  reg [PTR_W-1:0] read_ptr_next;

  // Tail and count with the pushed entry
  wire [PTR_W-1:0] tail = !push_reg ? write_ptr_reg :
      (write_ptr_reg == LAST) ? {PTR_W{1'b0}} : write_ptr_reg + 1'b1;
  wire [COUNT_W-1:0] count_now = count_reg + {{(COUNT_W - 1) {1'b0}}, push_reg};

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  assign s_ready = (count_now != FULL);
  assign m_valid = (count_now != {COUNT_W{1'b0}});
  assign m_data  = storage[read_ptr_reg];
  assign count   = count_now;

  always @(*) begin
    read_ptr_next = read_ptr_reg;
    if (pop) begin
      read_ptr_next = (read_ptr_reg == LAST) ? {PTR_W{1'b0}} : read_ptr_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg <= {PTR_W{1'b0}};
      read_ptr_reg <= {PTR_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
      push_reg <= 1'b0;
    end else begin
      write_ptr_reg <= tail;
      read_ptr_reg <= read_ptr_next;
      count_reg <= count_now - {{(COUNT_W - 1) {1'b0}}, pop};
      push_reg <= push;
    end
  end

  // Storage, the free entry at the tail only
  always @(posedge clk) begin
    if (s_load && s_ready) begin
      storage[tail] <= s_data;
    end
  end

endmodule
