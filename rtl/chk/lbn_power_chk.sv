module lbn_power_chk
  import lbn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic bke_mnt_idle,
    input logic dp_mnt_busy,
    input logic ref_pwr_owed,
    input logic dfi_phymstr_req,
    input logic grp_chn_tset_req,
    input logic grp_chn_tset_load,
    input logic pwr_ini_tset_load,
    input logic ini_pwr_done,
    input logic ini_pwr_tset_busy,
    input logic dfi_phymstr_ack,
    input logic chn_grp_tset_ack,

    input logic           pwr_bke_cmd_valid,
    input logic           bke_pwr_cmd_ready,
    input mnt_cmd_t       pwr_bke_cmd,
    input logic           pwr_bke_hold,
    input logic           pwr_txq_stop,
    input logic           pwr_bke_close_all,
    input logic           pwr_ref_pay,
    input logic           pwr_ref_freeze,
    input logic           pwr_dp_scrub_hold,
    input logic     [9:0] stay_q,

    input pwr_state_e chn_grp_pwr_state
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n); control_known_a :
  assert property (!$isunknown(
      {
        pwr_bke_cmd_valid,
        pwr_bke_hold,
        pwr_txq_stop,
        dfi_phymstr_ack,
        chn_grp_tset_ack,
        chn_grp_pwr_state
      }
  ));

  // no acknowledge before the channel is idle and owes no refresh
  train_ack_after_quiet_a :
  assert property ($rose(dfi_phymstr_ack) |-> $past(bke_mnt_idle && !dp_mnt_busy && !ref_pwr_owed, 3));

  tset_ack_after_quiet_a :
  assert property ($rose(
      chn_grp_tset_ack
  ) |-> $past(
      bke_mnt_idle && !dp_mnt_busy && !ref_pwr_owed
  ));

  train_ack_needs_request_a :
  assert property ($rose(dfi_phymstr_ack) |-> $past(dfi_phymstr_req));

  tset_ack_needs_request_a :
  assert property ($rose(chn_grp_tset_ack) |-> $past(grp_chn_tset_req));

  train_ack_released_a :
  assert property (dfi_phymstr_ack && !dfi_phymstr_req |=> !dfi_phymstr_ack);

  one_ack_a :
  assert property (!(dfi_phymstr_ack && chn_grp_tset_ack));

  no_ack_in_init_a :
  assert property (!ini_pwr_done |-> !dfi_phymstr_ack && !chn_grp_tset_ack);

  // The timing-set acknowledge lasts from the quiet point to the last
  // mode-register write. Until the load the channel refreshes with its banks
  // closed, and from the cycle after it only the command port may issue.
  logic tset_loaded_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tset_loaded_q <= 1'b0;
    end else if (pwr_ini_tset_load) begin
      tset_loaded_q <= 1'b1;
    end else if (!chn_grp_tset_ack) begin
      tset_loaded_q <= 1'b0;
    end
  end

  load_while_acknowledged_a :
  assert property (pwr_ini_tset_load |-> chn_grp_tset_ack && grp_chn_tset_req && !tset_loaded_q);

  load_taken_a :
  assert property (grp_chn_tset_load && chn_grp_tset_ack && !tset_loaded_q |-> pwr_ini_tset_load);

  tset_wait_refreshes_a :
  assert property (chn_grp_tset_ack && !tset_loaded_q |-> !pwr_bke_hold && pwr_txq_stop
      && pwr_bke_close_all && pwr_ref_pay && !pwr_bke_cmd_valid);

  tset_writes_held_a :
  assert property (tset_loaded_q && chn_grp_tset_ack |-> pwr_bke_hold && pwr_txq_stop
      && !pwr_ref_pay && !pwr_bke_cmd_valid);

  tset_ack_held_for_writes_a :
  assert property (ini_pwr_tset_busy && tset_loaded_q && chn_grp_tset_ack |=> chn_grp_tset_ack);

  tset_ack_falls_without_writes_a :
  assert property (pwr_ini_tset_load ##1 !ini_pwr_tset_busy |=> !chn_grp_tset_ack);

  tset_ack_falls_after_writes_a :
  assert property (tset_loaded_q && !grp_chn_tset_req && !ini_pwr_tset_busy |=> !chn_grp_tset_ack);

  tset_busy_only_after_load_a :
  assert property (ini_pwr_tset_busy && !pwr_ini_tset_load |-> tset_loaded_q);

  // nothing but the maintenance port in a training window or a low-power state
  window_holds_a :
  assert property (dfi_phymstr_ack |-> pwr_bke_hold && pwr_txq_stop);

  low_power_holds_a :
  assert property (chn_grp_pwr_state != PWR_ACTIVE |-> pwr_bke_hold && pwr_txq_stop && pwr_dp_scrub_hold);

  // power commands
  command_kind_a :
  assert property (pwr_bke_cmd_valid |-> pwr_bke_cmd.op inside {ROW_PDE, ROW_PDX, ROW_SRE, ROW_SRX});

  command_held_a :
  assert property (pwr_bke_cmd_valid && !bke_pwr_cmd_ready |=> pwr_bke_cmd_valid && $stable(
      pwr_bke_cmd
  ));

  self_refresh_residency_a :
  assert property (pwr_bke_cmd_valid && pwr_bke_cmd.op == ROW_SRX |-> stay_q == '0);

  entry_reported_a :
  assert property (pwr_bke_cmd_valid && bke_pwr_cmd_ready && pwr_bke_cmd.op == ROW_SRE
      |=> chn_grp_pwr_state == PWR_SELF_REF && pwr_ref_freeze);

  power_down_reported_a :
  assert property (pwr_bke_cmd_valid && bke_pwr_cmd_ready && pwr_bke_cmd.op == ROW_PDE
      |=> chn_grp_pwr_state == PWR_POWER_DOWN);

  exit_reported_a :
  assert property (pwr_bke_cmd_valid && bke_pwr_cmd_ready && pwr_bke_cmd.op inside {ROW_PDX, ROW_SRX}
      |=> chn_grp_pwr_state == PWR_ACTIVE && !pwr_ref_freeze);

  // low-power states and windows reached
  logic command_out;

  assign command_out = pwr_bke_cmd_valid && bke_pwr_cmd_ready;

  cov_power_down_entry :
  cover property (command_out && pwr_bke_cmd.op == ROW_PDE);

  cov_power_down_exit :
  cover property (command_out && pwr_bke_cmd.op == ROW_PDX);

  cov_self_refresh_entry :
  cover property (command_out && pwr_bke_cmd.op == ROW_SRE);

  cov_self_refresh_exit_owed :
  cover property (command_out && pwr_bke_cmd.op == ROW_SRX ##1 ref_pwr_owed);

  cov_training_window :
  cover property (dfi_phymstr_ack && !dfi_phymstr_req);

  cov_timing_set_load :
  cover property (chn_grp_tset_ack && !grp_chn_tset_req);

endmodule

bind lbn_power lbn_power_chk u_power_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .bke_mnt_idle     (bke_mnt_idle),
    .dp_mnt_busy      (dp_mnt_busy),
    .ref_pwr_owed     (ref_pwr_owed),
    .dfi_phymstr_req  (dfi_phymstr_req),
    .grp_chn_tset_req (grp_chn_tset_req),
    .grp_chn_tset_load(grp_chn_tset_load),
    .pwr_ini_tset_load(pwr_ini_tset_load),
    .ini_pwr_done     (ini_pwr_done),
    .ini_pwr_tset_busy(ini_pwr_tset_busy),
    .dfi_phymstr_ack  (dfi_phymstr_ack),
    .chn_grp_tset_ack (chn_grp_tset_ack),
    .pwr_bke_cmd_valid(pwr_bke_cmd_valid),
    .bke_pwr_cmd_ready(bke_pwr_cmd_ready),
    .pwr_bke_cmd      (pwr_bke_cmd),
    .pwr_bke_hold     (pwr_bke_hold),
    .pwr_txq_stop     (pwr_txq_stop),
    .pwr_bke_close_all(pwr_bke_close_all),
    .pwr_ref_pay      (pwr_ref_pay),
    .pwr_ref_freeze   (pwr_ref_freeze),
    .pwr_dp_scrub_hold(pwr_dp_scrub_hold),
    .stay_q           (stay_q),
    .chn_grp_pwr_state(chn_grp_pwr_state)
);
