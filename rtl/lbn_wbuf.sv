module lbn_wbuf
  import lbn_pkg::*;
#(
    parameter bit ECC_EN = 1'b1,
    localparam int unsigned WordAddressWidth = WB_IDX_W + 1
) (
    input logic clk,
    input logic rst_n,

    // upstream beats
    input  logic   ing_dp_wr_valid,
    output logic   dp_ing_wr_ready,
    input  wbidx_t ing_dp_wr_line,
    input  logic   ing_dp_wr_beat,
    input  beat_t  ing_dp_wr_data,
    input  bmask_t ing_dp_wr_mask,
    input  logic   ing_dp_wr_merge,

    // rmw merge write, in a cycle reserved the cycle before
    input logic                          merge_write_reserve,
    input logic                          merge_write_valid,
    input logic   [WordAddressWidth-1:0] merge_write_address,
    input beat_t                         merge_write_data,
    input bmask_t                        merge_write_enable,
    input logic   [  WORDS_PER_BEAT-1:0] merge_write_poison,

    // data read port, drain first
    input  logic                         drain_read_valid,
    input  logic  [WordAddressWidth-1:0] drain_read_address,
    input  logic                         output_read_valid,
    input  logic  [WordAddressWidth-1:0] output_read_address,
    output logic                         output_read_busy,
    output beat_t                        read_data,
    output logic  [  WORDS_PER_BEAT-1:0] read_poison,

    // mask read port, rmw merge or drain first
    input  logic                          mask_first_read_valid,
    input  logic   [WordAddressWidth-1:0] mask_first_read_address,
    input  logic                          mask_output_read_valid,
    input  logic   [WordAddressWidth-1:0] mask_output_read_address,
    output logic                          mask_output_read_busy,
    output bmask_t                        mask_read_data
);

  localparam int unsigned PoisonWidth = ECC_EN ? WORDS_PER_BEAT : 0;
  localparam int unsigned DataWidth = BEAT_W + PoisonWidth;

  // The scrub line is cleared after reset so that fill lines can be drained from it.
  logic clear_valid_q;
  logic clear_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_valid_q <= 1'b1;
      clear_beat_q  <= 1'b0;
    end else if (clear_valid_q) begin
      clear_valid_q <= !clear_beat_q;
      clear_beat_q  <= 1'b1;
    end
  end

  // write port, rmw merge first
  logic                          upstream_write;
  logic                          data_write_enable;
  logic   [WordAddressWidth-1:0] data_write_address;
  beat_t                         write_beat;
  bmask_t                        write_byte_enable;
  logic   [          BEAT_W-1:0] write_bit_enable;

  assign dp_ing_wr_ready = !clear_valid_q && !merge_write_reserve;
  assign upstream_write = ing_dp_wr_valid && dp_ing_wr_ready;
  assign data_write_enable = merge_write_valid || upstream_write || clear_valid_q;

  // The clear selects neither source, which writes zeros.
  always_comb begin
    data_write_address = {ing_dp_wr_line, ing_dp_wr_beat};
    write_beat = '0;
    write_byte_enable = '1;
    if (merge_write_reserve) begin
      data_write_address = merge_write_address;
      write_beat = merge_write_data;
      write_byte_enable = merge_write_enable;
    end else if (clear_valid_q) begin
      data_write_address = {wbidx_t'(WB_SCRUB_LINE), clear_beat_q};
    end else begin
      write_beat = ing_dp_wr_data;
      write_byte_enable = ing_dp_wr_mask;
    end
  end

  always_comb begin
    for (int unsigned byte_index = 0; byte_index < BEAT_BYTES; byte_index++) begin
      write_bit_enable[8*byte_index+:8] = {8{write_byte_enable[byte_index]}};
    end
  end

  // read port, drain first
  logic                        data_read_enable;
  logic [WordAddressWidth-1:0] data_read_address;

  assign output_read_busy  = drain_read_valid;
  assign data_read_enable  = drain_read_valid || output_read_valid;
  assign data_read_address = drain_read_valid ? drain_read_address : output_read_address;

  // write data ram
  logic [DataWidth-1:0] data_write_word;
  logic [DataWidth-1:0] data_write_mask;
  logic [DataWidth-1:0] data_read_word;

  if (ECC_EN) begin : g_poison
    // A new line clears the poison bits of both beats, and a merge writes its own.
    logic [WORDS_PER_BEAT-1:0] poison_write;
    logic [WORDS_PER_BEAT-1:0] poison_enable;

    assign poison_write = merge_write_reserve ? merge_write_poison : '0;
    assign poison_enable = {WORDS_PER_BEAT{merge_write_reserve || clear_valid_q || !ing_dp_wr_merge}};
    assign data_write_word = {poison_write, write_beat};
    assign data_write_mask = {poison_enable, write_bit_enable};
    assign read_poison = data_read_word[BEAT_W+:WORDS_PER_BEAT];
  end else begin : g_no_poison
    logic unused_poison;

    assign unused_poison = ^merge_write_poison;
    assign data_write_word = write_beat;
    assign data_write_mask = write_bit_enable;
    assign read_poison = '0;
  end

  lbn_ram_1r1w #(
      .DEPTH(2 * WB_LINES),
      .WIDTH(DataWidth)
  ) u_data_ram (
      .clk          (clk),
      .write_enable (data_write_enable),
      .write_address(data_write_address),
      .write_data   (data_write_word),
      .write_mask   (data_write_mask),
      .read_enable  (data_read_enable),
      .read_address (data_read_address),
      .read_data    (data_read_word)
  );

  assign read_data = data_read_word[BEAT_W-1:0];

  // write mask ram: a merging beat ORs its mask in, any other beat replaces the word
  logic                        mask_read_enable;
  logic [WordAddressWidth-1:0] mask_read_address;

  assign mask_output_read_busy = mask_first_read_valid;
  assign mask_read_enable = mask_first_read_valid || mask_output_read_valid;
  assign mask_read_address = mask_first_read_valid ? mask_first_read_address
                                                   : mask_output_read_address;

  lbn_ram_1r1w #(
      .DEPTH    (2 * WB_LINES),
      .WIDTH    (BEAT_BYTES),
      .USE_MACRO(1'b1)
  ) u_mask_ram (
      .clk          (clk),
      .write_enable (upstream_write),
      .write_address({ing_dp_wr_line, ing_dp_wr_beat}),
      .write_data   (ing_dp_wr_merge ? {BEAT_BYTES{1'b1}} : ing_dp_wr_mask),
      .write_mask   (ing_dp_wr_merge ? ing_dp_wr_mask : {BEAT_BYTES{1'b1}}),
      .read_enable  (mask_read_enable),
      .read_address (mask_read_address),
      .read_data    (mask_read_data)
  );

endmodule
