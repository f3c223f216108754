module fifo_check #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned RANDOM_CYCLES = 6000
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   checks,
    output int   errors
);

  localparam int unsigned CountWidth = unsigned'($clog2(DEPTH + 1));

  logic                  rst_n;
  logic                  in_valid;
  logic                  in_ready;
  logic [     WIDTH-1:0] in_data;
  logic                  out_valid;
  logic                  out_ready;
  logic [     WIDTH-1:0] out_data;
  logic                  full;
  logic                  empty;
  logic [CountWidth-1:0] count;

  lbn_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .full     (full),
      .empty    (empty),
      .count    (count)
  );

  // reference queue
  logic [WIDTH-1:0] queue[$];
  bit ready_expected;
  int unsigned in_percent;
  int unsigned out_percent;
  int unsigned full_cycles = 0;
  int unsigned empty_cycles = 0;
  int unsigned pushes = 0;
  int cycle_checks = 0;
  int cycle_errors = 0;
  int sequence_errors = 0;

  assign checks = cycle_checks;
  assign errors = cycle_errors + sequence_errors;

  function automatic void report(input string message);
    $error("fifo %0dx%0d: %s", DEPTH, WIDTH, message);
  endfunction

  task automatic fail(input string message);
    cycle_errors <= cycle_errors + 1;
    report(message);
  endtask

  task automatic sequence_fail(input string message);
    sequence_errors++;
    report(message);
  endtask

  // check the outputs against the queue, then apply this cycle's transfers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue.delete();
      ready_expected <= 1'b0;
    end else begin
      cycle_checks <= cycle_checks + 1;
      if (in_ready !== ready_expected) fail($sformatf("in_ready %b", in_ready));
      if (out_valid !== (queue.size() > 0)) fail($sformatf("out_valid %b", out_valid));
      if (full !== (queue.size() == DEPTH)) fail($sformatf("full %b", full));
      if (empty !== (queue.size() == 0)) fail($sformatf("empty %b", empty));
      if (int'(count) != queue.size()) fail($sformatf("count %0d", count));
      if (queue.size() > 0 && out_data !== queue[0]) begin
        fail($sformatf("out_data %h, expected %h", out_data, queue[0]));
      end
      if (queue.size() == DEPTH) full_cycles <= full_cycles + 1;
      if (queue.size() == 0) empty_cycles <= empty_cycles + 1;

      if (out_valid && out_ready && queue.size() > 0) void'(queue.pop_front());
      if (in_valid && in_ready) begin
        queue.push_back(in_data);
        pushes <= pushes + 1;
      end
      ready_expected <= queue.size() < DEPTH;
    end
  end

  // Valid and data are held until accepted, as the handshake requires.
  always @(posedge clk) begin
    if (!in_valid || in_ready) begin
      in_valid <= $urandom_range(99) < in_percent;
      in_data  <= WIDTH'($urandom());
    end
    out_ready <= $urandom_range(99) < out_percent;
  end

  task automatic run(input int unsigned cycles, input int unsigned in_chance,
                     input int unsigned out_chance);
    in_percent  = in_chance;
    out_percent = out_chance;
    repeat (cycles) @(posedge clk);
  endtask

  initial begin
    done = 1'b0;
    in_percent = 0;
    out_percent = 0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    rst_n = 1'b0;
    wait (start);
    repeat (3) @(posedge clk);

    // reset, with a transfer offered in the first cycle after it
    @(negedge clk);
    if (in_ready !== 1'b0 || out_valid !== 1'b0) sequence_fail("transfer possible in reset");
    in_percent = 100;
    rst_n = 1'b1;

    // fill to full, drain to empty
    run(DEPTH + 4, 100, 0);
    run(DEPTH + 4, 0, 100);

    // random valid and ready
    run(RANDOM_CYCLES / 3, 50, 50);
    run(RANDOM_CYCLES / 3, 90, 30);
    run(RANDOM_CYCLES / 3, 30, 90);
    run(200, 100, 100);

    // reset in mid-traffic
    run(DEPTH + 2, 100, 20);
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    if (in_ready !== 1'b0 || out_valid !== 1'b0) sequence_fail("transfer possible in reset");
    @(negedge clk);
    rst_n = 1'b1;
    run(400, 60, 60);

    // drain
    run(DEPTH + 4, 0, 100);
    if (full_cycles == 0) sequence_fail("never full");
    if (empty_cycles == 0) sequence_fail("never empty");
    if (pushes < RANDOM_CYCLES / 4) sequence_fail($sformatf("only %0d pushes", pushes));
    done = 1'b1;
  end

endmodule
