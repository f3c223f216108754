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

    input logic                     gts_dfi_init_start,
    input freq_t                    gts_dfi_frequency,
    input logic  [NUM_CHANNELS-1:0] dfi_init_complete,

    input logic  gts_clk_req,
    input freq_t gts_clk_req_freq,
    input freq_t clk_freq,
    input logic  ack_sync
);

  default clocking @(posedge clk);
  endclocking

  // what the group has seen of the channels, the PHYs and the clock source
  logic acks_seen_q;
  logic accepted_q;
  logic ack_low_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acks_seen_q    <= 1'b0;
      accepted_q     <= 1'b0;
      ack_low_seen_q <= 1'b0;
    end else begin
      acks_seen_q    <= grp_chn_tset_req && (acks_seen_q || &chn_grp_tset_ack);
      accepted_q     <= gts_dfi_init_start && (accepted_q || ~|dfi_init_complete);
      ack_low_seen_q <= ack_low_seen_q || !ack_sync;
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

  clk_req_after_ack_low_a :
  assert property ($rose(gts_clk_req) |-> ack_low_seen_q);

  // four-phase clock handshake
  clk_req_held_until_ack_a :
  assert property ($fell(gts_clk_req) |-> $past(ack_sync));

  clk_req_rise_with_ack_low_a :
  assert property ($rose(gts_clk_req) |-> $past(!ack_sync));

  clk_req_freq_stable_a :
  assert property (gts_clk_req && $past(gts_clk_req) |-> $stable(gts_clk_req_freq));

  clk_ready_stays_a :
  assert property (grp_chn_clk_ready |=> grp_chn_clk_ready);

  // dfi frequency handshake
  dfi_frequency_stable_a :
  assert property (gts_dfi_init_start && $past(gts_dfi_init_start) |-> $stable(gts_dfi_frequency));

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
  switch_clock_c :
  cover property ($rose(gts_clk_req) && grp_chn_clk_ready);

  switch_clock_retry_c :
  cover property (gts_clk_req && ack_sync && clk_freq != gts_clk_req_freq && grp_chn_clk_ready);

  post_reset_clock_retry_c :
  cover property (gts_clk_req && ack_sync && clk_freq != gts_clk_req_freq && !grp_chn_clk_ready);

  refused_c :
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
    .gts_dfi_init_start (gts_dfi_init_start),
    .gts_dfi_frequency  (gts_dfi_frequency),
    .dfi_init_complete  (dfi_init_complete),
    .gts_clk_req        (gts_clk_req),
    .gts_clk_req_freq   (gts_clk_req_freq),
    .clk_freq           (clk_freq),
    .ack_sync           (ack_sync)
);
