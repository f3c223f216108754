module lbn_txq_scan #(
    parameter int unsigned DEPTH = 32,
    localparam int unsigned IndexWidth = DEPTH > 1 ? unsigned'($clog2(DEPTH)) : 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [     DEPTH-1:0] eligible,
    input  logic                  advance,
    output logic                  found,
    output logic [     DEPTH-1:0] pick_onehot,
    output logic [IndexWidth-1:0] pick_index
);

  localparam logic [IndexWidth-1:0] LastIndex = IndexWidth'(DEPTH - 1);

  // A parallel prefix OR finds the lowest set bit in log2(DEPTH) levels,
  // where a subtract would be mapped as a ripple chain.
  function automatic logic [DEPTH-1:0] lowest_set(logic [DEPTH-1:0] bits);
    logic [DEPTH-1:0] below;
    below = bits << 1;
    for (int unsigned span = 1; span < DEPTH; span = span * 2) begin
      below = below | (below << span);
    end
    return bits & ~below;
  endfunction

  logic [IndexWidth-1:0] pointer_q;
  logic [     DEPTH-1:0] from_pointer;
  logic [     DEPTH-1:0] upper_eligible;
  logic [     DEPTH-1:0] upper_pick;
  logic [     DEPTH-1:0] wrap_pick;

  // The pointer holds the last granted entry and the scan starts above it,
  // which keeps an increment off the scan path. Reset to the last entry
  // starts the first scan at entry 0.
  always_comb begin
    for (int unsigned index = 0; index < DEPTH; index++) begin
      from_pointer[index] = IndexWidth'(index) > pointer_q;
    end
  end

  assign upper_eligible = eligible & from_pointer;
  assign upper_pick = lowest_set(upper_eligible);
  assign wrap_pick = lowest_set(eligible);
  assign pick_onehot = |upper_eligible ? upper_pick : wrap_pick;
  assign found = |eligible;

  always_comb begin
    pick_index = '0;
    for (int unsigned index = 0; index < DEPTH; index++) begin
      if (pick_onehot[index]) pick_index = pick_index | IndexWidth'(index);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q <= LastIndex;
    end else if (advance) begin
      pointer_q <= pick_index;
    end
  end

endmodule
