// Extended Hamming SECDED decoder for the bll_secded_enc codeword layout.
// The low syndrome bits give the Hamming position of a single flipped bit
// and the top bit is the overall parity. Odd parity with a position inside
// the codeword is corrected, and anything else that is nonzero is flagged as
// a double error.
module bll_secded_dec (
    data,
    check,
    corrected_data,
    syndrome,
    single_error,
    double_error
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
  localparam integer LAST_POSITION_VALUE = DATA_W + HAM_W;
  localparam [HAM_W-1:0] LAST_POSITION = LAST_POSITION_VALUE[HAM_W-1:0];

  input [DATA_W-1:0] data;
  input [CHECK_W-1:0] check;
  output [DATA_W-1:0] corrected_data;
  output [CHECK_W-1:0] syndrome;
  output single_error;
  output double_error;

  // Hamming position of each data bit
  function integer data_position;
    input integer data_index;
    integer position;
    integer index;
    begin
      position = 3;
      for (index = 0; index <= data_index; index = index + 1) begin
        while ((position & (position - 1)) == 0) begin
          position = position + 1;
        end
        data_position = position;
        position = position + 1;
      end
    end
  endfunction

  // Data bits covered by each parity bit
  function [DATA_W-1:0] parity_mask;
    input integer parity_index;
    integer data_index;
    integer position;
    begin
      for (data_index = 0; data_index < DATA_W; data_index = data_index + 1) begin
        position = data_position(data_index);
        parity_mask[data_index] = ((position >> parity_index) & 1) != 0;
      end
    end
  endfunction

  wire [HAM_W-1:0] hamming_syndrome;
  wire overall_parity = ^{data, check};
  wire position_valid = (hamming_syndrome <= LAST_POSITION);
  wire syndrome_zero = (hamming_syndrome == {HAM_W{1'b0}});

  genvar parity_index;
  genvar data_index;
  generate
    for (parity_index = 0; parity_index < HAM_W; parity_index = parity_index + 1) begin : g_syndrome
      localparam [DATA_W-1:0] MASK = parity_mask(parity_index);
      assign hamming_syndrome[parity_index] = ^(data & MASK) ^ check[parity_index];
    end

    for (data_index = 0; data_index < DATA_W; data_index = data_index + 1) begin : g_correct
      localparam integer POSITION_VALUE = data_position(data_index);
      localparam [HAM_W-1:0] POSITION = POSITION_VALUE[HAM_W-1:0];
      assign corrected_data[data_index] = data[data_index] ^ (overall_parity && (hamming_syndrome == POSITION));
    end
  endgenerate

  assign syndrome = {overall_parity, hamming_syndrome};
  assign single_error = overall_parity && position_valid;
  assign double_error = overall_parity ? !position_valid : !syndrome_zero;

endmodule
