module lbn_ecc_dec
  import lbn_pkg::*;
  import lbn_ecc_pkg::*;
(
    input  ecc_word_t  data,
    input  ecc_check_t check,
    output ecc_word_t  corrected_data,
    output logic       single_error,
    output logic       double_error
);

  ecc_check_t syndrome;
  ecc_word_t  data_flip;
  ecc_check_t check_flip;

  assign syndrome = ecc_check_bits(data) ^ check;

  // single-bit locate
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < WORD_W; bit_index++) begin
      data_flip[bit_index] = syndrome == ECC_DATA_COLUMNS[bit_index];
    end
    for (int unsigned bit_index = 0; bit_index < CHECK_W; bit_index++) begin
      check_flip[bit_index] = syndrome == ecc_check_t'(1 << bit_index);
    end
  end

  assign corrected_data = data ^ data_flip;
  assign single_error   = |{data_flip, check_flip};
  assign double_error   = |syndrome && !single_error;

endmodule
