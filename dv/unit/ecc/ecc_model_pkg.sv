package ecc_model_pkg;

  class EccModel;

    static logic [7:0] columns[64];
    static bit columns_built = 1'b0;

    // reference Hsiao (72,64) matrix, built from its definition: the weight-3 bytes in ascending
    // order, then 8'h1f rotated left by 0 to 7, then the eight check-bit unit columns
    static function logic [7:0] column(int bit_index);
      int index;
      index = 0;
      if (bit_index >= 64) return 8'(1 << (bit_index - 64));
      for (int value = 0; value < 256; value++) begin
        if ($countones(value[7:0]) == 3) begin
          if (index == bit_index) return value[7:0];
          index++;
        end
      end
      return 8'({8'h1f, 8'h1f} >> (8 - (bit_index - 56)));
    endfunction

    // check bit r is the parity of every data bit whose column has row r set
    static function logic [7:0] check(logic [63:0] data);
      logic [7:0] check_byte;
      if (!columns_built) begin
        for (int bit_index = 0; bit_index < 64; bit_index++) columns[bit_index] = column(bit_index);
        columns_built = 1'b1;
      end
      for (int row = 0; row < 8; row++) begin
        check_byte[row] = 1'b0;
        for (int bit_index = 0; bit_index < 64; bit_index++) begin
          if (columns[bit_index][row]) check_byte[row] ^= data[bit_index];
        end
      end
      return check_byte;
    endfunction

    static function bit valid(logic [71:0] codeword);
      return check(codeword[63:0]) == codeword[71:64];
    endfunction

    // Decoding by search: a word one flip away from a codeword is corrected to it.
    static function void decode(input logic [71:0] codeword, output logic [63:0] data,
                                output logic single, output logic uncorrectable);
      data = codeword[63:0];
      single = 1'b0;
      uncorrectable = 1'b0;
      if (valid(codeword)) return;
      for (int bit_index = 0; bit_index < 72; bit_index++) begin
        logic [71:0] flipped;
        flipped = codeword ^ (72'd1 << bit_index);
        if (valid(flipped)) begin
          data   = flipped[63:0];
          single = 1'b1;
          return;
        end
      end
      uncorrectable = 1'b1;
    endfunction

  endclass

endpackage
