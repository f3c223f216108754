module lbn_slot_timer #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             load,
    input  logic [WIDTH-1:0] load_value,
    input  logic [      1:0] load_ready,
    output logic [      1:0] ready
);

  // slots left from p0 of this cycle, and ready flags per slot
  logic [WIDTH-1:0] remaining;
  logic [WIDTH-1:0] remaining_step;

  assign remaining_step = (remaining[WIDTH-1:1] == '0) ? '0
      : {remaining[WIDTH-1:1] - 1'b1, remaining[0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remaining <= '0;
      ready <= 2'b11;
    end else if (load) begin
      remaining <= load_value;
      ready <= load_ready;
    end else begin
      remaining <= remaining_step;
      ready <= {remaining <= WIDTH'(3), remaining <= WIDTH'(2)};
    end
  end

endmodule
