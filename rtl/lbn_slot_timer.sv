module lbn_slot_timer #(
    parameter int unsigned WIDTH = 8,
    parameter bit LOAD_LONGER = 1'b0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             load,
    input  logic [WIDTH-1:0] load_count,
    input  logic             load_slot,
    output logic [      1:0] ready
);

  // The command may go once count + slot - 2 slots have passed from p0 of
  // the cycle that carries this cycle's decisions. The start slot is kept
  // apart from the count, so a load needs no adder.
  function automatic logic fits(input logic [WIDTH-1:0] value, input logic odd,
                                input int unsigned limit);
    return odd ? value <= WIDTH'(limit - 1) : value <= WIDTH'(limit);
  endfunction

  logic [WIDTH-1:0] count;
  logic slot;
  logic [WIDTH-1:0] count_step;

  assign count_step = (count[WIDTH-1:1] == '0) ? count : {count[WIDTH-1:1] - 1'b1, count[0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
      slot  <= 1'b0;
    end else if (load && !(LOAD_LONGER && !load_slot && count_step >= load_count)) begin
      count <= load_count;
      slot  <= load_slot;
    end else begin
      count <= count_step;
    end
  end

  // With LOAD_LONGER a load that starts in p0 keeps a running count that is
  // at least as long, so a running interval is never cut short by a load.
  assign ready = {fits(count, slot, 3), fits(count, slot, 2)};

endmodule
