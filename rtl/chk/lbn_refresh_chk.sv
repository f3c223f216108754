module lbn_refresh_chk
  import lbn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input ctrl_cfg_t grp_chn_cfg,
    input logic      running,
    input logic      tick,

    input logic [NUM_BANKS-1:0][REF_DEBT_W-1:0] debt_q,
    input logic [NUM_BANKS-1:0]                 refreshed,
    input logic [NUM_BANKS-1:0]                 due,
    input logic                                 sr_refab_q,
    input logic                                 pwr_ref_sr_exit,
    input logic                                 pwr_ref_chan_idle,
    input logic                                 pwr_ref_pay,
    input logic [NUM_BANKS-1:0]                 mnt_ref_bank_load,
    input logic [NUM_BANKS-1:0]                 mnt_ref_bank_open,
    input logic [NUM_BANKS-1:0]                 act_high,
    input logic [NUM_BANKS-1:0]                 urgent,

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

  // last cycle's debt, kept here because each bank's rule compares two cycles
  logic [NUM_BANKS-1:0][REF_DEBT_W-1:0] debt_last_q;
  logic [NUM_BANKS-1:0] due_last_q;
  logic [NUM_BANKS-1:0] refreshed_last_q;
  logic signed [5:0] pullin_last_q;
  logic started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      debt_last_q      <= '0;
      due_last_q       <= '0;
      refreshed_last_q <= '0;
      pullin_last_q    <= '0;
      started_q        <= 1'b0;
    end else begin
      debt_last_q      <= debt_q;
      due_last_q       <= due;
      refreshed_last_q <= refreshed;
      pullin_last_q    <= pullin;
      started_q        <= 1'b1;
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic signed [5:0] debt;
    logic signed [5:0] debt_last;
    logic signed [5:0] debt_expected;

    assign debt = 6'(debt_t'(debt_q[bank]));
    assign debt_last = 6'(debt_t'(debt_last_q[bank]));

    always_comb begin
      debt_expected = debt_last;
      if (due_last_q[bank] && !refreshed_last_q[bank] && debt_last < 6'sd15)
        debt_expected = debt_last + 6'sd1;
      if (refreshed_last_q[bank] && !due_last_q[bank] && debt_last > pullin_last_q)
        debt_expected = debt_last - 6'sd1;
    end

    // Debt passes the postpone limit only if a bank at the limit goes a
    // whole round without a refresh, which a training window within its
    // stated length never causes.
    debt_not_below_pullin_a :
    assert property (debt >= pullin);

    debt_not_above_postpone_a :
    assert property (debt <= postpone);

    debt_rule_a :
    assert property (started_q |-> debt == debt_expected);

    urgent_at_limit_a :
    assert property (ref_bke_urgent[bank] == (per_bank && (debt >= postpone || (act_high[bank] && debt > pullin))));

    request_has_reason_a :
    assert property (ref_bke_req[bank] |-> per_bank && (debt > 0
        || (pwr_ref_chan_idle && !mnt_ref_bank_load[bank] && !mnt_ref_bank_open[bank] && debt > pullin)));

    idle_bank_refreshes_a :
    assert property (per_bank && debt > 0 && !mnt_ref_bank_load[bank] |-> ref_bke_req[bank]);

    pay_requests_a :
    assert property (per_bank && debt > 0 && pwr_ref_pay |-> ref_bke_req[bank]);
  end

  two_urgent_all_bank_a :
  assert property ($countones(urgent) >= 2 && per_bank |-> ref_bke_refab_req);

  // one REFab follows every self-refresh exit
  sr_exit_owes_refab_a :
  assert property (pwr_ref_sr_exit |=> sr_refab_q);

  sr_refab_requested_a :
  assert property (sr_refab_q |-> ref_bke_refab_req);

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
    .pwr_ref_chan_idle (pwr_ref_chan_idle),
    .pwr_ref_pay       (pwr_ref_pay),
    .mnt_ref_bank_load (mnt_ref_bank_load),
    .mnt_ref_bank_open (mnt_ref_bank_open),
    .act_high          (act_high),
    .urgent            (urgent),
    .ref_bke_req       (ref_bke_req),
    .ref_bke_urgent    (ref_bke_urgent),
    .ref_bke_rfm_req   (ref_bke_rfm_req),
    .ref_bke_refab_req (ref_bke_refab_req),
    .bke_ref_refab_done(bke_ref_refab_done)
);
