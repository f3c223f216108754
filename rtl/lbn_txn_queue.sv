module lbn_txn_queue
  import lbn_pkg::*;
#(
    parameter bit ECC_EN = 1'b1,
    parameter bit GUARD_EN = 1'b1,
    parameter int unsigned ROW_SIG_W = 2
) (
    input logic clk,
    input logic rst_n,
    input ctrl_cfg_t grp_chn_cfg,
    input line_addr_t ing_txq_lookup_s1,
    input logic ing_txq_lookup_write_s1,
    output logic [RQ_DEPTH-1:0] txq_ing_rd_match_s1,
    output logic [WQ_DEPTH-1:0] txq_ing_wr_match_s1,
    output logic txq_ing_wr_dep_valid_s1,
    output wbidx_t txq_ing_wr_dep_idx_s1,
    output logic txq_ing_wr_full_s1,
    output logic txq_ing_wr_granted_s1,
    output logic txq_ing_rd_space,
    output logic txq_ing_rd_free,
    input logic ing_txq_ins_valid_s1,
    input txq_ins_t ing_txq_ins_s1,
    input logic ing_txq_fill_set_valid,
    input wbidx_t ing_txq_fill_set_idx,
    input logic ing_txq_fill_done_valid,
    input wbidx_t ing_txq_fill_done_idx,
    input logic ing_txq_fill_done_full,
    output logic txq_bke_push_valid,
    output bq_entry_t txq_bke_push,
    output logic [NUM_BANKS-1:0] txq_bke_pend_hit,
    output logic [NUM_BANKS-1:0] txq_bke_pend_miss,
    input logic [NUM_BANKS-1:0] bke_txq_bank_empty,
    input logic [NUM_BANKS-1:0] bke_txq_bank_full,
    input logic [NUM_BANKS-1:0] bke_txq_tail_clear,
    input logic [NUM_BANKS-1:0] bke_txq_bank_block,
    input logic mnt_txq_stop,
    output logic [5:0] txq_crg_rq_count,
    output logic [5:0] txq_crg_wq_count,
    output logic txq_mnt_empty
);

  // read payload kept out of the entry flops
  typedef struct packed {
    tag_t   tag;
    logic   link_valid;
    wbidx_t link_idx;
    logic   critical;
  } read_payload_t;

  read_payload_t insert_payload;
  read_payload_t push_payload;
  logic          push_write;
  row_t          push_row;
  bank_t         push_bank;
  lcol_t         push_col;
  wbidx_t        push_wr_line;
  logic          push_full;
  logic          insert_unused;
  logic          config_unused;

  assign insert_payload = '{
          tag: ing_txq_ins_s1.tag,
          link_valid: ing_txq_ins_s1.link_valid,
          link_idx: ing_txq_ins_s1.link_idx,
          critical: ing_txq_ins_s1.critical
      };

  // the write tag and the scrub bit are not needed past the ingress
  assign insert_unused = ^{ing_txq_ins_s1.scrub, ing_txq_ins_s1.write && |ing_txq_ins_s1.tag};

  assign config_unused = ^grp_chn_cfg;

  lbn_txq_core #(
      .RQ_DEPTH (RQ_DEPTH),
      .WQ_DEPTH (WQ_DEPTH),
      .NUM_BANKS(NUM_BANKS),
      .ROW_W    (ROW_W),
      .COL_W    (LCOL_W),
      .SIG_W    (ROW_SIG_W),
      .PAYLOAD_W($bits(read_payload_t)),
      .GUARD_EN (GUARD_EN)
  ) u_core (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg_wq_high_mark        (grp_chn_cfg.wq_high_mark),
      .cfg_wq_low_mark         (grp_chn_cfg.wq_low_mark),
      .cfg_wq_age_max          (grp_chn_cfg.wq_age_max),
      .cfg_drain_max           (grp_chn_cfg.drain_max),
      .cfg_streak_max          (grp_chn_cfg.streak_max),
      .cfg_qos_en              (grp_chn_cfg.qos_en),
      .cfg_qos_run_max         (grp_chn_cfg.qos_run_max),
      .ing_txq_lookup_row_s1   (ing_txq_lookup_s1.row),
      .ing_txq_lookup_bank_s1  (ing_txq_lookup_s1.bank),
      .ing_txq_lookup_col_s1   (ing_txq_lookup_s1.col),
      .ing_txq_lookup_write_s1 (ing_txq_lookup_write_s1),
      .txq_ing_rd_match_s1     (txq_ing_rd_match_s1),
      .txq_ing_wr_match_s1     (txq_ing_wr_match_s1),
      .txq_ing_wr_dep_valid_s1 (txq_ing_wr_dep_valid_s1),
      .txq_ing_wr_dep_idx_s1   (txq_ing_wr_dep_idx_s1),
      .txq_ing_wr_full_s1      (txq_ing_wr_full_s1),
      .txq_ing_wr_granted_s1   (txq_ing_wr_granted_s1),
      .txq_ing_rd_space        (txq_ing_rd_space),
      .txq_ing_rd_free         (txq_ing_rd_free),
      .ing_txq_ins_valid_s1    (ing_txq_ins_valid_s1),
      .ing_txq_ins_write_s1    (ing_txq_ins_s1.write),
      .ing_txq_ins_critical_s1 (ing_txq_ins_s1.critical),
      .ing_txq_ins_row_s1      (ing_txq_ins_s1.addr.row),
      .ing_txq_ins_bank_s1     (ing_txq_ins_s1.addr.bank),
      .ing_txq_ins_col_s1      (ing_txq_ins_s1.addr.col),
      .ing_txq_ins_wr_line_s1  (ing_txq_ins_s1.wr_line),
      .ing_txq_ins_dep_valid_s1(ing_txq_ins_s1.dep_valid),
      .ing_txq_ins_dep_idx_s1  (ing_txq_ins_s1.dep_idx),
      .ing_txq_ins_payload_s1  (insert_payload),
      .ing_txq_fill_set_valid  (ing_txq_fill_set_valid),
      .ing_txq_fill_set_idx    (ing_txq_fill_set_idx),
      .ing_txq_fill_done_valid (ing_txq_fill_done_valid),
      .ing_txq_fill_done_idx   (ing_txq_fill_done_idx),
      .ing_txq_fill_done_full  (ing_txq_fill_done_full),
      .txq_bke_push_valid      (txq_bke_push_valid),
      .txq_bke_push_write      (push_write),
      .txq_bke_push_row        (push_row),
      .txq_bke_push_bank       (push_bank),
      .txq_bke_push_col        (push_col),
      .txq_bke_push_wr_line    (push_wr_line),
      .txq_bke_push_full       (push_full),
      .txq_bke_push_payload    (push_payload),
      .txq_bke_pend_hit        (txq_bke_pend_hit),
      .txq_bke_pend_miss       (txq_bke_pend_miss),
      .bke_txq_bank_empty      (bke_txq_bank_empty),
      .bke_txq_bank_full       (bke_txq_bank_full),
      .bke_txq_tail_clear      (bke_txq_tail_clear),
      .bke_txq_bank_block      (bke_txq_bank_block),
      .mnt_txq_stop            (mnt_txq_stop),
      .txq_crg_rq_count        (txq_crg_rq_count),
      .txq_crg_wq_count        (txq_crg_wq_count),
      .txq_mnt_empty           (txq_mnt_empty)
  );

  // bank queue entry
  always_comb begin
    txq_bke_push.addr = '{row: push_row, bank: push_bank, col: push_col};
    if (push_write) begin
      txq_bke_push.kind       = ECC_EN && !push_full ? TXN_RMW : TXN_WRITE;
      txq_bke_push.tag        = '0;
      txq_bke_push.wr_line    = push_wr_line;
      txq_bke_push.link_valid = 1'b0;
      txq_bke_push.link_idx   = '0;
      txq_bke_push.critical   = 1'b0;
    end else begin
      txq_bke_push.kind       = TXN_READ;
      txq_bke_push.tag        = push_payload.tag;
      txq_bke_push.wr_line    = '0;
      txq_bke_push.link_valid = push_payload.link_valid;
      txq_bke_push.link_idx   = push_payload.link_idx;
      txq_bke_push.critical   = push_payload.critical;
    end
  end

endmodule
