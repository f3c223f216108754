module lbn_clock_gate (
    input  logic clk,
    input  logic enable,
    output logic gated_clk
);

  // the cell is used in synthesis, the latch model in simulation and formal proofs
`ifndef FORMAL
`ifdef SYNTHESIS
  `define LBN_CLOCK_GATE_CELL
`endif
`endif

`ifdef LBN_CLOCK_GATE_CELL
  ICGx1_ASAP7_75t_R gate (
      .CLK (clk),
      .ENA (enable),
      .SE  (1'b0),
      .GCLK(gated_clk)
  );
  `undef LBN_CLOCK_GATE_CELL
`else
  logic enable_latched;

  always_latch begin
    if (!clk) enable_latched = enable;
  end

  assign gated_clk = clk & enable_latched;
`endif

endmodule
