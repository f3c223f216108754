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

  // Poison bits and mask words are written a cycle after the data. This keeps the ingress line
  // compare behind ing_dp_wr_merge off the macro pins. Their readers come later than that.
  logic                          late_write_q;
  logic                          late_upstream_q;
  logic                          late_merge_q;
  logic   [WordAddressWidth-1:0] late_address_q;
  bmask_t                        late_mask_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_write_q    <= 1'b0;
      late_upstream_q <= 1'b0;
    end else begin
      late_write_q    <= data_write_enable;
      late_upstream_q <= upstream_write;
    end
  end

  always_ff @(posedge clk) begin
    late_merge_q   <= ing_dp_wr_merge;
    late_address_q <= data_write_address;
    late_mask_q    <= ing_dp_wr_mask;
  end

  // write data ram
  beat_t data_read_word;

  lbn_ram_1r1w #(
      .DEPTH(2 * WB_LINES),
      .WIDTH(BEAT_W)
  ) u_data_ram (
      .clk          (clk),
      .write_enable (data_write_enable),
      .write_address(data_write_address),
      .write_data   (write_beat),
      .write_mask   (write_bit_enable),
      .read_enable  (data_read_enable),
      .read_address (data_read_address),
      .read_data    (data_read_word)
  );

  assign read_data = data_read_word;

  // A new line clears the poison bits of its beat, a merging beat keeps them, and a merge writes
  // its own.
  if (ECC_EN) begin : g_poison
    logic [WORDS_PER_BEAT-1:0] poison_q;
    logic                      poison_keep;

    always_ff @(posedge clk) begin
      poison_q <= merge_write_reserve ? merge_write_poison : '0;
    end

    assign poison_keep = late_upstream_q && late_merge_q;

    lbn_ram_1r1w #(
        .DEPTH    (2 * WB_LINES),
        .WIDTH    (WORDS_PER_BEAT),
        .USE_MACRO(1'b1)
    ) u_poison_ram (
        .clk          (clk),
        .write_enable (late_write_q),
        .write_address(late_address_q),
        .write_data   (poison_q),
        .write_mask   ({WORDS_PER_BEAT{!poison_keep}}),
        .read_enable  (data_read_enable),
        .read_address (data_read_address),
        .read_data    (read_poison)
    );
  end else begin : g_no_poison
    logic unused_poison;

    assign unused_poison = ^{merge_write_poison, late_write_q};
    assign read_poison   = '0;
  end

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
      .write_enable (late_upstream_q),
      .write_address(late_address_q),
      .write_data   (late_merge_q ? {BEAT_BYTES{1'b1}} : late_mask_q),
      .write_mask   (late_merge_q ? late_mask_q : {BEAT_BYTES{1'b1}}),
      .read_enable  (mask_read_enable),
      .read_address (mask_read_address),
      .read_data    (mask_read_data)
  );

endmodule
