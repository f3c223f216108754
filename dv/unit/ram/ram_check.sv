module ram_check #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    parameter bit USE_MACRO = 1'b0,
    parameter int unsigned RANDOM_CYCLES = 4000
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   checks,
    output int   errors
);

  localparam int unsigned AddressWidth = DEPTH > 1 ? unsigned'($clog2(DEPTH)) : 1;

  logic                    write_enable;
  logic [AddressWidth-1:0] write_address;
  logic [       WIDTH-1:0] write_data;
  logic [       WIDTH-1:0] write_mask;
  logic                    read_enable;
  logic [AddressWidth-1:0] read_address;
  logic [       WIDTH-1:0] read_data;

  lbn_ram_1r1w #(
      .DEPTH    (DEPTH),
      .WIDTH    (WIDTH),
      .USE_MACRO(USE_MACRO)
  ) dut (
      .clk          (clk),
      .write_enable (write_enable),
      .write_address(write_address),
      .write_data   (write_data),
      .write_mask   (write_mask),
      .read_enable  (read_enable),
      .read_address (read_address),
      .read_data    (read_data)
  );

  // reference model
  logic [WIDTH-1:0] model[DEPTH];
  logic [WIDTH-1:0] expected_read_data;
  bit expected_valid = 1'b0;
  bit same_address_seen = 1'b0;
  int read_checks = 0;
  int read_errors = 0;
  int sequence_errors = 0;

  assign checks = read_checks;
  assign errors = read_errors + sequence_errors;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int unsigned chunk = 0; chunk < WIDTH; chunk += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  function automatic logic [AddressWidth-1:0] random_address();
    return AddressWidth'($urandom_range(DEPTH - 1));
  endfunction

  // The model reads before it writes, so a read and a write of one address
  // in the same cycle expect the old word.
  always @(posedge clk) begin
    if (read_enable) begin
      expected_read_data <= model[read_address];
      expected_valid <= 1'b1;
      if (write_enable && write_address == read_address) same_address_seen <= 1'b1;
    end
    if (write_enable) begin
      for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
        if (write_mask[bit_index]) model[write_address][bit_index] <= write_data[bit_index];
      end
    end
  end

  // compare every cycle, so a value that is not held is caught
  always @(posedge clk) begin
    if (expected_valid) begin
      read_checks <= read_checks + 1;
      if (read_data !== expected_read_data) begin
        read_errors <= read_errors + 1;
        $error("ram %0dx%0d: read_data %h, expected %h", DEPTH, WIDTH, read_data,
               expected_read_data);
      end
    end
  end

  task automatic idle();
    write_enable <= 1'b0;
    read_enable  <= 1'b0;
    @(posedge clk);
  endtask

  task automatic write(input logic [AddressWidth-1:0] address, input logic [WIDTH-1:0] data,
                       input logic [WIDTH-1:0] mask);
    write_enable  <= 1'b1;
    write_address <= address;
    write_data    <= data;
    write_mask    <= mask;
    read_enable   <= 1'b0;
    @(posedge clk);
  endtask

  task automatic read(input logic [AddressWidth-1:0] address);
    write_enable <= 1'b0;
    read_enable  <= 1'b1;
    read_address <= address;
    @(posedge clk);
  endtask

  initial begin
    done = 1'b0;
    write_enable = 1'b0;
    read_enable = 1'b0;
    write_address = '0;
    read_address = '0;
    write_data = '0;
    write_mask = '0;
    wait (start);
    @(posedge clk);

    // fill with full masks
    for (int unsigned address = 0; address < DEPTH; address++) begin
      write(AddressWidth'(address), random_word(), '1);
    end

    // masked writes, then read back
    for (int unsigned address = 0; address < DEPTH; address++) begin
      write(AddressWidth'(address), random_word(), random_word());
    end
    for (int unsigned address = 0; address < DEPTH; address++) begin
      read(AddressWidth'(address));
    end

    // read hold under writes to the same word
    for (int unsigned round = 0; round < 8; round++) begin
      logic [AddressWidth-1:0] address;
      address = random_address();
      read(address);
      for (int unsigned cycle = 0; cycle < 6; cycle++) begin
        if (cycle % 2 == 0) write(address, random_word(), random_word());
        else idle();
      end
      read(address);
      idle();
    end

    // read and write of one address in one cycle
    for (int unsigned round = 0; round < 16; round++) begin
      logic [AddressWidth-1:0] address;
      address = random_address();
      write_enable  <= 1'b1;
      write_address <= address;
      write_data    <= random_word();
      write_mask    <= random_word();
      read_enable   <= 1'b1;
      read_address  <= address;
      @(posedge clk);
      read(address);
    end

    // random traffic
    for (int unsigned cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
      write_enable  <= 1'($urandom_range(1));
      write_address <= random_address();
      write_data    <= random_word();
      write_mask    <= ($urandom_range(3) == 0) ? '1 : random_word();
      read_enable   <= ($urandom_range(2) == 0);
      read_address  <= random_address();
      @(posedge clk);
    end

    idle();
    idle();
    if (!same_address_seen) begin
      sequence_errors++;
      $error("ram %0dx%0d: no same-address read and write was driven", DEPTH, WIDTH);
    end
    done = 1'b1;
  end

endmodule
