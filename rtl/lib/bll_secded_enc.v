// Extended Hamming SECDED encoder.
// The codeword is {check, data}. Data bit i takes the i-th Hamming position
// (counting from 1) that is not a power of two, check[j] for j < CHECK_W-1
// is the parity bit at position 2**j, and check[CHECK_W-1] makes the parity
// of the whole codeword even. bll_secded_dec uses the same layout.
module bll_secded_enc (
    data,
    check
);

  parameter DATA_W = 64;

  // Smallest r with 2**r >= DATA_W + r + 1
  function integer hamming_width;
    input integer data_width;
    integer width;
    begin
      width = 1;
      while ((1 << width) < data_width + width + 1) begin
        width = width + 1;
      end
      hamming_width = width;
    end
  endfunction

  localparam HAM_W = hamming_width(DATA_W);
  localparam CHECK_W = HAM_W + 1;

  input [DATA_W-1:0] data;
  output [CHECK_W-1:0] check;

  // Data bits covered by each parity bit
  function [DATA_W-1:0] parity_mask;
    input integer parity_index;
    integer position;
    integer data_index;
    begin
      parity_mask = {DATA_W{1'b0}};
      position = 3;
      for (data_index = 0; data_index < DATA_W; data_index = data_index + 1) begin
        while ((position & (position - 1)) == 0) begin
          position = position + 1;
        end
        parity_mask[data_index] = ((position >> parity_index) & 1) != 0;
        position = position + 1;
      end
    end
  endfunction

  wire [HAM_W-1:0] hamming;

  genvar parity_index;
  generate
    for (parity_index = 0; parity_index < HAM_W; parity_index = parity_index + 1) begin : g_parity
      localparam [DATA_W-1:0] MASK = parity_mask(parity_index);
      assign hamming[parity_index] = ^(data & MASK);
    end
  endgenerate

  assign check = {^{data, hamming}, hamming};

endmodule
