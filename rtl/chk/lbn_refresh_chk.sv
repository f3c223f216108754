module lbn_refresh_chk
  import lbn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input ctrl_cfg_t grp_chn_cfg,
    input logic      running,
    input logic      tick,

    input logic       [NUM_BANKS-1:0][REF_DEBT_W-1:0] debt_q,
    input logic       [NUM_BANKS-1:0]                 refreshed,
    input logic       [NUM_BANKS-1:0]                 due,
    input logic                                       sr_refab_q,
    input logic                                       pwr_ref_sr_exit,
    input logic                                       pwr_ref_restart,
    input logic                                       pwr_ref_freeze,
    input logic                                       ini_ref_run,
    input logic                                       pwr_ref_chan_idle,
    input logic                                       pwr_ref_pay,
    input logic       [NUM_BANKS-1:0]                 mnt_ref_bank_load,
    input logic       [NUM_BANKS-1:0]                 mnt_ref_bank_open,
    input logic       [NUM_BANKS-1:0]                 act_high,
    input logic       [NUM_BANKS-1:0]                 urgent,
    input logic       [NUM_BANKS-1:0]                 rfm_wanted,
    input logic                                       refab_wanted,
    input temp_rate_e                                 rate_q,

    input logic [NUM_BANKS-1:0] ref_bke_req,
    input logic [NUM_BANKS-1:0] ref_bke_urgent,
    input logic [NUM_BANKS-1:0] ref_bke_rfm_req,
    input logic                 ref_bke_refab_req,
    input logic                 bke_ref_refab_done
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  typedef logic signed [REF_DEBT_W-1:0] debt_t;

  logic signed [5:0] postpone;
  logic signed [5:0] pullin;
  logic per_bank;

  assign postpone = 6'(grp_chn_cfg.ref_postpone_max);
  assign pullin   = -6'(grp_chn_cfg.ref_pullin_max);
  assign per_bank = grp_chn_cfg.ref_en && grp_chn_cfg.ref_pb_en;

  control_known_a :
  assert property (!$isunknown(
      {debt_q, ref_bke_req, ref_bke_urgent, ref_bke_rfm_req, ref_bke_refab_req, tick}
  ));

  tick_only_running_a :
  assert property (tick |-> running);

  no_tick_in_self_refresh_a :
  assert property (pwr_ref_freeze |-> !tick);

  // At the exit of a frequency switch the cycle SRX is on the DFI is not
  // counted, and the next cycle ticks and starts the interval again.
  switch_restart_only_at_exit_a :
  assert property (pwr_ref_restart |-> pwr_ref_sr_exit);

  switch_exit_not_counted_a :
  assert property (pwr_ref_restart |=> !running && !tick);

  switch_exit_tick_a :
  assert property (pwr_ref_restart ##2 (ini_ref_run && grp_chn_cfg.ref_en) |-> tick);

  // last cycle's state, kept here because the debt rule and the registered requests
  // compare two cycles
  logic [NUM_BANKS-1:0][REF_DEBT_W-1:0] debt_last_q;
  logic [NUM_BANKS-1:0] due_last_q;
  logic [NUM_BANKS-1:0] refreshed_last_q;
  logic signed [5:0] pullin_last_q;
  logic signed [5:0] postpone_last_q;
  logic per_bank_last_q;
  logic chan_idle_last_q;
  logic pay_last_q;
  logic [NUM_BANKS-1:0] load_last_q;
  logic [NUM_BANKS-1:0] open_last_q;
  logic [NUM_BANKS-1:0] act_high_last_q;
  logic [NUM_BANKS-1:0] rfm_wanted_last_q;
  logic two_urgent_last_q;
  logic refab_wanted_last_q;
  logic sr_refab_last_q;
  logic started_q;
  logic signed [5:0] pullin_lowest_q;
  logic signed [5:0] postpone_highest_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      debt_last_q         <= '0;
      due_last_q          <= '0;
      refreshed_last_q    <= '0;
      pullin_last_q       <= '0;
      postpone_last_q     <= '0;
      per_bank_last_q     <= 1'b0;
      chan_idle_last_q    <= 1'b0;
      pay_last_q          <= 1'b0;
      load_last_q         <= '0;
      open_last_q         <= '0;
      act_high_last_q     <= '0;
      rfm_wanted_last_q   <= '0;
      two_urgent_last_q   <= 1'b0;
      refab_wanted_last_q <= 1'b0;
      sr_refab_last_q     <= 1'b0;
      started_q           <= 1'b0;
      pullin_lowest_q     <= '0;
      postpone_highest_q  <= '0;
    end else begin
      debt_last_q         <= debt_q;
      due_last_q          <= due;
      refreshed_last_q    <= refreshed;
      pullin_last_q       <= pullin;
      postpone_last_q     <= postpone;
      per_bank_last_q     <= per_bank;
      chan_idle_last_q    <= pwr_ref_chan_idle;
      pay_last_q          <= pwr_ref_pay;
      load_last_q         <= mnt_ref_bank_load;
      open_last_q         <= mnt_ref_bank_open;
      act_high_last_q     <= act_high;
      rfm_wanted_last_q   <= rfm_wanted;
      two_urgent_last_q   <= $countones(urgent) >= 2 && per_bank;
      refab_wanted_last_q <= refab_wanted;
      sr_refab_last_q     <= sr_refab_q;
      started_q           <= 1'b1;
      if (pullin < pullin_lowest_q) pullin_lowest_q <= pullin;
      if (postpone > postpone_highest_q) postpone_highest_q <= postpone;
    end
  end

  // every request is the registered copy of its cause
  rfm_registered_a :
  assert property (ref_bke_rfm_req == rfm_wanted_last_q);

  refab_registered_a :
  assert property (ref_bke_refab_req == refab_wanted_last_q);

  logic [NUM_BANKS-1:0] owed_last;
  logic [NUM_BANKS-1:0] at_postpone_last;
  logic [NUM_BANKS-1:0] above_pullin_last;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic signed [5:0] debt;
    logic signed [5:0] debt_last;
    logic signed [5:0] debt_expected;

    assign debt = 6'(debt_t'(debt_q[bank]));
    assign debt_last = 6'(debt_t'(debt_last_q[bank]));
    assign owed_last[bank] = debt_last > 0;
    assign at_postpone_last[bank] = debt_last >= postpone_last_q;
    assign above_pullin_last[bank] = debt_last > pullin_last_q;

    always_comb begin
      debt_expected = debt_last;
      if (due_last_q[bank] && !refreshed_last_q[bank] && debt_last < 6'sd15)
        debt_expected = debt_last + 6'sd1;
      if (refreshed_last_q[bank] && !due_last_q[bank] && debt_last > pullin_last_q)
        debt_expected = debt_last - 6'sd1;
    end

    // A lower pull-in limit leaves a debt below it where it is, so the floor
    // is the lowest limit programmed since reset.
    debt_not_below_pullin_a :
    assert property (debt >= pullin_lowest_q);

    debt_falls_above_pullin_a :
    assert property (started_q && debt < debt_last |-> debt_last > pullin_last_q);

    pullin_request_above_limit_a :
    assert property ((ref_bke_req[bank] || ref_bke_urgent[bank]) && debt_last <= 0
        && !at_postpone_last[bank] |-> debt_last > pullin_last_q);

    // Debt passes the postpone limit only if a bank at the limit goes a
    // whole round without a refresh, which a training window within its
    // stated length never causes. A lower limit leaves the debts above it
    // to urgent refreshes, so the ceiling is the highest limit since reset.
    debt_not_above_postpone_a :
    assert property (started_q |-> debt <= postpone_highest_q);

    debt_rule_a :
    assert property (started_q |-> debt == debt_expected);

    urgent_at_limit_a :
    assert property (ref_bke_urgent[bank] == (per_bank_last_q && (debt_last >= postpone_last_q
        || (act_high_last_q[bank] && debt_last > pullin_last_q))));

    request_has_reason_a :
    assert property (ref_bke_req[bank] |-> per_bank_last_q && (debt_last > 0
        || (chan_idle_last_q && !load_last_q[bank] && !open_last_q[bank]
        && debt_last > pullin_last_q)));

    idle_bank_refreshes_a :
    assert property (started_q && per_bank_last_q && debt_last > 0 && !load_last_q[bank]
        |-> ref_bke_req[bank]);

    pay_requests_a :
    assert property (started_q && per_bank_last_q && debt_last > 0 && pay_last_q
        |-> ref_bke_req[bank]);

    cov_debt_at_postpone :
    cover property (per_bank && debt == postpone);

    cov_debt_at_pullin :
    cover property (per_bank && debt == pullin);

    cov_debt_below_pullin :
    cover property (per_bank && debt < pullin);

    cov_rfm_request :
    cover property (!$past(ref_bke_rfm_req[bank]) && ref_bke_rfm_req[bank]);
  end

  // an all-bank refresh that no bank owes is a pull-in
  refab_pullin_above_limit_a :
  assert property (ref_bke_refab_req && !sr_refab_last_q && (owed_last | at_postpone_last) == '0
      |-> above_pullin_last == '1);

  two_urgent_all_bank_a :
  assert property (two_urgent_last_q |-> ref_bke_refab_req);

  cov_all_bank_fallback :
  cover property (two_urgent_last_q && ref_bke_refab_req);

  cov_rate_half :
  cover property (rate_q == TEMP_RATE_HALF && tick);

  cov_rate_1x :
  cover property (rate_q == TEMP_RATE_1X && tick);

  cov_rate_2x :
  cover property (rate_q == TEMP_RATE_2X && tick);

  cov_rate_4x :
  cover property (rate_q == TEMP_RATE_4X && tick);

  cov_switch_restart :
  cover property (pwr_ref_restart ##2 tick);

  // one REFab follows every self-refresh exit
  sr_exit_owes_refab_a :
  assert property (pwr_ref_sr_exit |=> sr_refab_q);

  sr_refab_requested_a :
  assert property (sr_refab_last_q |-> ref_bke_refab_req);

  sr_refab_cleared_a :
  assert property (bke_ref_refab_done && !pwr_ref_sr_exit |=> !sr_refab_q);

endmodule

bind lbn_refresh lbn_refresh_chk u_refresh_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .grp_chn_cfg       (grp_chn_cfg),
    .running           (running),
    .tick              (tick),
    .debt_q            (debt_q),
    .refreshed         (refreshed),
    .due               (due),
    .sr_refab_q        (sr_refab_q),
    .pwr_ref_sr_exit   (pwr_ref_sr_exit),
    .pwr_ref_restart   (pwr_ref_restart),
    .pwr_ref_freeze    (pwr_ref_freeze),
    .ini_ref_run       (ini_ref_run),
    .pwr_ref_chan_idle (pwr_ref_chan_idle),
    .pwr_ref_pay       (pwr_ref_pay),
    .mnt_ref_bank_load (mnt_ref_bank_load),
    .mnt_ref_bank_open (mnt_ref_bank_open),
    .act_high          (act_high),
    .urgent            (urgent),
    .rfm_wanted        (rfm_wanted),
    .refab_wanted      (refab_wanted),
    .rate_q            (rate_q),
    .ref_bke_req       (ref_bke_req),
    .ref_bke_urgent    (ref_bke_urgent),
    .ref_bke_rfm_req   (ref_bke_rfm_req),
    .ref_bke_refab_req (ref_bke_refab_req),
    .bke_ref_refab_done(bke_ref_refab_done)
);
