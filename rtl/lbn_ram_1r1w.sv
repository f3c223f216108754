module lbn_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    parameter bit USE_MACRO = 1'b0,
    localparam int unsigned AddressWidth = DEPTH > 1 ? unsigned'($clog2(DEPTH)) : 1
) (
    input  logic                    clk,
    input  logic                    write_enable,
    input  logic [AddressWidth-1:0] write_address,
    input  logic [       WIDTH-1:0] write_data,
    input  logic [       WIDTH-1:0] write_mask,
    input  logic                    read_enable,
    input  logic [AddressWidth-1:0] read_address,
    output logic [       WIDTH-1:0] read_data
);

  localparam int unsigned FlopBitsMax = 4096;
  localparam bit MapToMacro = USE_MACRO || (DEPTH * WIDTH > FlopBitsMax);

  // simulation uses the flop array unless LBN_RAM_MACROS selects the macro models
`ifdef SYNTHESIS
  localparam bit MacrosBuilt = 1'b1;
`elsif LBN_RAM_MACROS
  localparam bit MacrosBuilt = 1'b1;
`else
  localparam bit MacrosBuilt = 1'b0;
`endif

  if (MapToMacro && MacrosBuilt) begin : g_macro
    // Every tile is a 64x64 macro, deeper RAMs included. The 128x64 abstract puts signal pins
    // on the tracks of its M4 supply rails, where the router cannot reach them cleanly.
    localparam int unsigned TileWidth = 64;
    localparam int unsigned TileDepth = 64;
    localparam int unsigned TileAddressWidth = unsigned'($clog2(TileDepth));
    localparam int unsigned TileColumns = (WIDTH + TileWidth - 1) / TileWidth;
    localparam int unsigned TileRows = (DEPTH + TileDepth - 1) / TileDepth;
    localparam int unsigned RowWidth = TileRows > 1 ? unsigned'($clog2(TileRows)) : 1;
    localparam int unsigned PaddedWidth = TileColumns * TileWidth;

    logic [TileAddressWidth-1:0] tile_write_address;
    logic [TileAddressWidth-1:0] tile_read_address;
    logic [RowWidth-1:0] write_row;
    logic [RowWidth-1:0] read_row;
    logic [PaddedWidth-1:0] padded_write_data;
    logic [PaddedWidth-1:0] padded_write_mask;
    logic [PaddedWidth-1:0] row_read_data[TileRows];

    // address split
    if (TileRows > 1) begin : g_rows
      assign tile_write_address = write_address[TileAddressWidth-1:0];
      assign tile_read_address = read_address[TileAddressWidth-1:0];
      assign write_row = RowWidth'(write_address >> TileAddressWidth);
      assign read_row = RowWidth'(read_address >> TileAddressWidth);
    end else begin : g_one_row
      if (TileAddressWidth > AddressWidth) begin : g_pad_address
        assign tile_write_address = {{(TileAddressWidth - AddressWidth) {1'b0}}, write_address};
        assign tile_read_address  = {{(TileAddressWidth - AddressWidth) {1'b0}}, read_address};
      end else begin : g_same_address
        assign tile_write_address = write_address;
        assign tile_read_address  = read_address;
      end
      assign write_row = '0;
      assign read_row  = '0;
    end

    if (PaddedWidth > WIDTH) begin : g_pad_write
      assign padded_write_data = {{(PaddedWidth - WIDTH) {1'b0}}, write_data};
      assign padded_write_mask = {{(PaddedWidth - WIDTH) {1'b0}}, write_mask};
    end else begin : g_no_pad_write
      assign padded_write_data = write_data;
      assign padded_write_mask = write_mask;
    end

    // The macro's rdata_out is timed from every rclk edge, with or without ren_in,
    // so each row gets its read clock gated by its read enable to hold the data.
    for (genvar row = 0; row < TileRows; row++) begin : g_row
      logic row_write_enable;
      logic row_read_enable;
      logic row_read_clk;

      assign row_write_enable = write_enable && (write_row == RowWidth'(row));
      assign row_read_enable  = read_enable && (read_row == RowWidth'(row));

      lbn_clock_gate read_clock_gate (
          .clk      (clk),
          .enable   (row_read_enable),
          .gated_clk(row_read_clk)
      );

      for (genvar column = 0; column < TileColumns; column++) begin : g_tile
        fakeregfile_64x64 macro (
            .rclk     (row_read_clk),
            .ren_in   (row_read_enable),
            .raddr_in (tile_read_address),
            .rdata_out(row_read_data[row][column*TileWidth+:TileWidth]),
            .wclk     (clk),
            .wen_in   (row_write_enable),
            .waddr_in (tile_write_address),
            .wdata_in (padded_write_data[column*TileWidth+:TileWidth]),
            .wmask_in (padded_write_mask[column*TileWidth+:TileWidth])
        );
      end
    end

    // row select
    logic [PaddedWidth-1:0] selected_read_data;

    if (TileRows > 1) begin : g_row_select
      logic [RowWidth-1:0] read_row_q;

      always_ff @(posedge clk) begin
        if (read_enable) read_row_q <= read_row;
      end

      always_comb begin
        selected_read_data = '0;
        for (int unsigned row = 0; row < TileRows; row++) begin
          if (read_row_q == RowWidth'(row)) selected_read_data = row_read_data[row];
        end
      end
    end else begin : g_row_only
      assign selected_read_data = row_read_data[0];
    end

    assign read_data = selected_read_data[WIDTH-1:0];

    if (PaddedWidth > WIDTH) begin : g_pad
      logic [PaddedWidth-WIDTH-1:0] pad_read_data_unused;
      assign pad_read_data_unused = selected_read_data[PaddedWidth-1:WIDTH];
    end
  end else begin : g_flops
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (write_enable) begin
        for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
          if (write_mask[bit_index]) memory[write_address][bit_index] <= write_data[bit_index];
        end
      end
    end

    logic [WIDTH-1:0] selected_read_data;

    always_comb begin
      selected_read_data = '0;
      for (int unsigned word = 0; word < DEPTH; word++) begin
        if (read_address == AddressWidth'(word)) selected_read_data = memory[word];
      end
    end

    always_ff @(posedge clk) begin
      if (read_enable) read_data <= selected_read_data;
    end
  end

endmodule
