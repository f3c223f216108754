module lbn_bank_engine_chk
  import lbn_pkg::*;
#(
    parameter bit RFM_EN = 1'b1
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           txq_bke_push_valid,
    input bq_entry_t                      txq_bke_push,
    input logic      [NUM_BANKS-1:0]      bke_txq_bank_full,
    input logic      [NUM_BANKS-1:0]      bke_txq_bank_empty,
    input logic      [NUM_BANKS-1:0]      bke_txq_tail_clear,
    input logic      [NUM_BANKS-1:0]      bke_txq_bank_block,
    input logic                           mnt_bke_adm_valid,
    input logic                           bke_mnt_adm_ready,
    input bq_entry_t                      mnt_bke_adm,
    input logic      [NUM_BANKS-1:0]      mnt_bke_ref_urgent,
    input logic      [NUM_BANKS-1:0]      mnt_bke_rfm_req,
    input logic                           mnt_bke_refab_req,
    input logic                           dp_bke_rmw_done_valid,
    input bank_t                          dp_bke_rmw_done_bank,
    input logic                           bke_dp_rd_start_valid,
    input logic                           bke_dp_wr_start_valid,
    input logic      [NUM_BANKS-1:0]      queue_write,
    input logic      [NUM_BANKS-1:0]      queue_pop,
    input logic      [NUM_BANKS-1:0][1:0] queue_count_q,
    input logic      [NUM_BANKS-1:0]      has_head,
    input logic      [NUM_BANKS-1:0]      head_hit,
    input logic      [NUM_BANKS-1:0]      bank_open,
    input logic      [NUM_BANKS-1:0]      rmw_read_done_q,
    input logic      [NUM_BANKS-1:0]      rmw_merge_done_q,
    input logic      [NUM_BANKS-1:0]      act_grant,
    input logic      [NUM_BANKS-1:0]      pre_grant,
    input logic      [NUM_BANKS-1:0]      ref_grant,
    input logic      [NUM_BANKS-1:0]      line_grant
);

  logic [NUM_BANKS-1:0] bank_blocked;

  assign bank_blocked = mnt_bke_ref_urgent | (RFM_EN ? mnt_bke_rfm_req : '0)
      | {NUM_BANKS{mnt_bke_refab_req}};

  logic [NUM_BANKS-1:0] bank_blocked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bank_blocked_q <= '0;
    else bank_blocked_q <= bank_blocked;
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // reset, from the second cycle on because an asynchronous reset held from time
  // zero sees no falling edge and clears the flops only at the first clock edge
  adm_ready_in_reset_a :
  assert property (disable iff (1'b0) !rst_n ##1 !rst_n |-> !bke_mnt_adm_ready);

  // known values
  outputs_known_a :
  assert property (!$isunknown(
      {
        bke_txq_bank_full,
        bke_txq_bank_empty,
        bke_txq_tail_clear,
        bke_mnt_adm_ready,
        bke_dp_rd_start_valid,
        bke_dp_wr_start_valid
      }
  ));

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    // bank queue overflow and underflow
    no_overflow_a :
    assert property (queue_write[bank] |-> queue_count_q[bank] < 2'd2 || queue_pop[bank]);

    no_underflow_a :
    assert property (queue_pop[bank] |-> queue_count_q[bank] != 2'd0);

    count_range_a :
    assert property (queue_count_q[bank] <= 2'(BQ_DEPTH));

    flags_a :
    assert property (bke_txq_bank_full[bank] == (queue_count_q[bank] == 2'(BQ_DEPTH))
                     && bke_txq_bank_empty[bank] == (queue_count_q[bank] == 2'd0));

    // the queues push only into a bank that was not full
    push_not_full_a :
    assert property (txq_bke_push_valid && txq_bke_push.addr.bank == bank_t'(bank)
                     |-> !bke_txq_bank_full[bank]);

    // commands follow the bank state
    act_closed_a :
    assert property (act_grant[bank] |-> !bank_open[bank]);

    pre_open_a :
    assert property (pre_grant[bank] |-> bank_open[bank] && !head_hit[bank]);

    ref_closed_a :
    assert property (ref_grant[bank] |-> !bank_open[bank]);

    line_hit_a :
    assert property (line_grant[bank] |-> head_hit[bank]);

    // a merge completes only an RMW read phase that was issued
    rmw_done_expected_a :
    assert property (dp_bke_rmw_done_valid && dp_bke_rmw_done_bank == bank_t'(bank)
                     |-> has_head[bank] && rmw_read_done_q[bank] && !rmw_merge_done_q[bank]);

    // ACTs stop while a refresh is urgent (DR10 for RFM)
    no_act_when_blocked_a :
    assert property (bank_blocked[bank] |-> !act_grant[bank]);

    block_a :
    assert property (bke_txq_bank_block[bank] == bank_blocked_q[bank]);

    // the tail row is cleared only for an empty bank queue
    tail_clear_empty_a :
    assert property (bke_txq_tail_clear[bank] |-> bke_txq_bank_empty[bank]);
  end

  // admission port
  adm_into_empty_a :
  assert property (mnt_bke_adm_valid && bke_mnt_adm_ready
                   |-> bke_txq_bank_empty[mnt_bke_adm.addr.bank]
                   && !(txq_bke_push_valid && txq_bke_push.addr.bank == mnt_bke_adm.addr.bank));

  // A fill waits on the port until it is taken. A scrub read is withdrawn when the maintenance
  // hold rises, so that no scrub line enters a bank queue during a quiesce.
  adm_stable_a :
  assert property (mnt_bke_adm_valid && !bke_mnt_adm_ready && mnt_bke_adm.kind != TXN_SCRUB
      |=> mnt_bke_adm_valid && $stable(
      mnt_bke_adm
  ));

  adm_scrub_stable_a :
  assert property (mnt_bke_adm_valid && !bke_mnt_adm_ready && mnt_bke_adm.kind == TXN_SCRUB
      |=> !mnt_bke_adm_valid || $stable(
      mnt_bke_adm
  ));

  // one line start and one ACT per cycle
  one_line_a :
  assert property ($onehot0(line_grant));

  one_act_a :
  assert property ($onehot0(act_grant));

  starts_exclusive_a :
  assert property (!(bke_dp_rd_start_valid && bke_dp_wr_start_valid));

endmodule

bind lbn_bank_engine lbn_bank_engine_chk #(
    .RFM_EN(RFM_EN)
) bank_engine_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .txq_bke_push_valid   (txq_bke_push_valid),
    .txq_bke_push         (txq_bke_push),
    .bke_txq_bank_full    (bke_txq_bank_full),
    .bke_txq_bank_empty   (bke_txq_bank_empty),
    .bke_txq_tail_clear   (bke_txq_tail_clear),
    .bke_txq_bank_block   (bke_txq_bank_block),
    .mnt_bke_adm_valid    (mnt_bke_adm_valid),
    .bke_mnt_adm_ready    (bke_mnt_adm_ready),
    .mnt_bke_adm          (mnt_bke_adm),
    .mnt_bke_ref_urgent   (mnt_bke_ref_urgent),
    .mnt_bke_rfm_req      (mnt_bke_rfm_req),
    .mnt_bke_refab_req    (mnt_bke_refab_req),
    .dp_bke_rmw_done_valid(dp_bke_rmw_done_valid),
    .dp_bke_rmw_done_bank (dp_bke_rmw_done_bank),
    .bke_dp_rd_start_valid(bke_dp_rd_start_valid),
    .bke_dp_wr_start_valid(bke_dp_wr_start_valid),
    .queue_write          (queue_write),
    .queue_pop            (queue_pop),
    .queue_count_q        (queue_count_q),
    .has_head             (has_head),
    .head_hit             (head_hit),
    .bank_open            (bank_open),
    .rmw_read_done_q      (rmw_read_done_q),
    .rmw_merge_done_q     (rmw_merge_done_q),
    .act_grant            (act_grant),
    .pre_grant            (pre_grant),
    .ref_grant            (ref_grant),
    .line_grant           (line_grant)
);
