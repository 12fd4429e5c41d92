`include "bll_defs.vh"

// SECDED for one data row: the codewords of a row write and the check of a
// row read, with the verdict over the words that the operation checks.
module bll_data_codec #(
    parameter integer WORDS_BEAT = 4,
    parameter integer DATA_W     = WORDS_BEAT * 64,
    parameter integer CHECK_W    = `BLL_WORD_ECC_W,
    parameter integer CODE_W     = WORDS_BEAT * `BLL_WORD_CODE_W
) (
    // row write, kept words take their stored check bits
    input  wire [            DATA_W-1:0] write_plain,
    input  wire [WORDS_BEAT*CHECK_W-1:0] write_check,
    input  wire [        WORDS_BEAT-1:0] write_keep,
    output wire [            CODE_W-1:0] write_code,

    // row read
    input  wire [            CODE_W-1:0] read_code,
    input  wire [        WORDS_BEAT-1:0] read_checked,
    output wire [            DATA_W-1:0] read_data,
    output wire [WORDS_BEAT*CHECK_W-1:0] read_stored_check,
    output wire [        WORDS_BEAT-1:0] read_single,
    output wire [        WORDS_BEAT-1:0] read_double,
    output reg                           read_found,
    output reg  [           CHECK_W-1:0] read_syndrome
);

  localparam integer WORD_W = 64;
  localparam integer CODEWORD_W = `BLL_WORD_CODE_W;

  wire [WORDS_BEAT*CHECK_W-1:0] syndrome;

  genvar lane;
  generate
    for (lane = 0; lane < WORDS_BEAT; lane = lane + 1) begin : g_lane
      wire [CHECK_W-1:0] check;

      bll_secded_enc #(
          .DATA_W(WORD_W)
      ) u_enc (
          .data (write_plain[lane*WORD_W+:WORD_W]),
          .check(check)
      );

      assign write_code[lane*CODEWORD_W+:CODEWORD_W] = {
        write_keep[lane] ? write_check[lane*CHECK_W+:CHECK_W] : check,
        write_plain[lane*WORD_W+:WORD_W]
      };

      assign read_stored_check[lane*CHECK_W+:CHECK_W] = read_code[lane*CODEWORD_W+WORD_W+:CHECK_W];

      bll_secded_dec #(
          .DATA_W(WORD_W)
      ) u_dec (
          .data(read_code[lane*CODEWORD_W+:WORD_W]),
          .check(read_code[lane*CODEWORD_W+WORD_W+:CHECK_W]),
          .corrected_data(read_data[lane*WORD_W+:WORD_W]),
          .syndrome(syndrome[lane*CHECK_W+:CHECK_W]),
          .single_error(read_single[lane]),
          .double_error(read_double[lane])
      );
    end
  endgenerate

  // Syndrome of the lowest failing checked word
  integer index;

  always @(*) begin
    read_found = 1'b0;
    read_syndrome = {CHECK_W{1'b0}};
    for (index = WORDS_BEAT - 1; index >= 0; index = index - 1) begin
      if (read_checked[index] && (read_single[index] || read_double[index])) begin
        read_found = 1'b1;
        read_syndrome = syndrome[index*CHECK_W+:CHECK_W];
      end
    end
  end

endmodule
