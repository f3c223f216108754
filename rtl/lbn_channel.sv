module lbn_channel
  import lbn_pkg::*;
#(
    parameter bit ECC_EN = 1'b1,
    parameter bit GUARD_EN = 1'b1,
    parameter bit RFM_EN = 1'b1,
    parameter bit COUNTERS_EN = 1'b1,
    parameter int unsigned ROW_SIG_W = 2
) (
    input logic clk,
    input logic rst_n,

    // upstream request and write data
    input  logic      up_req_valid,
    output logic      up_req_ready,
    input  up_req_t   up_req,
    input  logic      up_wdata_valid,
    output logic      up_wdata_ready,
    input  up_wdata_t up_wdata,

    // upstream read data and write response
    output logic      up_rdata_valid,
    input  logic      up_rdata_ready,
    output up_rdata_t up_rdata,
    output logic      up_wrsp_valid,
    input  logic      up_wrsp_ready,
    output tag_t      up_wrsp_tag,

    // upstream credits and status
    output logic [1:0] up_rd_credit,
    output logic [1:0] up_wr_credit,
    output logic       up_init_busy,

    // dfi commands
    output row_cmd_t dfi_row_cmd_p0,
    output row_cmd_t dfi_row_cmd_p1,
    output col_cmd_t dfi_col_cmd_p0,
    output col_cmd_t dfi_col_cmd_p1,

    // dfi write and read data
    output logic      dfi_wrdata_en,
    output beat_t     dfi_wrdata,
    output ecc_beat_t dfi_wrdata_ecc,
    output bmask_t    dfi_wrdata_mask,
    output logic      dfi_rddata_en,
    input  logic      dfi_rddata_valid,
    input  beat_t     dfi_rddata,
    input  ecc_beat_t dfi_rddata_ecc,

    // dfi control and status
    output logic       dfi_reset_n,
    output logic       dfi_init_start,
    input  logic       dfi_init_complete,
    input  logic       dfi_phymstr_req,
    output logic       dfi_phymstr_ack,
    input  temp_rate_e dfi_temp_rate,

    // group settings and handshakes
    input  timing_t           grp_chn_timing,
    input  ctrl_cfg_t         grp_chn_cfg,
    input  logic       [16:0] grp_chn_fill_rows,
    input  logic              grp_chn_tset_req,
    output logic              chn_grp_tset_ack,
    input  logic              grp_chn_tset_load,
    input  logic              grp_chn_tset_switch,
    input  logic              grp_chn_clk_ready,
    input  pwr_state_e        grp_chn_pwr_req,
    output pwr_state_e        chn_grp_pwr_state,

    // channel register window
    input  logic                   grp_chn_reg_valid,
    input  logic                   grp_chn_reg_write,
    input  logic [CREG_ADDR_W-1:0] grp_chn_reg_addr,
    input  logic [ APB_DATA_W-1:0] grp_chn_reg_wdata,
    output logic [ APB_DATA_W-1:0] chn_grp_reg_rdata,
    output logic                   chn_grp_irq
);

  // ingress outputs
  line_addr_t                 ing_txq_lookup_s1;
  logic                       ing_txq_lookup_write_s1;
  logic                       ing_txq_ins_valid_s1;
  txq_ins_t                   ing_txq_ins_s1;
  logic                       ing_txq_fill_set_valid;
  wbidx_t                     ing_txq_fill_set_idx;
  logic                       ing_txq_fill_done_valid;
  wbidx_t                     ing_txq_fill_done_idx;
  logic                       ing_txq_fill_done_full;
  logic                       ing_dp_wr_valid;
  wbidx_t                     ing_dp_wr_line;
  logic                       ing_dp_wr_beat;
  beat_t                      ing_dp_wr_data;
  bmask_t                     ing_dp_wr_mask;
  logic                       ing_dp_wr_merge;
  logic                       ing_dp_fwd_valid;
  rd_done_t                   ing_dp_fwd;
  logic                       ing_dp_scrub_ready;
  logic                       ing_mnt_busy;
  logic                       ing_crg_proto_err;
  tag_t                       ing_crg_proto_tag;

  // transaction queue outputs
  logic       [ RQ_DEPTH-1:0] txq_ing_rd_match_s1;
  logic       [ WQ_DEPTH-1:0] txq_ing_wr_match_s1;
  logic                       txq_ing_wr_dep_valid_s1;
  wbidx_t                     txq_ing_wr_dep_idx_s1;
  logic                       txq_ing_wr_full_s1;
  logic                       txq_ing_wr_granted_s1;
  logic                       txq_ing_rd_space;
  logic                       txq_ing_rd_free;
  logic                       txq_bke_push_valid;
  bq_entry_t                  txq_bke_push;
  logic       [NUM_BANKS-1:0] txq_bke_pend_hit;
  logic       [NUM_BANKS-1:0] txq_bke_pend_miss;
  logic       [          5:0] txq_crg_rq_count;
  logic       [          5:0] txq_crg_wq_count;
  logic                       txq_mnt_empty;

  // bank engine outputs
  logic       [NUM_BANKS-1:0] bke_txq_bank_empty;
  logic       [NUM_BANKS-1:0] bke_txq_bank_full;
  logic       [NUM_BANKS-1:0] bke_txq_tail_clear;
  logic       [NUM_BANKS-1:0] bke_txq_bank_block;
  logic                       bke_dp_wr_start_valid;
  wbidx_t                     bke_dp_wr_start_line;
  logic                       bke_dp_wr_start_zero;
  logic                       bke_dp_rd_start_valid;
  rd_issue_t                  bke_dp_rd_start;
  logic                       bke_mnt_adm_ready;
  logic                       bke_mnt_cmd_ready;
  logic                       bke_mnt_refpb_done;
  bank_t                      bke_mnt_refpb_bank;
  logic                       bke_mnt_refab_done;
  logic                       bke_mnt_rfm_done;
  bank_t                      bke_mnt_rfm_bank;
  logic                       bke_mnt_act;
  bank_t                      bke_mnt_act_bank;
  logic                       bke_mnt_idle;
  logic       [NUM_BANKS-1:0] bke_mnt_bank_qempty;
  logic       [NUM_BANKS-1:0] bke_mnt_bank_open;
  logic                       bke_crg_act;
  logic                       bke_crg_rd_line;
  logic                       bke_crg_wr_line;

  // datapath outputs
  logic                       dp_ing_wr_ready;
  logic                       dp_ing_fwd_ready;
  logic                       dp_ing_tag_free_valid;
  tag_t                       dp_ing_tag_free;
  logic                       dp_ing_unpin_valid;
  wbidx_t                     dp_ing_unpin_line;
  logic                       dp_ing_drained_valid;
  wbidx_t                     dp_ing_drained_line;
  logic                       dp_ing_scrub_valid;
  line_addr_t                 dp_ing_scrub_addr;
  logic                       dp_bke_rmw_done_valid;
  bank_t                      dp_bke_rmw_done_bank;
  logic                       dp_bke_rd_block;
  logic                       dp_mnt_scrub_valid;
  line_addr_t                 dp_mnt_scrub_addr;
  logic                       dp_mnt_busy;
  logic                       mnt_dp_rd_restart;
  logic                       dp_crg_ecc_sbe;
  logic                       dp_crg_ecc_dbe;
  line_addr_t                 dp_crg_ecc_addr;
  logic                       dp_crg_scrub_fix;
  logic                       dp_crg_rd_fault;
  logic                       dp_crg_rd_beat;
  logic                       dp_crg_wr_beat;
  line_addr_t                 dp_crg_scrub_next;

  // channel register outputs
  logic                       crg_dp_scrub_load;
  line_addr_t                 crg_dp_scrub_addr;

  // maintenance outputs
  logic                       mnt_ing_busy;
  logic                       mnt_txq_stop;
  logic                       mnt_dp_scrub_ready;
  logic                       mnt_dp_scrub_hold;
  logic                       mnt_bke_adm_valid;
  bq_entry_t                  mnt_bke_adm;
  logic                       mnt_bke_cmd_valid;
  mnt_cmd_t                   mnt_bke_cmd;
  logic       [NUM_BANKS-1:0] mnt_bke_ref_req;
  logic       [NUM_BANKS-1:0] mnt_bke_ref_urgent;
  logic       [NUM_BANKS-1:0] mnt_bke_rfm_req;
  logic                       mnt_bke_refab_req;
  logic                       mnt_bke_close_all;
  logic                       mnt_bke_hold;

  chan_evt_t                  chn_crg_evt;

  lbn_ingress #(
      .ECC_EN(ECC_EN)
  ) u_ingress (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .up_req_valid           (up_req_valid),
      .up_req_ready           (up_req_ready),
      .up_req                 (up_req),
      .up_wdata_valid         (up_wdata_valid),
      .up_wdata_ready         (up_wdata_ready),
      .up_wdata               (up_wdata),
      .up_wrsp_valid          (up_wrsp_valid),
      .up_wrsp_ready          (up_wrsp_ready),
      .up_wrsp_tag            (up_wrsp_tag),
      .up_rd_credit           (up_rd_credit),
      .up_wr_credit           (up_wr_credit),
      .mnt_ing_busy           (mnt_ing_busy),
      .ing_mnt_busy           (ing_mnt_busy),
      .ing_txq_lookup_s1      (ing_txq_lookup_s1),
      .ing_txq_lookup_write_s1(ing_txq_lookup_write_s1),
      .txq_ing_rd_match_s1    (txq_ing_rd_match_s1),
      .txq_ing_wr_match_s1    (txq_ing_wr_match_s1),
      .txq_ing_wr_dep_valid_s1(txq_ing_wr_dep_valid_s1),
      .txq_ing_wr_dep_idx_s1  (txq_ing_wr_dep_idx_s1),
      .txq_ing_wr_full_s1     (txq_ing_wr_full_s1),
      .txq_ing_wr_granted_s1  (txq_ing_wr_granted_s1),
      .txq_ing_rd_space       (txq_ing_rd_space),
      .txq_ing_rd_free        (txq_ing_rd_free),
      .ing_txq_ins_valid_s1   (ing_txq_ins_valid_s1),
      .ing_txq_ins_s1         (ing_txq_ins_s1),
      .ing_txq_fill_set_valid (ing_txq_fill_set_valid),
      .ing_txq_fill_set_idx   (ing_txq_fill_set_idx),
      .ing_txq_fill_done_valid(ing_txq_fill_done_valid),
      .ing_txq_fill_done_idx  (ing_txq_fill_done_idx),
      .ing_txq_fill_done_full (ing_txq_fill_done_full),
      .ing_dp_wr_valid        (ing_dp_wr_valid),
      .dp_ing_wr_ready        (dp_ing_wr_ready),
      .ing_dp_wr_line         (ing_dp_wr_line),
      .ing_dp_wr_beat         (ing_dp_wr_beat),
      .ing_dp_wr_data         (ing_dp_wr_data),
      .ing_dp_wr_mask         (ing_dp_wr_mask),
      .ing_dp_wr_merge        (ing_dp_wr_merge),
      .ing_dp_fwd_valid       (ing_dp_fwd_valid),
      .dp_ing_fwd_ready       (dp_ing_fwd_ready),
      .ing_dp_fwd             (ing_dp_fwd),
      .dp_ing_tag_free_valid  (dp_ing_tag_free_valid),
      .dp_ing_tag_free        (dp_ing_tag_free),
      .dp_ing_unpin_valid     (dp_ing_unpin_valid),
      .dp_ing_unpin_line      (dp_ing_unpin_line),
      .dp_ing_drained_valid   (dp_ing_drained_valid),
      .dp_ing_drained_line    (dp_ing_drained_line),
      .dp_ing_scrub_valid     (dp_ing_scrub_valid),
      .ing_dp_scrub_ready     (ing_dp_scrub_ready),
      .dp_ing_scrub_addr      (dp_ing_scrub_addr),
      .ing_crg_proto_err      (ing_crg_proto_err),
      .ing_crg_proto_tag      (ing_crg_proto_tag)
  );

  lbn_txn_queue #(
      .ECC_EN   (ECC_EN),
      .GUARD_EN (GUARD_EN),
      .ROW_SIG_W(ROW_SIG_W)
  ) u_txn_queue (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .grp_chn_cfg            (grp_chn_cfg),
      .ing_txq_lookup_s1      (ing_txq_lookup_s1),
      .ing_txq_lookup_write_s1(ing_txq_lookup_write_s1),
      .txq_ing_rd_match_s1    (txq_ing_rd_match_s1),
      .txq_ing_wr_match_s1    (txq_ing_wr_match_s1),
      .txq_ing_wr_dep_valid_s1(txq_ing_wr_dep_valid_s1),
      .txq_ing_wr_dep_idx_s1  (txq_ing_wr_dep_idx_s1),
      .txq_ing_wr_full_s1     (txq_ing_wr_full_s1),
      .txq_ing_wr_granted_s1  (txq_ing_wr_granted_s1),
      .txq_ing_rd_space       (txq_ing_rd_space),
      .txq_ing_rd_free        (txq_ing_rd_free),
      .ing_txq_ins_valid_s1   (ing_txq_ins_valid_s1),
      .ing_txq_ins_s1         (ing_txq_ins_s1),
      .ing_txq_fill_set_valid (ing_txq_fill_set_valid),
      .ing_txq_fill_set_idx   (ing_txq_fill_set_idx),
      .ing_txq_fill_done_valid(ing_txq_fill_done_valid),
      .ing_txq_fill_done_idx  (ing_txq_fill_done_idx),
      .ing_txq_fill_done_full (ing_txq_fill_done_full),
      .txq_bke_push_valid     (txq_bke_push_valid),
      .txq_bke_push           (txq_bke_push),
      .txq_bke_pend_hit       (txq_bke_pend_hit),
      .txq_bke_pend_miss      (txq_bke_pend_miss),
      .bke_txq_bank_empty     (bke_txq_bank_empty),
      .bke_txq_bank_full      (bke_txq_bank_full),
      .bke_txq_tail_clear     (bke_txq_tail_clear),
      .bke_txq_bank_block     (bke_txq_bank_block),
      .mnt_txq_stop           (mnt_txq_stop),
      .txq_crg_rq_count       (txq_crg_rq_count),
      .txq_crg_wq_count       (txq_crg_wq_count),
      .txq_mnt_empty          (txq_mnt_empty)
  );

  lbn_bank_engine #(
      .RFM_EN(RFM_EN)
  ) u_bank_engine (
      .clk                  (clk),
      .rst_n                (rst_n),
      .grp_chn_timing       (grp_chn_timing),
      .grp_chn_cfg          (grp_chn_cfg),
      .grp_chn_tset_load    (grp_chn_tset_load),
      .txq_bke_push_valid   (txq_bke_push_valid),
      .txq_bke_push         (txq_bke_push),
      .txq_bke_pend_hit     (txq_bke_pend_hit),
      .txq_bke_pend_miss    (txq_bke_pend_miss),
      .bke_txq_bank_empty   (bke_txq_bank_empty),
      .bke_txq_bank_full    (bke_txq_bank_full),
      .bke_txq_tail_clear   (bke_txq_tail_clear),
      .bke_txq_bank_block   (bke_txq_bank_block),
      .dfi_row_cmd_p0       (dfi_row_cmd_p0),
      .dfi_row_cmd_p1       (dfi_row_cmd_p1),
      .dfi_col_cmd_p0       (dfi_col_cmd_p0),
      .dfi_col_cmd_p1       (dfi_col_cmd_p1),
      .bke_dp_wr_start_valid(bke_dp_wr_start_valid),
      .bke_dp_wr_start_line (bke_dp_wr_start_line),
      .bke_dp_wr_start_zero (bke_dp_wr_start_zero),
      .bke_dp_rd_start_valid(bke_dp_rd_start_valid),
      .bke_dp_rd_start      (bke_dp_rd_start),
      .dp_bke_rmw_done_valid(dp_bke_rmw_done_valid),
      .dp_bke_rmw_done_bank (dp_bke_rmw_done_bank),
      .dp_bke_rd_block      (dp_bke_rd_block),
      .mnt_bke_adm_valid    (mnt_bke_adm_valid),
      .bke_mnt_adm_ready    (bke_mnt_adm_ready),
      .mnt_bke_adm          (mnt_bke_adm),
      .mnt_bke_cmd_valid    (mnt_bke_cmd_valid),
      .bke_mnt_cmd_ready    (bke_mnt_cmd_ready),
      .mnt_bke_cmd          (mnt_bke_cmd),
      .mnt_bke_ref_req      (mnt_bke_ref_req),
      .mnt_bke_ref_urgent   (mnt_bke_ref_urgent),
      .mnt_bke_rfm_req      (mnt_bke_rfm_req),
      .mnt_bke_refab_req    (mnt_bke_refab_req),
      .mnt_bke_close_all    (mnt_bke_close_all),
      .mnt_bke_hold         (mnt_bke_hold),
      .bke_mnt_refpb_done   (bke_mnt_refpb_done),
      .bke_mnt_refpb_bank   (bke_mnt_refpb_bank),
      .bke_mnt_refab_done   (bke_mnt_refab_done),
      .bke_mnt_rfm_done     (bke_mnt_rfm_done),
      .bke_mnt_rfm_bank     (bke_mnt_rfm_bank),
      .bke_mnt_act          (bke_mnt_act),
      .bke_mnt_act_bank     (bke_mnt_act_bank),
      .bke_mnt_idle         (bke_mnt_idle),
      .bke_mnt_bank_qempty  (bke_mnt_bank_qempty),
      .bke_mnt_bank_open    (bke_mnt_bank_open),
      .bke_crg_act          (bke_crg_act),
      .bke_crg_rd_line      (bke_crg_rd_line),
      .bke_crg_wr_line      (bke_crg_wr_line)
  );

  lbn_datapath #(
      .ECC_EN(ECC_EN)
  ) u_datapath (
      .clk                  (clk),
      .rst_n                (rst_n),
      .grp_chn_timing       (grp_chn_timing),
      .grp_chn_cfg          (grp_chn_cfg),
      .up_rdata_valid       (up_rdata_valid),
      .up_rdata_ready       (up_rdata_ready),
      .up_rdata             (up_rdata),
      .dfi_wrdata_en        (dfi_wrdata_en),
      .dfi_wrdata           (dfi_wrdata),
      .dfi_wrdata_ecc       (dfi_wrdata_ecc),
      .dfi_wrdata_mask      (dfi_wrdata_mask),
      .dfi_rddata_en        (dfi_rddata_en),
      .dfi_rddata_valid     (dfi_rddata_valid),
      .dfi_rddata           (dfi_rddata),
      .dfi_rddata_ecc       (dfi_rddata_ecc),
      .ing_dp_wr_valid      (ing_dp_wr_valid),
      .dp_ing_wr_ready      (dp_ing_wr_ready),
      .ing_dp_wr_line       (ing_dp_wr_line),
      .ing_dp_wr_beat       (ing_dp_wr_beat),
      .ing_dp_wr_data       (ing_dp_wr_data),
      .ing_dp_wr_mask       (ing_dp_wr_mask),
      .ing_dp_wr_merge      (ing_dp_wr_merge),
      .ing_dp_fwd_valid     (ing_dp_fwd_valid),
      .dp_ing_fwd_ready     (dp_ing_fwd_ready),
      .ing_dp_fwd           (ing_dp_fwd),
      .dp_ing_tag_free_valid(dp_ing_tag_free_valid),
      .dp_ing_tag_free      (dp_ing_tag_free),
      .dp_ing_unpin_valid   (dp_ing_unpin_valid),
      .dp_ing_unpin_line    (dp_ing_unpin_line),
      .dp_ing_drained_valid (dp_ing_drained_valid),
      .dp_ing_drained_line  (dp_ing_drained_line),
      .dp_ing_scrub_valid   (dp_ing_scrub_valid),
      .ing_dp_scrub_ready   (ing_dp_scrub_ready),
      .dp_ing_scrub_addr    (dp_ing_scrub_addr),
      .bke_dp_wr_start_valid(bke_dp_wr_start_valid),
      .bke_dp_wr_start_line (bke_dp_wr_start_line),
      .bke_dp_wr_start_zero (bke_dp_wr_start_zero),
      .bke_dp_rd_start_valid(bke_dp_rd_start_valid),
      .bke_dp_rd_start      (bke_dp_rd_start),
      .dp_bke_rmw_done_valid(dp_bke_rmw_done_valid),
      .dp_bke_rmw_done_bank (dp_bke_rmw_done_bank),
      .dp_bke_rd_block      (dp_bke_rd_block),
      .dp_mnt_scrub_valid   (dp_mnt_scrub_valid),
      .mnt_dp_scrub_ready   (mnt_dp_scrub_ready),
      .dp_mnt_scrub_addr    (dp_mnt_scrub_addr),
      .mnt_dp_scrub_hold    (mnt_dp_scrub_hold),
      .crg_dp_scrub_load    (crg_dp_scrub_load),
      .crg_dp_scrub_addr    (crg_dp_scrub_addr),
      .dp_crg_scrub_next    (dp_crg_scrub_next),
      .dp_mnt_busy          (dp_mnt_busy),
      .mnt_dp_rd_restart    (mnt_dp_rd_restart),
      .dp_crg_ecc_sbe       (dp_crg_ecc_sbe),
      .dp_crg_ecc_dbe       (dp_crg_ecc_dbe),
      .dp_crg_ecc_addr      (dp_crg_ecc_addr),
      .dp_crg_scrub_fix     (dp_crg_scrub_fix),
      .dp_crg_rd_fault      (dp_crg_rd_fault),
      .dp_crg_rd_beat       (dp_crg_rd_beat),
      .dp_crg_wr_beat       (dp_crg_wr_beat)
  );

  lbn_maint #(
      .ECC_EN(ECC_EN),
      .RFM_EN(RFM_EN)
  ) u_maint (
      .clk                (clk),
      .rst_n              (rst_n),
      .grp_chn_timing     (grp_chn_timing),
      .grp_chn_cfg        (grp_chn_cfg),
      .grp_chn_fill_rows  (grp_chn_fill_rows),
      .grp_chn_tset_req   (grp_chn_tset_req),
      .grp_chn_tset_load  (grp_chn_tset_load),
      .grp_chn_tset_switch(grp_chn_tset_switch),
      .grp_chn_clk_ready  (grp_chn_clk_ready),
      .chn_grp_tset_ack   (chn_grp_tset_ack),
      .grp_chn_pwr_req    (grp_chn_pwr_req),
      .chn_grp_pwr_state  (chn_grp_pwr_state),
      .dfi_reset_n        (dfi_reset_n),
      .dfi_init_start     (dfi_init_start),
      .dfi_init_complete  (dfi_init_complete),
      .dfi_phymstr_req    (dfi_phymstr_req),
      .dfi_phymstr_ack    (dfi_phymstr_ack),
      .dfi_temp_rate      (dfi_temp_rate),
      .up_init_busy       (up_init_busy),
      .up_req_valid       (up_req_valid),
      .ing_mnt_busy       (ing_mnt_busy),
      .mnt_ing_busy       (mnt_ing_busy),
      .txq_mnt_empty      (txq_mnt_empty),
      .txq_bke_pend_hit   (txq_bke_pend_hit),
      .txq_bke_pend_miss  (txq_bke_pend_miss),
      .mnt_txq_stop       (mnt_txq_stop),
      .dp_mnt_scrub_valid (dp_mnt_scrub_valid),
      .mnt_dp_scrub_ready (mnt_dp_scrub_ready),
      .dp_mnt_scrub_addr  (dp_mnt_scrub_addr),
      .mnt_dp_scrub_hold  (mnt_dp_scrub_hold),
      .dp_mnt_busy        (dp_mnt_busy),
      .mnt_dp_rd_restart  (mnt_dp_rd_restart),
      .mnt_bke_adm_valid  (mnt_bke_adm_valid),
      .bke_mnt_adm_ready  (bke_mnt_adm_ready),
      .mnt_bke_adm        (mnt_bke_adm),
      .mnt_bke_cmd_valid  (mnt_bke_cmd_valid),
      .bke_mnt_cmd_ready  (bke_mnt_cmd_ready),
      .mnt_bke_cmd        (mnt_bke_cmd),
      .mnt_bke_ref_req    (mnt_bke_ref_req),
      .mnt_bke_ref_urgent (mnt_bke_ref_urgent),
      .mnt_bke_rfm_req    (mnt_bke_rfm_req),
      .mnt_bke_refab_req  (mnt_bke_refab_req),
      .mnt_bke_close_all  (mnt_bke_close_all),
      .mnt_bke_hold       (mnt_bke_hold),
      .bke_mnt_refpb_done (bke_mnt_refpb_done),
      .bke_mnt_refpb_bank (bke_mnt_refpb_bank),
      .bke_mnt_refab_done (bke_mnt_refab_done),
      .bke_mnt_rfm_done   (bke_mnt_rfm_done),
      .bke_mnt_rfm_bank   (bke_mnt_rfm_bank),
      .bke_mnt_act        (bke_mnt_act),
      .bke_mnt_act_bank   (bke_mnt_act_bank),
      .bke_mnt_idle       (bke_mnt_idle),
      .bke_mnt_bank_qempty(bke_mnt_bank_qempty),
      .bke_mnt_bank_open  (bke_mnt_bank_open)
  );

  // event bundle for the channel registers
  always_comb begin
    chn_crg_evt              = '0;
    chn_crg_evt.act          = bke_crg_act;
    chn_crg_evt.rd_line      = bke_crg_rd_line;
    chn_crg_evt.wr_line      = bke_crg_wr_line;
    chn_crg_evt.rd_beat_busy = dp_crg_rd_beat;
    chn_crg_evt.wr_beat_busy = dp_crg_wr_beat;
    chn_crg_evt.ref_pb       = bke_mnt_refpb_done;
    chn_crg_evt.ref_ab       = bke_mnt_refab_done;
    chn_crg_evt.rfm          = bke_mnt_rfm_done;
    chn_crg_evt.ecc_sbe      = dp_crg_ecc_sbe;
    chn_crg_evt.ecc_dbe      = dp_crg_ecc_dbe;
    chn_crg_evt.ecc_addr     = dp_crg_ecc_addr;
    chn_crg_evt.scrub_fix    = dp_crg_scrub_fix;
    chn_crg_evt.rd_fault     = dp_crg_rd_fault;
    chn_crg_evt.proto_err    = ing_crg_proto_err;
    chn_crg_evt.proto_tag    = ing_crg_proto_tag;
    chn_crg_evt.rq_count     = txq_crg_rq_count;
    chn_crg_evt.wq_count     = txq_crg_wq_count;
  end

  lbn_chan_regs #(
      .ECC_EN     (ECC_EN),
      .COUNTERS_EN(COUNTERS_EN)
  ) u_chan_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .chn_crg_evt      (chn_crg_evt),
      .grp_chn_reg_valid(grp_chn_reg_valid),
      .grp_chn_reg_write(grp_chn_reg_write),
      .grp_chn_reg_addr (grp_chn_reg_addr),
      .grp_chn_reg_wdata(grp_chn_reg_wdata),
      .chn_grp_reg_rdata(chn_grp_reg_rdata),
      .chn_grp_irq      (chn_grp_irq),
      .crg_dp_scrub_load(crg_dp_scrub_load),
      .crg_dp_scrub_addr(crg_dp_scrub_addr),
      .dp_crg_scrub_next(dp_crg_scrub_next)
  );

endmodule
