module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  logic [63:0] memory[64];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      for (int unsigned bit_index = 0; bit_index < 64; bit_index++) begin
        if (wmask_in[bit_index]) memory[waddr_in][bit_index] <= wdata_in[bit_index];
      end
    end
  end

  // The Liberty times rdata_out from every rclk edge and gives no condition on ren_in,
  // so an edge without a read leaves the output unknown.
  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= memory[raddr_in];
    else rdata_out <= 'x;
  end

endmodule
