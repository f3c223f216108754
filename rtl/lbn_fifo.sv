module lbn_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned PointerWidth = DEPTH > 1 ? unsigned'($clog2(DEPTH)) : 1,
    localparam int unsigned CountWidth = unsigned'($clog2(DEPTH + 1))
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  in_valid,
    output logic                  in_ready,
    input  logic [     WIDTH-1:0] in_data,
    output logic                  out_valid,
    input  logic                  out_ready,
    output logic [     WIDTH-1:0] out_data,
    output logic                  full,
    output logic                  empty,
    output logic [CountWidth-1:0] count
);

  localparam logic [PointerWidth-1:0] LastPointer = PointerWidth'(DEPTH - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(DEPTH);

  logic [WIDTH-1:0] storage[DEPTH];
  logic [PointerWidth-1:0] write_pointer_q;
  logic [PointerWidth-1:0] read_pointer_q;
  logic [CountWidth-1:0] count_q;
  logic [CountWidth-1:0] count_next;
  logic full_q;
  logic empty_q;
  logic in_ready_q;
  logic push;
  logic pop;

  // handshakes
  assign push = in_valid && in_ready_q;
  assign pop  = out_ready && !empty_q;

  // storage
  always_ff @(posedge clk) begin
    if (push) storage[write_pointer_q] <= in_data;
  end

  // pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
    end else if (push) begin
      write_pointer_q <= (write_pointer_q == LastPointer) ? '0 : write_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pointer_q <= '0;
    end else if (pop) begin
      read_pointer_q <= (read_pointer_q == LastPointer) ? '0 : read_pointer_q + 1'b1;
    end
  end

  // occupancy
  always_comb begin
    count_next = count_q;
    if (push && !pop) count_next = count_q + 1'b1;
    else if (pop && !push) count_next = count_q - 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      full_q  <= 1'b0;
      empty_q <= 1'b1;
    end else if (push != pop) begin
      count_q <= count_next;
      full_q  <= count_next == FullCount;
      empty_q <= count_next == '0;
    end
  end

  // Ready has its own flop, reset low, so nothing is accepted while in reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_ready_q <= 1'b0;
    end else begin
      in_ready_q <= count_next != FullCount;
    end
  end

  // Select by compare so a depth that is no power of two reads no entry past the end.
  always_comb begin
    out_data = '0;
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      if (read_pointer_q == PointerWidth'(entry)) out_data = storage[entry];
    end
  end

  // outputs
  assign in_ready = in_ready_q;
  assign out_valid = !empty_q;
  assign full = full_q;
  assign empty = empty_q;
  assign count = count_q;

endmodule
