// Codeword parity check for bll_secded_enc
module bll_secded_enc_sva #(
    parameter DATA_W  = 64,
    parameter CHECK_W = 8
) (
    input [ DATA_W-1:0] data,
    input [CHECK_W-1:0] check
);

  // The encoder has no clock, so these are immediate checks on settled values
  always_comb begin
    a_even_codeword : assert (^{data, check} == 1'b0);
  end

endmodule

bind bll_secded_enc bll_secded_enc_sva #(
    .DATA_W (DATA_W),
    .CHECK_W(CHECK_W)
) u_bll_secded_enc_sva (
    .data (data),
    .check(check)
);
