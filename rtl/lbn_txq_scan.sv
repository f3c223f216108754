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

  logic [IndexWidth-1:0] pointer_q;
  logic [     DEPTH-1:0] from_pointer;
  logic [     DEPTH-1:0] upper_eligible;
  logic [     DEPTH-1:0] candidates;

  // entries at or above the pointer first, then wrap
  always_comb begin
    for (int unsigned index = 0; index < DEPTH; index++) begin
      from_pointer[index] = IndexWidth'(index) >= pointer_q;
    end
  end

  assign upper_eligible = eligible & from_pointer;
  assign candidates = |upper_eligible ? upper_eligible : eligible;
  assign pick_onehot = candidates & (~candidates + {{(DEPTH - 1) {1'b0}}, 1'b1});
  assign found = |eligible;

  always_comb begin
    pick_index = '0;
    for (int unsigned index = 0; index < DEPTH; index++) begin
      if (pick_onehot[index]) pick_index = pick_index | IndexWidth'(index);
    end
  end

  // pointer moves past the granted entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q <= '0;
    end else if (advance) begin
      pointer_q <= pick_index == LastIndex ? '0 : pick_index + IndexWidth'(1);
    end
  end

endmodule
