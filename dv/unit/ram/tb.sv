module tb;

  localparam int Configs = 6;

  logic clk;
  logic start;
  logic [Configs-1:0] done;
  int checks[Configs];
  int errors[Configs];
  int unsigned seed;

  initial clk = 1'b0;
  always #1ns clk = ~clk;

  // write data, write mask and read buffer shapes, then flop and multi-row arrays
  ram_check #(
      .DEPTH(64),
      .WIDTH(520)
  ) write_data_ram (
      .clk   (clk),
      .start (start),
      .done  (done[0]),
      .checks(checks[0]),
      .errors(errors[0])
  );

  ram_check #(
      .DEPTH    (64),
      .WIDTH    (64),
      .USE_MACRO(1'b1)
  ) write_mask_ram (
      .clk   (clk),
      .start (start),
      .done  (done[1]),
      .checks(checks[1]),
      .errors(errors[1])
  );

  ram_check #(
      .DEPTH(128),
      .WIDTH(512)
  ) read_buffer_ram (
      .clk   (clk),
      .start (start),
      .done  (done[2]),
      .checks(checks[2]),
      .errors(errors[2])
  );

  ram_check #(
      .DEPTH(12),
      .WIDTH(10)
  ) small_ram (
      .clk   (clk),
      .start (start),
      .done  (done[3]),
      .checks(checks[3]),
      .errors(errors[3])
  );

  ram_check #(
      .DEPTH(200),
      .WIDTH(40)
  ) two_row_ram (
      .clk   (clk),
      .start (start),
      .done  (done[4]),
      .checks(checks[4]),
      .errors(errors[4])
  );

  ram_check #(
      .DEPTH    (32),
      .WIDTH    (46),
      .USE_MACRO(1'b1)
  ) short_macro_ram (
      .clk   (clk),
      .start (start),
      .done  (done[5]),
      .checks(checks[5]),
      .errors(errors[5])
  );

  initial begin
    int total_checks;
    int total_errors;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    start = 1'b0;
    repeat (4) @(posedge clk);
    start = 1'b1;
    wait (&done);
    total_checks = 0;
    total_errors = 0;
    for (int index = 0; index < Configs; index++) begin
      total_checks += checks[index];
      total_errors += errors[index];
    end
    if (total_errors == 0 && total_checks > 0) begin
      $display("PASS: %0d read checks", total_checks);
    end else begin
      $fatal(1, "FAIL: %0d errors in %0d read checks", total_errors, total_checks);
    end
    $finish;
  end

endmodule
