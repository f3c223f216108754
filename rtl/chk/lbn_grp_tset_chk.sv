module lbn_grp_tset_chk
  import lbn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input timing_t                    grp_chn_timing,
    input logic                       grp_chn_tset_req,
    input logic                       grp_chn_tset_switch,
    input logic                       grp_chn_tset_load,
    input logic                       grp_chn_clk_ready,
    input logic    [NUM_CHANNELS-1:0] chn_grp_tset_ack,
    input logic                       gts_grg_busy,
    input freq_t                      gts_grg_clk_freq,

    input logic                     gts_dfi_init_start,
    input freq_t                    gts_dfi_frequency,
    input logic  [NUM_CHANNELS-1:0] dfi_init_complete,

    input logic  gts_clk_req,
    input freq_t gts_clk_req_freq,
    input logic  ack_sync,
    input freq_t freq_sync
);

  localparam int unsigned QuietCycles = 32;
  localparam int unsigned SettleCycles = 3;

  default clocking @(posedge clk);
  endclocking

  // cycles since the reset and since the last change of dfi_init_start
  localparam int unsigned ResetCountW = $clog2(QuietCycles + 1);
  localparam int unsigned SettleW = $clog2(SettleCycles + 1);

  logic [ResetCountW-1:0] reset_cycles_q;
  logic [    SettleW-1:0] settle_q;
  logic                   init_start_past_q;
  logic                   init_start_change;
  logic                   settled;

  assign init_start_change = gts_dfi_init_start != init_start_past_q;
  assign settled = !init_start_change && settle_q == SettleW'(SettleCycles);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_cycles_q    <= '0;
      settle_q          <= '0;
      init_start_past_q <= 1'b0;
    end else begin
      init_start_past_q <= gts_dfi_init_start;
      if (reset_cycles_q != ResetCountW'(QuietCycles)) reset_cycles_q <= reset_cycles_q + 1'b1;
      if (init_start_change) settle_q <= SettleW'(1);
      else if (!settled) settle_q <= settle_q + 1'b1;
    end
  end

  // What the group may have seen of the channels, the PHYs and the clock source. A PHY answer
  // counts only from the third cycle after a change of dfi_init_start.
  logic acks_seen_q;
  logic accepted_q;
  logic unaccepted_q;
  logic locked_q;
  logic match_seen_q;
  freq_t freq_past_q;
  freq_t dfi_frequency_past_q;
  logic dfi_return;
  logic [2:0] ack_past_q;

  assign dfi_return = gts_dfi_init_start && init_start_past_q
      && gts_dfi_frequency != dfi_frequency_past_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acks_seen_q          <= 1'b0;
      accepted_q           <= 1'b0;
      unaccepted_q         <= 1'b0;
      locked_q             <= 1'b0;
      match_seen_q         <= 1'b0;
      ack_past_q           <= '1;
      freq_past_q          <= FREQ_DEFAULT;
      dfi_frequency_past_q <= FREQ_DEFAULT;
    end else begin
      acks_seen_q <= grp_chn_tset_req && (acks_seen_q || &chn_grp_tset_ack);
      accepted_q <= gts_dfi_init_start && (accepted_q || (settled && ~|dfi_init_complete));
      unaccepted_q <= gts_dfi_init_start && settled && |dfi_init_complete;
      locked_q <= !gts_dfi_init_start && (locked_q || (settled && &dfi_init_complete));
      match_seen_q <= match_seen_q || (gts_clk_req && ack_sync && freq_sync == freq_past_q
          && freq_sync == gts_clk_req_freq);
      ack_past_q <= {ack_past_q[1:0], ack_sync};
      freq_past_q <= freq_sync;
      dfi_frequency_past_q <= gts_dfi_frequency;
    end
  end

  default disable iff (!rst_n); control_known_a :
  assert property (!$isunknown(
      {
        grp_chn_tset_req,
        grp_chn_tset_switch,
        grp_chn_tset_load,
        grp_chn_clk_ready,
        gts_dfi_init_start,
        gts_dfi_frequency,
        gts_clk_req,
        gts_clk_req_freq
      }
  ));

  // a clock change only with every channel in self-refresh and every PHY waiting for it,
  // or in the post-reset handshake
  clk_req_rise_allowed_a :
  assert property ($rose(
      gts_clk_req
  ) |-> !grp_chn_clk_ready ||
      (grp_chn_tset_req && grp_chn_tset_switch && acks_seen_q && accepted_q));

  switch_load_after_accept_a :
  assert property (grp_chn_tset_load && grp_chn_tset_switch |-> accepted_q);

  // four-phase clock handshake
  clk_req_after_ack_quiet_a :
  assert property ($rose(gts_clk_req) |-> ack_past_q == 3'b000);

  clk_req_quiet_after_reset_a :
  assert property (gts_clk_req |-> reset_cycles_q == ResetCountW'(QuietCycles));

  clk_req_held_until_ack_a :
  assert property ($fell(gts_clk_req) |-> $past(ack_sync && freq_sync == freq_past_q));

  clk_req_falls_at_ack_a :
  assert property (gts_clk_req && ack_sync && freq_sync == freq_past_q |=> !gts_clk_req);

  clk_req_freq_stable_a :
  assert property (gts_clk_req && $past(gts_clk_req) |-> $stable(gts_clk_req_freq));

  clk_freq_taken_at_ack_a :
  assert property ($fell(gts_clk_req) |-> gts_grg_clk_freq == $past(freq_sync));

  clk_freq_changes_at_ack_a :
  assert property (!$stable(gts_grg_clk_freq) |-> $fell(gts_clk_req));

  clk_ready_after_match_a :
  assert property ($rose(grp_chn_clk_ready) |-> match_seen_q && $past(!ack_sync));

  clk_ready_stays_a :
  assert property (grp_chn_clk_ready |=> grp_chn_clk_ready);

  // dfi frequency handshake
  init_start_falls_at_match_a :
  assert property ($fell(
      gts_clk_req
  ) && grp_chn_clk_ready |-> gts_dfi_init_start == (gts_grg_clk_freq != gts_clk_req_freq));

  dfi_frequency_returns_first_a :
  assert property (dfi_return |->
      gts_dfi_frequency == gts_clk_req_freq && !gts_clk_req ##1 !gts_dfi_init_start);

  refusal_order_a :
  assert property ($fell(gts_dfi_init_start) |-> $past(gts_clk_req || dfi_return));

  refusal_after_settled_answer_a :
  assert property (dfi_return |-> $past(unaccepted_q));

  release_after_lock_a :
  assert property ($fell(grp_chn_tset_req) && grp_chn_tset_switch |-> locked_q);

  init_start_in_switch_a :
  assert property (gts_dfi_init_start |-> grp_chn_tset_req && grp_chn_tset_switch);

  // channel side of the apply
  timing_changes_at_load_a :
  assert property (!$stable(grp_chn_timing) |-> grp_chn_tset_load);

  load_after_acks_a :
  assert property (grp_chn_tset_load |-> grp_chn_tset_req && acks_seen_q);

  load_one_cycle_a :
  assert property (grp_chn_tset_load |=> !grp_chn_tset_load);

  switch_stable_a :
  assert property (grp_chn_tset_req && $past(grp_chn_tset_req) |-> $stable(grp_chn_tset_switch));

  request_while_busy_a :
  assert property (grp_chn_tset_req |-> gts_grg_busy);

  // coverage
  cov_switch_clock_request :
  cover property ($rose(gts_clk_req) && grp_chn_clk_ready);

  cov_switch_clock_retry :
  cover property (gts_clk_req && ack_sync && freq_sync != gts_clk_req_freq && grp_chn_clk_ready);

  cov_post_reset_clock_retry :
  cover property (gts_clk_req && ack_sync && freq_sync != gts_clk_req_freq && !grp_chn_clk_ready);

  cov_switch_dfi_refused :
  cover property ($fell(gts_dfi_init_start) && !accepted_q);

endmodule

bind lbn_grp_tset lbn_grp_tset_chk u_grp_tset_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .grp_chn_timing     (grp_chn_timing),
    .grp_chn_tset_req   (grp_chn_tset_req),
    .grp_chn_tset_switch(grp_chn_tset_switch),
    .grp_chn_tset_load  (grp_chn_tset_load),
    .grp_chn_clk_ready  (grp_chn_clk_ready),
    .chn_grp_tset_ack   (chn_grp_tset_ack),
    .gts_grg_busy       (gts_grg_busy),
    .gts_grg_clk_freq   (gts_grg_clk_freq),
    .gts_dfi_init_start (gts_dfi_init_start),
    .gts_dfi_frequency  (gts_dfi_frequency),
    .dfi_init_complete  (dfi_init_complete),
    .gts_clk_req        (gts_clk_req),
    .gts_clk_req_freq   (gts_clk_req_freq),
    .ack_sync           (ack_sync),
    .freq_sync          (freq_sync)
);
