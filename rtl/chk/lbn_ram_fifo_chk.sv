module lbn_ram_fifo_chk #(
    parameter int unsigned WIDTH = 16,
    parameter int unsigned DEPTH = 64,
    parameter int unsigned COUNT_WIDTH = 7
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   in_valid,
    input logic                   in_ready,
    input logic [      WIDTH-1:0] in_data,
    input logic                   out_valid,
    input logic                   out_ready,
    input logic [      WIDTH-1:0] out_data,
    input logic                   next_valid,
    input logic [      WIDTH-1:0] next_data,
    input logic                   empty,
    input logic [COUNT_WIDTH-1:0] count
);

  localparam int unsigned Capacity = DEPTH + 2;

  logic push;
  logic pop;
  logic [WIDTH-1:0] expected_data[Capacity];
  int unsigned expected_head;
  int unsigned expected_tail;
  int unsigned expected_count;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // reference queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_head  <= 0;
      expected_tail  <= 0;
      expected_count <= 0;
    end else begin
      if (push) begin
        expected_data[expected_tail] <= in_data;
        expected_tail <= (expected_tail + 1 == Capacity) ? 0 : expected_tail + 1;
      end
      if (pop) expected_head <= (expected_head + 1 == Capacity) ? 0 : expected_head + 1;
      expected_count <= expected_count + 32'(push) - 32'(pop);
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // reset
  in_reset_idle_a :
  assert property (disable iff (1'b0) !rst_n ##1 !rst_n |-> !in_ready && !out_valid);

  // known values
  control_known_a :
  assert property (!$isunknown({in_valid, in_ready, out_valid, out_ready, empty, count}));

  out_data_known_a :
  assert property (out_valid |-> !$isunknown(out_data));

  // occupancy
  count_a :
  assert property (32'(count) == expected_count);

  empty_a :
  assert property (empty == (expected_count == 0));

  no_overflow_a :
  assert property (in_ready |-> expected_count < Capacity);

  // An entry reaches the output at most two cycles after the output was last free.
  output_refill_a :
  assert property (expected_count > 0 && !out_valid |=> ##[0:1] out_valid);

  // data order
  data_order_a :
  assert property (out_valid |-> out_data == expected_data[expected_head]);

  // the entry behind the head, once it has left the ram body
  next_order_a :
  assert property (next_valid |-> out_valid && expected_count > 1
      && next_data == expected_data[(expected_head + 1) % Capacity]);

  out_stable_a :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data));

endmodule

bind lbn_ram_fifo lbn_ram_fifo_chk #(
    .WIDTH      (WIDTH),
    .DEPTH      (DEPTH),
    .COUNT_WIDTH(CountWidth)
) ram_fifo_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_ready  (in_ready),
    .in_data   (in_data),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_data  (out_data),
    .next_valid(next_valid),
    .next_data (next_data),
    .empty     (empty),
    .count     (count)
);
