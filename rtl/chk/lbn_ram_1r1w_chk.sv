module lbn_ram_1r1w_chk #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned ADDRESS_WIDTH = 6
) (
    input logic                     clk,
    input logic                     write_enable,
    input logic [ADDRESS_WIDTH-1:0] write_address,
    input logic                     read_enable,
    input logic [ADDRESS_WIDTH-1:0] read_address
);

  default clocking @(posedge clk);
  endclocking

  // address range
  write_address_range_a :
  assert property (write_enable |-> 32'(write_address) < DEPTH);

  read_address_range_a :
  assert property (read_enable |-> 32'(read_address) < DEPTH);

endmodule

bind lbn_ram_1r1w lbn_ram_1r1w_chk #(
    .DEPTH        (DEPTH),
    .ADDRESS_WIDTH(AddressWidth)
) ram_chk (
    .clk          (clk),
    .write_enable (write_enable),
    .write_address(write_address),
    .read_enable  (read_enable),
    .read_address (read_address)
);
