// Encoder and decoder back to back with a flip mask on the codeword
module tb_secded #(
    parameter DATA_W  = 64,
    parameter CHECK_W = (DATA_W > 57) ? 8 : 7
) (
    input [DATA_W-1:0] data,
    input [DATA_W+CHECK_W-1:0] flip,
    output [CHECK_W-1:0] check,
    output [DATA_W-1:0] corrected_data,
    output [CHECK_W-1:0] syndrome,
    output single_error,
    output double_error
);

  wire [DATA_W+CHECK_W-1:0] codeword = {check, data} ^ flip;

  bll_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data (data),
      .check(check)
  );

  bll_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .data          (codeword[DATA_W-1:0]),
      .check         (codeword[DATA_W+:CHECK_W]),
      .corrected_data(corrected_data),
      .syndrome      (syndrome),
      .single_error  (single_error),
      .double_error  (double_error)
  );

endmodule
