package lbn_ecc_pkg;

  import lbn_pkg::WORD_W;
  import lbn_pkg::CHECK_W;

  typedef logic [WORD_W-1:0] ecc_word_t;
  typedef logic [CHECK_W-1:0] ecc_check_t;

  // Hsiao (72,64) data columns: the 56 weight-3 bytes in ascending order, then 8'h1f rotated left
  // by 0 to 7, which gives every check row a weight of 26
  // verilog_format: off
  localparam ecc_check_t ECC_DATA_COLUMNS[WORD_W] = '{
      8'h07, 8'h0b, 8'h0d, 8'h0e, 8'h13, 8'h15, 8'h16, 8'h19,
      8'h1a, 8'h1c, 8'h23, 8'h25, 8'h26, 8'h29, 8'h2a, 8'h2c,
      8'h31, 8'h32, 8'h34, 8'h38, 8'h43, 8'h45, 8'h46, 8'h49,
      8'h4a, 8'h4c, 8'h51, 8'h52, 8'h54, 8'h58, 8'h61, 8'h62,
      8'h64, 8'h68, 8'h70, 8'h83, 8'h85, 8'h86, 8'h89, 8'h8a,
      8'h8c, 8'h91, 8'h92, 8'h94, 8'h98, 8'ha1, 8'ha2, 8'ha4,
      8'ha8, 8'hb0, 8'hc1, 8'hc2, 8'hc4, 8'hc8, 8'hd0, 8'he0,
      8'h1f, 8'h3e, 8'h7c, 8'hf8, 8'hf1, 8'he3, 8'hc7, 8'h8f
  };
  // verilog_format: on

  // A poisoned word carries its check byte inverted. The syndrome is then 8'hff, which has even
  // weight and decodes as uncorrectable whatever the data.
  localparam ecc_check_t ECC_POISON_MASK = 8'hff;

  function automatic ecc_check_t ecc_check_bits(ecc_word_t data);
    ecc_check_t check;
    check = '0;
    for (int unsigned bit_index = 0; bit_index < WORD_W; bit_index++) begin
      if (data[bit_index]) check = check ^ ECC_DATA_COLUMNS[bit_index];
    end
    return check;
  endfunction

endpackage
