module tb;

  localparam int Configs = 5;

  logic clk;
  logic start;
  logic [Configs-1:0] done;
  int checks[Configs];
  int errors[Configs];
  int unsigned seed;

  initial clk = 1'b0;
  always #1ns clk = ~clk;

  fifo_check #(
      .WIDTH(8),
      .DEPTH(4)
  ) fifo_4 (
      .clk   (clk),
      .start (start),
      .done  (done[0]),
      .checks(checks[0]),
      .errors(errors[0])
  );

  fifo_check #(
      .WIDTH(16),
      .DEPTH(5)
  ) fifo_5 (
      .clk   (clk),
      .start (start),
      .done  (done[1]),
      .checks(checks[1]),
      .errors(errors[1])
  );

  fifo_check #(
      .WIDTH(3),
      .DEPTH(1)
  ) fifo_1 (
      .clk   (clk),
      .start (start),
      .done  (done[2]),
      .checks(checks[2]),
      .errors(errors[2])
  );

  fifo_check #(
      .WIDTH(32),
      .DEPTH(2)
  ) fifo_2 (
      .clk   (clk),
      .start (start),
      .done  (done[3]),
      .checks(checks[3]),
      .errors(errors[3])
  );

  fifo_check #(
      .WIDTH(20),
      .DEPTH(17)
  ) fifo_17 (
      .clk   (clk),
      .start (start),
      .done  (done[4]),
      .checks(checks[4]),
      .errors(errors[4])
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
      $display("PASS: %0d cycle checks", total_checks);
    end else begin
      $fatal(1, "FAIL: %0d errors in %0d cycle checks", total_errors, total_checks);
    end
    $finish;
  end

endmodule
