module tb;

  localparam int DoubleWords = 40;
  localparam int RandomWords = 2000;

  import ecc_model_pkg::*;

  logic [7:0] matrix_columns[72];

  function automatic void build_columns();
    for (int bit_index = 0; bit_index < 72; bit_index++)
    matrix_columns[bit_index] = EccModel::column(bit_index);
  endfunction

  // designs under test
  logic [63:0] enc_data;
  logic        enc_poison;
  logic [ 7:0] enc_check;
  logic [63:0] dec_data;
  logic [ 7:0] dec_check;
  logic [63:0] dec_corrected;
  logic        dec_single;
  logic        dec_double;

  lbn_ecc_enc u_enc (
      .data  (enc_data),
      .poison(enc_poison),
      .check (enc_check)
  );

  lbn_ecc_dec u_dec (
      .data          (dec_data),
      .check         (dec_check),
      .corrected_data(dec_corrected),
      .single_error  (dec_single),
      .double_error  (dec_double)
  );

  int checks;
  int errors;

  function automatic logic [63:0] random_word();
    return {$urandom(), $urandom()};
  endfunction

  task automatic encode(input logic [63:0] data, input logic poison, output logic [7:0] check);
    enc_data   = data;
    enc_poison = poison;
    #1;
    check = enc_check;
  endtask

  task automatic decode_compare(input logic [71:0] codeword, input logic [63:0] expected_data,
                                input logic expected_single, input logic expected_double,
                                input string what);
    logic [63:0] model_data;
    logic model_single;
    logic model_double;
    EccModel::decode(codeword, model_data, model_single, model_double);
    dec_data  = codeword[63:0];
    dec_check = codeword[71:64];
    #1;
    checks++;
    if (model_single != expected_single || model_double != expected_double
        || (!model_double && model_data != expected_data)) begin
      errors++;
      $error("model disagrees with the code (%s): %h", what, codeword);
    end
    if (dec_single != model_single || dec_double != model_double
        || (!model_double && dec_corrected != model_data)) begin
      errors++;
      $error("%s: codeword %h single %b double %b data %h, expected %b %b %h", what, codeword,
             dec_single, dec_double, dec_corrected, model_single, model_double, model_data);
    end
  endtask

  initial begin
    int unsigned seed;
    logic [7:0] check;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    build_columns();
    checks = 0;
    errors = 0;

    // matrix shape: distinct odd-weight columns, every row of weight 26 over the data
    for (int first = 0; first < 72; first++) begin
      checks++;
      if ($countones(matrix_columns[first]) % 2 == 0) begin
        errors++;
        $error("column %0d has even weight", first);
      end
      for (int second = first + 1; second < 72; second++) begin
        if (matrix_columns[first] == matrix_columns[second]) begin
          errors++;
          $error("columns %0d and %0d are equal", first, second);
        end
      end
    end
    for (int row = 0; row < 8; row++) begin
      int weight;
      weight = 0;
      for (int bit_index = 0; bit_index < 64; bit_index++)
      weight += int'(matrix_columns[bit_index][row]);
      checks++;
      if (weight != 26) begin
        errors++;
        $error("row %0d weight %0d", row, weight);
      end
    end

    // encoder against the model
    for (int word = 0; word < RandomWords; word++) begin
      logic [63:0] data;
      data = word < 64 ? 64'd1 << word : random_word();
      encode(data, 1'b0, check);
      checks++;
      if (check != EccModel::check(data)) begin
        errors++;
        $error("encode %h: %h, expected %h", data, check, EccModel::check(data));
      end
      decode_compare({check, data}, data, 1'b0, 1'b0, "clean");
    end

    // every single-bit error, data and check bits
    for (int word = 0; word < 64; word++) begin
      logic [63:0] data;
      data = word == 0 ? '0 : (word == 1 ? '1 : random_word());
      encode(data, 1'b0, check);
      for (int bit_index = 0; bit_index < 72; bit_index++) begin
        decode_compare({check, data} ^ (72'd1 << bit_index), data, 1'b1, 1'b0, "single");
      end
    end

    // every double-bit error on a sample of words
    for (int word = 0; word < DoubleWords; word++) begin
      logic [63:0] data;
      data = random_word();
      encode(data, 1'b0, check);
      for (int first = 0; first < 72; first++) begin
        for (int second = first + 1; second < 72; second++) begin
          decode_compare({check, data} ^ (72'd1 << first) ^ (72'd1 << second), data, 1'b0, 1'b1,
                         "double");
        end
      end
    end

    // poison
    for (int word = 0; word < RandomWords; word++) begin
      logic [63:0] data;
      data = word == 0 ? '0 : random_word();
      encode(data, 1'b1, check);
      checks++;
      if (check != ~EccModel::check(data)) begin
        errors++;
        $error("poison encode %h: %h", data, check);
      end
      decode_compare({check, data}, data, 1'b0, 1'b1, "poison");
    end

    if (errors == 0 && checks > 0) begin
      $display("PASS: %0d checks", checks);
    end else begin
      $fatal(1, "FAIL: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
