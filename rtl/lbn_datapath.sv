module lbn_datapath
  import lbn_pkg::*;
#(
    parameter bit ECC_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input timing_t grp_chn_timing,
    input ctrl_cfg_t grp_chn_cfg,
    output logic up_rdata_valid,
    input logic up_rdata_ready,
    output up_rdata_t up_rdata,
    output logic dfi_wrdata_en,
    output beat_t dfi_wrdata,
    output ecc_beat_t dfi_wrdata_ecc,
    output bmask_t dfi_wrdata_mask,
    output logic dfi_rddata_en,
    input logic dfi_rddata_valid,
    input beat_t dfi_rddata,
    input ecc_beat_t dfi_rddata_ecc,
    input logic ing_dp_wr_valid,
    output logic dp_ing_wr_ready,
    input wbidx_t ing_dp_wr_line,
    input logic ing_dp_wr_beat,
    input beat_t ing_dp_wr_data,
    input bmask_t ing_dp_wr_mask,
    input logic ing_dp_wr_merge,
    input logic ing_dp_fwd_valid,
    output logic dp_ing_fwd_ready,
    input rd_done_t ing_dp_fwd,
    output logic dp_ing_tag_free_valid,
    output tag_t dp_ing_tag_free,
    output logic dp_ing_unpin_valid,
    output wbidx_t dp_ing_unpin_line,
    output logic dp_ing_drained_valid,
    output wbidx_t dp_ing_drained_line,
    output logic dp_ing_scrub_valid,
    input logic ing_dp_scrub_ready,
    output line_addr_t dp_ing_scrub_addr,
    input logic bke_dp_wr_start_valid,
    input wbidx_t bke_dp_wr_start_line,
    input logic bke_dp_wr_start_zero,
    input logic bke_dp_rd_start_valid,
    input rd_issue_t bke_dp_rd_start,
    output logic dp_bke_rmw_done_valid,
    output bank_t dp_bke_rmw_done_bank,
    output logic dp_bke_rd_block,
    output logic dp_mnt_scrub_valid,
    input logic mnt_dp_scrub_ready,
    output line_addr_t dp_mnt_scrub_addr,
    input logic mnt_dp_scrub_hold,
    input logic crg_dp_scrub_load,
    input line_addr_t crg_dp_scrub_addr,
    output line_addr_t dp_crg_scrub_next,
    output logic dp_mnt_busy,
    input logic mnt_dp_rd_restart,
    output logic dp_crg_ecc_sbe,
    output logic dp_crg_ecc_dbe,
    output line_addr_t dp_crg_ecc_addr,
    output logic dp_crg_scrub_fix,
    output logic dp_crg_rd_fault,
    output logic dp_crg_rd_beat,
    output logic dp_crg_wr_beat
);

  localparam int unsigned WordAddressWidth = WB_IDX_W + 1;

  // write buffer port users
  logic                              drain_read_valid;
  logic       [WordAddressWidth-1:0] drain_read_address;
  logic                              drain_pending;
  logic                              merge_mask_read_valid;
  logic       [WordAddressWidth-1:0] merge_mask_read_address;
  logic                              merge_write_reserve;
  logic                              merge_write_valid;
  logic       [WordAddressWidth-1:0] merge_write_address;
  beat_t                             merge_write_data;
  bmask_t                            merge_write_enable;
  logic       [  WORDS_PER_BEAT-1:0] merge_write_poison;
  logic                              mask_first_read_valid;
  logic       [WordAddressWidth-1:0] mask_first_read_address;
  logic                              wbuf_read_valid;
  logic       [WordAddressWidth-1:0] wbuf_read_address;
  logic                              wbuf_read_busy;
  beat_t                             wbuf_read_data;
  logic       [  WORDS_PER_BEAT-1:0] wbuf_read_poison;
  logic                              mask_read_valid;
  logic       [WordAddressWidth-1:0] mask_read_address;
  logic                              mask_read_busy;
  bmask_t                            mask_read_data;
  logic                              scrub_result_valid;
  logic                              scrub_result_single;
  line_addr_t                        scrub_result_addr;
  logic                              read_busy;

  // The rmw merge takes the first mask read port with ECC, and the drain's data mask without.
  if (ECC_EN) begin : g_mask_merge
    assign mask_first_read_valid   = merge_mask_read_valid;
    assign mask_first_read_address = merge_mask_read_address;
  end else begin : g_mask_drain
    assign mask_first_read_valid   = drain_read_valid;
    assign mask_first_read_address = drain_read_address;
  end

  lbn_wbuf #(
      .ECC_EN(ECC_EN)
  ) u_wbuf (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ing_dp_wr_valid         (ing_dp_wr_valid),
      .dp_ing_wr_ready         (dp_ing_wr_ready),
      .ing_dp_wr_line          (ing_dp_wr_line),
      .ing_dp_wr_beat          (ing_dp_wr_beat),
      .ing_dp_wr_data          (ing_dp_wr_data),
      .ing_dp_wr_mask          (ing_dp_wr_mask),
      .ing_dp_wr_merge         (ing_dp_wr_merge),
      .merge_write_reserve     (merge_write_reserve),
      .merge_write_valid       (merge_write_valid),
      .merge_write_address     (merge_write_address),
      .merge_write_data        (merge_write_data),
      .merge_write_enable      (merge_write_enable),
      .merge_write_poison      (merge_write_poison),
      .drain_read_valid        (drain_read_valid),
      .drain_read_address      (drain_read_address),
      .output_read_valid       (wbuf_read_valid),
      .output_read_address     (wbuf_read_address),
      .output_read_busy        (wbuf_read_busy),
      .read_data               (wbuf_read_data),
      .read_poison             (wbuf_read_poison),
      .mask_first_read_valid   (mask_first_read_valid),
      .mask_first_read_address (mask_first_read_address),
      .mask_output_read_valid  (mask_read_valid),
      .mask_output_read_address(mask_read_address),
      .mask_output_read_busy   (mask_read_busy),
      .mask_read_data          (mask_read_data)
  );

  lbn_dfi_data #(
      .ECC_EN(ECC_EN)
  ) u_dfi_data (
      .clk                  (clk),
      .rst_n                (rst_n),
      .dfi_t_wrdata         (grp_chn_timing.dfi_t_wrdata),
      .dfi_t_rddata_en      (grp_chn_timing.dfi_t_rddata_en),
      .bke_dp_wr_start_valid(bke_dp_wr_start_valid),
      .bke_dp_wr_start_line (bke_dp_wr_start_line),
      .bke_dp_wr_start_zero (bke_dp_wr_start_zero),
      .bke_dp_rd_start_valid(bke_dp_rd_start_valid),
      .drain_read_valid     (drain_read_valid),
      .drain_read_address   (drain_read_address),
      .wbuf_read_data       (wbuf_read_data),
      .wbuf_read_poison     (wbuf_read_poison),
      .mask_read_data       (mask_read_data),
      .dfi_wrdata_en        (dfi_wrdata_en),
      .dfi_wrdata           (dfi_wrdata),
      .dfi_wrdata_ecc       (dfi_wrdata_ecc),
      .dfi_wrdata_mask      (dfi_wrdata_mask),
      .dfi_rddata_en        (dfi_rddata_en),
      .dp_ing_drained_valid (dp_ing_drained_valid),
      .dp_ing_drained_line  (dp_ing_drained_line),
      .drain_pending        (drain_pending)
  );

  lbn_read_return #(
      .ECC_EN(ECC_EN)
  ) u_read_return (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .t_rl                   (grp_chn_timing.t_rl),
      .rd_timeout             (grp_chn_cfg.rd_timeout),
      .dfi_t_rdlat_max        (grp_chn_timing.dfi_t_rdlat_max),
      .mnt_dp_rd_restart      (mnt_dp_rd_restart),
      .bke_dp_rd_start_valid  (bke_dp_rd_start_valid),
      .bke_dp_rd_start        (bke_dp_rd_start),
      .dfi_rddata_valid       (dfi_rddata_valid),
      .dfi_rddata             (dfi_rddata),
      .dfi_rddata_ecc         (dfi_rddata_ecc),
      .up_rdata_valid         (up_rdata_valid),
      .up_rdata_ready         (up_rdata_ready),
      .up_rdata               (up_rdata),
      .ing_dp_fwd_valid       (ing_dp_fwd_valid),
      .dp_ing_fwd_ready       (dp_ing_fwd_ready),
      .ing_dp_fwd             (ing_dp_fwd),
      .dp_ing_tag_free_valid  (dp_ing_tag_free_valid),
      .dp_ing_tag_free        (dp_ing_tag_free),
      .dp_ing_unpin_valid     (dp_ing_unpin_valid),
      .dp_ing_unpin_line      (dp_ing_unpin_line),
      .merge_mask_read_valid  (merge_mask_read_valid),
      .merge_mask_read_address(merge_mask_read_address),
      .merge_write_reserve    (merge_write_reserve),
      .merge_write_valid      (merge_write_valid),
      .merge_write_address    (merge_write_address),
      .merge_write_data       (merge_write_data),
      .merge_write_enable     (merge_write_enable),
      .merge_write_poison     (merge_write_poison),
      .wbuf_read_valid        (wbuf_read_valid),
      .wbuf_read_address      (wbuf_read_address),
      .wbuf_read_busy         (wbuf_read_busy),
      .wbuf_read_data         (wbuf_read_data),
      .mask_read_valid        (mask_read_valid),
      .mask_read_address      (mask_read_address),
      .mask_read_busy         (mask_read_busy),
      .mask_read_data         (mask_read_data),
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
      .read_busy              (read_busy)
  );

  // patrol scrubber
  if (ECC_EN) begin : g_scrub
    lbn_scrub u_scrub (
        .clk                (clk),
        .rst_n              (rst_n),
        .scrub_enable       (grp_chn_cfg.scrub_en),
        .scrub_interval     (grp_chn_cfg.scrub_interval),
        .crg_dp_scrub_load  (crg_dp_scrub_load),
        .crg_dp_scrub_addr  (crg_dp_scrub_addr),
        .dp_crg_scrub_next  (dp_crg_scrub_next),
        .dp_mnt_scrub_valid (dp_mnt_scrub_valid),
        .mnt_dp_scrub_ready (mnt_dp_scrub_ready),
        .dp_mnt_scrub_addr  (dp_mnt_scrub_addr),
        .mnt_dp_scrub_hold  (mnt_dp_scrub_hold),
        .scrub_result_valid (scrub_result_valid),
        .scrub_result_single(scrub_result_single),
        .scrub_result_addr  (scrub_result_addr),
        .dp_ing_scrub_valid (dp_ing_scrub_valid),
        .ing_dp_scrub_ready (ing_dp_scrub_ready),
        .dp_ing_scrub_addr  (dp_ing_scrub_addr),
        .dp_crg_scrub_fix   (dp_crg_scrub_fix)
    );
  end else begin : g_no_scrub
    logic unused_scrub;

    assign unused_scrub = ^{mnt_dp_scrub_ready, mnt_dp_scrub_hold, ing_dp_scrub_ready,
        scrub_result_valid, scrub_result_single, scrub_result_addr, crg_dp_scrub_load,
        crg_dp_scrub_addr};
    assign dp_mnt_scrub_valid = 1'b0;
    assign dp_mnt_scrub_addr = '0;
    assign dp_ing_scrub_valid = 1'b0;
    assign dp_ing_scrub_addr = '0;
    assign dp_crg_scrub_fix = 1'b0;
    assign dp_crg_scrub_next = '0;
  end

  // status, with write data still owed to the DFI counted as busy
  assign dp_mnt_busy = read_busy || drain_pending || dfi_wrdata_en;
  assign dp_crg_wr_beat = dfi_wrdata_en;

  logic unused_datapath;
  assign unused_datapath = ^{grp_chn_timing, grp_chn_cfg, merge_mask_read_valid,
      merge_mask_read_address};

endmodule
