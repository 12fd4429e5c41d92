// Set and way of every operation in one bank queue, kept beside the queue in
// the same order, so that a new or waiting operation can be matched against
// all of them at once. As in the queue, push only sets push_reg, and the
// entry it names counts as valid from the next cycle on.
module bll_data_keys #(
    parameter integer DEPTH = 8,
    parameter integer KEY_W = 13
) (
    input wire clk,
    input wire rst_n,

    input wire             load,
    input wire             push,
    input wire [KEY_W-1:0] push_key,
    input wire             pop,

    input  wire [KEY_W-1:0] match_key,
    output wire             match
);

  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [PTR_W-1:0] LAST = LAST_INDEX[PTR_W-1:0];

  reg [DEPTH-1:0] valid_reg;
  reg [KEY_W-1:0] key_reg[0:DEPTH-1];
  reg [PTR_W-1:0] write_ptr_reg;
  reg [PTR_W-1:0] read_ptr_reg;
  reg push_reg;
  reg [DEPTH-1:0] valid_now;
  reg [DEPTH-1:0] hit;
  integer entry;

  wire [PTR_W-1:0] tail = !push_reg ? write_ptr_reg :
      (write_ptr_reg == LAST) ? {PTR_W{1'b0}} : write_ptr_reg + 1'b1;

  always @(*) begin
    valid_now = valid_reg;
    valid_now[write_ptr_reg] = valid_reg[write_ptr_reg] || push_reg;
  end

  // The pushed entry is marked before a pop of the same entry clears it
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {DEPTH{1'b0}};
      write_ptr_reg <= {PTR_W{1'b0}};
      read_ptr_reg <= {PTR_W{1'b0}};
      push_reg <= 1'b0;
    end else begin
      if (push_reg) begin
        valid_reg[write_ptr_reg] <= 1'b1;
      end
      write_ptr_reg <= tail;
      push_reg <= push;
      if (pop) begin
        valid_reg[read_ptr_reg] <= 1'b0;
        read_ptr_reg <= (read_ptr_reg == LAST) ? {PTR_W{1'b0}} : read_ptr_reg + 1'b1;
      end
    end
  end

  // A free tail entry takes every arriving key and keeps it once push moves
  // the tail past it
  always @(posedge clk) begin
    if (load && !valid_now[tail]) begin
      key_reg[tail] <= push_key;
    end
  end

  always @(*) begin
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      hit[entry] = valid_now[entry] && (key_reg[entry] == match_key);
    end
  end

  assign match = |hit;

endmodule
