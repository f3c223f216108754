module lbn_read_capture_chk
  import lbn_pkg::*;
#(
    parameter bit ECC_EN = 1'b1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   bke_dp_rd_start_valid,
    input rd_issue_t              bke_dp_rd_start,
    input logic                   dfi_rddata_valid,
    input logic                   issued_in_ready,
    input logic                   head_valid,
    input logic                   head_pop,
    input logic                   issued_empty,
    input logic                   dp_bke_rd_block,
    input logic                   done_valid,
    input logic                   buffer_write_valid,
    input logic                   merge_write_valid,
    input logic                   merge_mask_read_valid,
    input logic      [WB_IDX_W:0] merge_mask_read_address,
    input logic      [WB_IDX_W:0] merge_write_address,
    input logic                   buffer_write_soon,
    input logic                   dp_bke_rmw_done_valid,
    input logic                   dp_crg_rd_fault,
    input logic                   dp_crg_ecc_dbe,
    input logic                   capture_busy,
    input logic                   running,
    input logic                   offset_valid,
    input logic                   probe,
    input logic                   settle,
    input logic                   stray_idle,
    input logic                   stray_early,
    input logic                   overdue,
    input logic                   missing,
    input logic                   merge_write_poisoned,
    input logic                   mnt_dp_rd_restart
);

  // The block without its same-cycle term, which a line start raises by itself while the
  // return offset is unknown.
  logic block_state;
  logic block_seen_q;

  assign block_state = !running || probe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_seen_q <= 1'b0;
    end else begin
      block_seen_q <= block_state;
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // known values
  control_known_a :
  assert property (!$isunknown(
      {
        bke_dp_rd_start_valid,
        dfi_rddata_valid,
        head_valid,
        head_pop,
        dp_bke_rd_block,
        done_valid,
        buffer_write_valid,
        merge_write_valid,
        dp_bke_rmw_done_valid,
        dp_crg_rd_fault,
        capture_busy
      }
  ));

  start_known_a :
  assert property (bke_dp_rd_start_valid |-> !$isunknown(bke_dp_rd_start));

  // issued-read fifo
  issued_no_overflow_a :
  assert property (bke_dp_rd_start_valid |-> issued_in_ready);

  issued_no_underflow_a :
  assert property (head_pop |-> head_valid);

  // Lines start at least two cycles apart, and only reads, rmw reads and scrub reads return data.
  start_spacing_a :
  assert property (bke_dp_rd_start_valid |=> !bke_dp_rd_start_valid);

  start_kind_a :
  assert property (bke_dp_rd_start_valid |-> bke_dp_rd_start.kind == TXN_READ
      || (ECC_EN && bke_dp_rd_start.kind inside {TXN_RMW, TXN_SCRUB}));

  // A line decided in the cycle before the block rose still starts in its first cycle.
  blocked_start_a :
  assert property (block_state && block_seen_q |-> !bke_dp_rd_start_valid);

  // Until the return offset is known a line starts only with nothing else outstanding.
  probe_alone_a :
  assert property (running && !offset_valid && bke_dp_rd_start_valid |-> issued_empty && !probe);

  settle_head_a :
  assert property (settle |-> head_valid && probe);

  cov_probe_beat :
  cover property (running && probe && dfi_rddata_valid);

  cov_settle_stray :
  cover property (running && settle && dfi_rddata_valid);

  // one write per cycle from the read data register
  single_write_a :
  assert property (!(buffer_write_valid && merge_write_valid));

  // Both arrival-cycle writes were announced the cycle before, the merge with its mask read.
  merge_announced_a :
  assert property (merge_write_valid |-> $past(
      merge_mask_read_valid
  ) && $past(
      merge_mask_read_address
  ) == merge_write_address);

  buffer_announced_a :
  assert property (buffer_write_valid |-> $past(buffer_write_soon));

  if (!ECC_EN) begin : g_no_ecc
    no_merge_a :
    assert property (!merge_write_valid && !dp_bke_rmw_done_valid);
  end

  // recovery ends with the fifo empty and is logged once
  fault_log_a :
  assert property (dp_crg_rd_fault |-> !block_state && $past(!running) && $past(issued_empty));

  busy_a :
  assert property (!issued_empty || dp_bke_rd_block |-> capture_busy);

  // read fault causes
  cov_fault_timeout :
  cover property (running && overdue && !dfi_rddata_valid);

  cov_fault_late_beat :
  cover property (running && overdue && dfi_rddata_valid);

  cov_fault_early_beat :
  cover property (running && stray_early);

  cov_fault_stray :
  cover property (running && stray_idle);

  cov_fault_missing_beat :
  cover property (running && missing);

  // ecc results
  cov_double_bit :
  cover property (dp_crg_ecc_dbe);

  if (ECC_EN) begin : g_rmw_poison
    cov_rmw_poison :
    cover property (merge_write_poisoned);
  end

  // A training window or timing-set update restarts the offset measurement, and the channel
  // raises its acknowledge only with no read outstanding.
  restart_without_reads_a :
  assert property (mnt_dp_rd_restart |-> issued_empty && !probe && !settle && !bke_dp_rd_start_valid);

  restart_forgets_offset_a :
  assert property (mnt_dp_rd_restart |=> !offset_valid);

  cov_restart_after_offset :
  cover property (offset_valid && mnt_dp_rd_restart);

endmodule

bind lbn_read_capture lbn_read_capture_chk #(
    .ECC_EN(ECC_EN)
) read_capture_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .bke_dp_rd_start_valid  (bke_dp_rd_start_valid),
    .bke_dp_rd_start        (bke_dp_rd_start),
    .dfi_rddata_valid       (dfi_rddata_valid),
    .issued_in_ready        (issued_in_ready),
    .head_valid             (head_valid),
    .head_pop               (head_pop),
    .issued_empty           (issued_empty),
    .dp_bke_rd_block        (dp_bke_rd_block),
    .done_valid             (done_valid),
    .buffer_write_valid     (buffer_write_valid),
    .merge_write_valid      (merge_write_valid),
    .merge_mask_read_valid  (merge_mask_read_valid),
    .merge_mask_read_address(merge_mask_read_address),
    .merge_write_address    (merge_write_address),
    .buffer_write_soon      (buffer_write_soon),
    .dp_bke_rmw_done_valid  (dp_bke_rmw_done_valid),
    .dp_crg_rd_fault        (dp_crg_rd_fault),
    .dp_crg_ecc_dbe         (dp_crg_ecc_dbe),
    .capture_busy           (capture_busy),
    .running                (running),
    .offset_valid           (offset_valid_q),
    .probe                  (probe_q),
    .settle                 (settle_q),
    .stray_idle             (stray_idle),
    .stray_early            (stray_early),
    .overdue                (overdue),
    .missing                (missing),
    .merge_write_poisoned   (merge_write_valid && |merge_write_poison),
    .mnt_dp_rd_restart      (mnt_dp_rd_restart)
);
