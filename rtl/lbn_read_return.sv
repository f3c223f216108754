module lbn_read_return
  import lbn_pkg::*;
#(
    parameter bit ECC_EN = 1'b1,
    localparam int unsigned WordAddressWidth = WB_IDX_W + 1
) (
    input logic       clk,
    input logic       rst_n,
    input logic [7:0] t_rl,
    input logic [7:0] rd_timeout,
    input logic [4:0] dfi_t_rdlat_max,
    input logic       mnt_dp_rd_restart,

    // issued reads and dfi read data
    input logic      bke_dp_rd_start_valid,
    input rd_issue_t bke_dp_rd_start,
    input logic      dfi_rddata_valid,
    input beat_t     dfi_rddata,
    input ecc_beat_t dfi_rddata_ecc,

    // upstream read data and forwarded reads
    output logic      up_rdata_valid,
    input  logic      up_rdata_ready,
    output up_rdata_t up_rdata,
    input  logic      ing_dp_fwd_valid,
    output logic      dp_ing_fwd_ready,
    input  rd_done_t  ing_dp_fwd,

    // releases
    output logic   dp_ing_tag_free_valid,
    output tag_t   dp_ing_tag_free,
    output logic   dp_ing_unpin_valid,
    output wbidx_t dp_ing_unpin_line,

    // write buffer: rmw merge and output reads
    output logic                          merge_mask_read_valid,
    output logic   [WordAddressWidth-1:0] merge_mask_read_address,
    output logic                          merge_write_reserve,
    output logic                          merge_write_valid,
    output logic   [WordAddressWidth-1:0] merge_write_address,
    output beat_t                         merge_write_data,
    output bmask_t                        merge_write_enable,
    output logic   [  WORDS_PER_BEAT-1:0] merge_write_poison,
    output logic                          wbuf_read_valid,
    output logic   [WordAddressWidth-1:0] wbuf_read_address,
    input  logic                          wbuf_read_busy,
    input  beat_t                         wbuf_read_data,
    output logic                          mask_read_valid,
    output logic   [WordAddressWidth-1:0] mask_read_address,
    input  logic                          mask_read_busy,
    input  bmask_t                        mask_read_data,

    // bank engine
    output logic  dp_bke_rmw_done_valid,
    output bank_t dp_bke_rmw_done_bank,
    output logic  dp_bke_rd_block,

    // scrub results, logs and status
    output logic       scrub_result_valid,
    output logic       scrub_result_single,
    output line_addr_t scrub_result_addr,
    output logic       dp_crg_ecc_sbe,
    output logic       dp_crg_ecc_dbe,
    output line_addr_t dp_crg_ecc_addr,
    output logic       dp_crg_rd_fault,
    output logic       dp_crg_rd_beat,
    output logic       read_busy
);

  localparam int unsigned BufferAddressWidth = TAG_W + 1;

  logic                              capture_write_valid;
  logic     [BufferAddressWidth-1:0] capture_write_address;
  beat_t                             capture_write_data;
  logic                              buffer_write_soon;
  logic                              copy_write_valid;
  logic     [BufferAddressWidth-1:0] copy_write_address;
  beat_t                             copy_write_data;
  bmask_t                            copy_write_enable;
  logic                              buffer_read_valid;
  logic     [BufferAddressWidth-1:0] buffer_read_address;
  beat_t                             buffer_read_data;
  logic                              done_valid;
  rd_done_t                          done;
  logic                              capture_busy;
  logic                              output_busy;

  lbn_read_capture #(
      .ECC_EN(ECC_EN)
  ) u_capture (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .t_rl                   (t_rl),
      .rd_timeout             (rd_timeout),
      .dfi_t_rdlat_max        (dfi_t_rdlat_max),
      .mnt_dp_rd_restart      (mnt_dp_rd_restart),
      .bke_dp_rd_start_valid  (bke_dp_rd_start_valid),
      .bke_dp_rd_start        (bke_dp_rd_start),
      .dfi_rddata_valid       (dfi_rddata_valid),
      .dfi_rddata             (dfi_rddata),
      .dfi_rddata_ecc         (dfi_rddata_ecc),
      .buffer_write_valid     (capture_write_valid),
      .buffer_write_address   (capture_write_address),
      .buffer_write_data      (capture_write_data),
      .done_valid             (done_valid),
      .done                   (done),
      .buffer_write_soon      (buffer_write_soon),
      .merge_mask_read_valid  (merge_mask_read_valid),
      .merge_mask_read_address(merge_mask_read_address),
      .mask_read_data         (mask_read_data),
      .merge_write_reserve    (merge_write_reserve),
      .merge_write_valid      (merge_write_valid),
      .merge_write_address    (merge_write_address),
      .merge_write_data       (merge_write_data),
      .merge_write_enable     (merge_write_enable),
      .merge_write_poison     (merge_write_poison),
      .dp_bke_rmw_done_valid  (dp_bke_rmw_done_valid),
      .dp_bke_rmw_done_bank   (dp_bke_rmw_done_bank),
      .dp_bke_rd_block        (dp_bke_rd_block),
      .scrub_result_valid     (scrub_result_valid),
      .scrub_result_single    (scrub_result_single),
      .scrub_result_addr      (scrub_result_addr),
      .dp_crg_ecc_sbe         (dp_crg_ecc_sbe),
      .dp_crg_ecc_dbe         (dp_crg_ecc_dbe),
      .dp_crg_ecc_addr        (dp_crg_ecc_addr),
      .dp_crg_rd_fault        (dp_crg_rd_fault),
      .dp_crg_rd_beat         (dp_crg_rd_beat),
      .capture_busy           (capture_busy)
  );

  // read buffer, indexed by tag and beat
  // Decoded beats have fixed timing, and a copy from the write buffer is only issued when none
  // is due in its write cycle.
  logic                            buffer_write_valid;
  logic   [BufferAddressWidth-1:0] buffer_write_address;
  beat_t                           buffer_write_data;
  bmask_t                          buffer_byte_enable;
  logic   [            BEAT_W-1:0] buffer_bit_enable;

  assign buffer_write_valid = capture_write_valid || copy_write_valid;
  assign buffer_write_address = copy_write_valid ? copy_write_address : capture_write_address;
  assign buffer_write_data = copy_write_valid ? copy_write_data : capture_write_data;
  assign buffer_byte_enable = copy_write_valid ? copy_write_enable : '1;

  always_comb begin
    for (int unsigned byte_index = 0; byte_index < BEAT_BYTES; byte_index++) begin
      buffer_bit_enable[8*byte_index+:8] = {8{buffer_byte_enable[byte_index]}};
    end
  end

  lbn_ram_1r1w #(
      .DEPTH(2 * NUM_TAGS),
      .WIDTH(BEAT_W)
  ) u_buffer_ram (
      .clk          (clk),
      .write_enable (buffer_write_valid),
      .write_address(buffer_write_address),
      .write_data   (buffer_write_data),
      .write_mask   (buffer_bit_enable),
      .read_enable  (buffer_read_valid),
      .read_address (buffer_read_address),
      .read_data    (buffer_read_data)
  );

  lbn_read_output u_output (
      .clk                  (clk),
      .rst_n                (rst_n),
      .done_valid           (done_valid),
      .done                 (done),
      .ing_dp_fwd_valid     (ing_dp_fwd_valid),
      .dp_ing_fwd_ready     (dp_ing_fwd_ready),
      .ing_dp_fwd           (ing_dp_fwd),
      .buffer_read_valid    (buffer_read_valid),
      .buffer_read_address  (buffer_read_address),
      .buffer_read_data     (buffer_read_data),
      .buffer_write_soon    (buffer_write_soon),
      .copy_write_valid     (copy_write_valid),
      .copy_write_address   (copy_write_address),
      .copy_write_data      (copy_write_data),
      .copy_write_enable    (copy_write_enable),
      .wbuf_read_valid      (wbuf_read_valid),
      .wbuf_read_address    (wbuf_read_address),
      .wbuf_read_busy       (wbuf_read_busy),
      .wbuf_read_data       (wbuf_read_data),
      .mask_read_valid      (mask_read_valid),
      .mask_read_address    (mask_read_address),
      .mask_read_busy       (mask_read_busy),
      .mask_read_data       (mask_read_data),
      .up_rdata_valid       (up_rdata_valid),
      .up_rdata_ready       (up_rdata_ready),
      .up_rdata             (up_rdata),
      .dp_ing_tag_free_valid(dp_ing_tag_free_valid),
      .dp_ing_tag_free      (dp_ing_tag_free),
      .dp_ing_unpin_valid   (dp_ing_unpin_valid),
      .dp_ing_unpin_line    (dp_ing_unpin_line),
      .output_busy          (output_busy)
  );

  assign read_busy = capture_busy || output_busy;

endmodule
