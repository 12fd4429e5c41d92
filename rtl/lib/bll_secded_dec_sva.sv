// Flag consistency checks for bll_secded_dec
module bll_secded_dec_sva #(
    parameter DATA_W  = 64,
    parameter CHECK_W = 8
) (
    input [DATA_W-1:0] data,
    input [DATA_W-1:0] corrected_data,
    input [CHECK_W-1:0] syndrome,
    input single_error,
    input double_error
);

  // The decoder has no clock, so these are immediate checks on settled values
  always_comb begin
    a_flags_exclusive : assert (!(single_error && double_error));
    a_clean_when_zero : assert ((syndrome == '0) == !(single_error || double_error));
    a_at_most_one_fix : assert ($countones(data ^ corrected_data) <= 1);
    a_fix_only_on_single : assert (single_error || (data == corrected_data));
  end

endmodule

bind bll_secded_dec bll_secded_dec_sva #(
    .DATA_W (DATA_W),
    .CHECK_W(CHECK_W)
) u_bll_secded_dec_sva (
    .data          (data),
    .corrected_data(corrected_data),
    .syndrome      (syndrome),
    .single_error  (single_error),
    .double_error  (double_error)
);
