module lbn_dfi_data
  import lbn_pkg::*;
#(
    parameter bit ECC_EN = 1'b1,
    localparam int unsigned WordAddressWidth = WB_IDX_W + 1
) (
    input logic       clk,
    input logic       rst_n,
    input logic [4:0] dfi_t_wrdata,
    input logic [4:0] dfi_t_rddata_en,

    // line starts from the bank engine
    input logic   bke_dp_wr_start_valid,
    input wbidx_t bke_dp_wr_start_line,
    input logic   bke_dp_wr_start_zero,
    input logic   bke_dp_rd_start_valid,

    // write buffer
    output logic                          drain_read_valid,
    output logic   [WordAddressWidth-1:0] drain_read_address,
    input  beat_t                         wbuf_read_data,
    input  logic   [  WORDS_PER_BEAT-1:0] wbuf_read_poison,
    input  bmask_t                        mask_read_data,

    // dfi data lanes
    output logic      dfi_wrdata_en,
    output beat_t     dfi_wrdata,
    output ecc_beat_t dfi_wrdata_ecc,
    output bmask_t    dfi_wrdata_mask,
    output logic      dfi_rddata_en,

    output logic   dp_ing_drained_valid,
    output wbidx_t dp_ing_drained_line,
    output logic   drain_pending
);

  localparam int unsigned WriteScheduleLength = 16;
  localparam int unsigned ReadScheduleLength = 32;
  localparam int unsigned DrainDepth = 8;

  typedef logic [WriteScheduleLength-1:0] write_schedule_t;
  typedef logic [ReadScheduleLength-1:0] read_schedule_t;

  typedef struct packed {
    logic   zero;
    wbidx_t line;
  } drain_t;

  // drain schedule: bit 0 set means beat 0 of the oldest started line is read this cycle
  write_schedule_t write_schedule_q;
  write_schedule_t write_insert;
  logic [3:0] write_offset;

  assign write_offset = 4'(dfi_t_wrdata - 5'd2);
  assign write_insert = bke_dp_wr_start_valid ? write_schedule_t'(1) << write_offset : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_schedule_q <= '0;
    end else begin
      write_schedule_q <= (write_schedule_q >> 1) | write_insert;
    end
  end

  // started lines
  logic drain_in_ready;
  logic drain_head_valid;
  drain_t drain_head;
  logic drain_full;
  logic drain_empty;
  logic [$clog2(DrainDepth+1)-1:0] drain_count;
  logic beat0_read;

  assign beat0_read = write_schedule_q[0];

  lbn_fifo #(
      .WIDTH($bits(drain_t)),
      .DEPTH(DrainDepth)
  ) u_drain_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (bke_dp_wr_start_valid),
      .in_ready (drain_in_ready),
      .in_data  ({bke_dp_wr_start_zero, bke_dp_wr_start_line}),
      .out_valid(drain_head_valid),
      .out_ready(beat0_read),
      .out_data (drain_head),
      .full     (drain_full),
      .empty    (drain_empty),
      .count    (drain_count)
  );

  // beat 1 follows beat 0
  logic   beat1_read_q;
  drain_t beat1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat1_read_q <= 1'b0;
    end else begin
      beat1_read_q <= beat0_read;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat1_q <= '0;
    end else if (beat0_read) begin
      beat1_q <= drain_head;
    end
  end

  // A fill line reads the scrub line, which the write buffer clears after reset. Fills only run
  // during initialization, before the first scrub can use that line.
  wbidx_t beat0_line;
  wbidx_t beat1_line;

  assign beat0_line = drain_head.zero ? wbidx_t'(WB_SCRUB_LINE) : drain_head.line;
  assign beat1_line = beat1_q.zero ? wbidx_t'(WB_SCRUB_LINE) : beat1_q.line;

  assign drain_read_valid = beat0_read || beat1_read_q;
  assign drain_read_address = beat0_read ? {beat0_line, 1'b0} : {beat1_line, 1'b1};
  assign drain_pending = !drain_empty || beat1_read_q;

  // dfi write lanes, straight from the ram output
  logic wrdata_en_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrdata_en_q <= 1'b0;
    end else begin
      wrdata_en_q <= drain_read_valid;
    end
  end

  if (ECC_EN) begin : g_ecc
    for (genvar word = 0; word < WORDS_PER_BEAT; word++) begin : g_word
      lbn_ecc_enc u_enc (
          .data  (wbuf_read_data[WORD_W*word+:WORD_W]),
          .poison(wbuf_read_poison[word]),
          .check (dfi_wrdata_ecc[CHECK_W*word+:CHECK_W])
      );
    end

    assign dfi_wrdata_mask = '0;

    logic unused_mask;
    assign unused_mask = ^mask_read_data;
  end else begin : g_no_ecc
    // the dfi mask is active high: a set bit leaves the byte unwritten
    assign dfi_wrdata_ecc  = '0;
    assign dfi_wrdata_mask = ~mask_read_data;

    logic unused_poison;
    assign unused_poison = ^wbuf_read_poison;
  end

  assign dfi_wrdata_en = wrdata_en_q;
  assign dfi_wrdata = wbuf_read_data;

  // drained once beat 1 of a buffered line has been read
  logic   drained_valid_q;
  wbidx_t drained_line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drained_valid_q <= 1'b0;
      drained_line_q  <= '0;
    end else begin
      drained_valid_q <= beat1_read_q && !beat1_q.zero;
      if (beat1_read_q) drained_line_q <= beat1_q.line;
    end
  end

  assign dp_ing_drained_valid = drained_valid_q;
  assign dp_ing_drained_line  = drained_line_q;

  // read enable schedule: two cycles starting dfi_t_rddata_en after the first RD
  read_schedule_t read_schedule_q;
  read_schedule_t read_insert;

  logic [4:0] read_offset;

  assign read_offset = dfi_t_rddata_en;
  assign read_insert = bke_dp_rd_start_valid
      ? (read_schedule_t'(1) << read_offset) | (read_schedule_t'(1) << (read_offset - 5'd1)) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_schedule_q <= '0;
    end else begin
      read_schedule_q <= (read_schedule_q >> 1) | read_insert;
    end
  end

  assign dfi_rddata_en = read_schedule_q[0];

  logic unused_drain;
  assign unused_drain = ^{drain_in_ready, drain_head_valid, drain_full, drain_count};

endmodule
