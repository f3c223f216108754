module lbn_ecc_enc
  import lbn_pkg::*;
  import lbn_ecc_pkg::*;
(
    input  ecc_word_t  data,
    input  logic       poison,
    output ecc_check_t check
);

  assign check = ecc_check_bits(data) ^ (poison ? ECC_POISON_MASK : '0);

endmodule
