module lbn_power_chk
  import lbn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic bke_mnt_idle,
    input logic dp_mnt_busy,
    input logic up_req_valid,
    input logic ing_mnt_busy,
    input logic txq_mnt_empty,
    input logic ref_pwr_owed,
    input logic dfi_phymstr_req,
    input logic grp_chn_tset_req,
    input logic grp_chn_tset_load,
    input logic grp_chn_tset_switch,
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
    input logic           pwr_ref_sr_exit,
    input logic           pwr_ref_restart,
    input logic           pwr_dp_scrub_hold,
    input logic           pwr_ini_mrw_en,
    input logic     [9:0] stay_q,
    input logic    [15:0] idle_count_q,
    input logic           idle_counting,
    input timing_t        grp_chn_timing,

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

  // power commands taken
  logic command_out;
  logic sre_out;
  logic srx_out;

  assign command_out = pwr_bke_cmd_valid && bke_pwr_cmd_ready;
  assign sre_out = command_out && pwr_bke_cmd.op == ROW_SRE;
  assign srx_out = command_out && pwr_bke_cmd.op == ROW_SRX;

  // The timing-set acknowledge of an update lasts from the quiet point to the
  // last mode-register write. Until the load the channel refreshes with its
  // banks closed, and from the cycle after it only the command port may issue.
  // An acknowledge raised for a switch is marked until it falls.
  logic tset_loaded_q;
  logic ack_last_q;
  logic in_switch;
  logic switch_q;

  assign in_switch = chn_grp_tset_ack && (ack_last_q ? switch_q : grp_chn_tset_switch);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tset_loaded_q <= 1'b0;
      ack_last_q    <= 1'b0;
      switch_q      <= 1'b0;
    end else begin
      ack_last_q <= chn_grp_tset_ack;
      switch_q   <= in_switch;
      if (pwr_ini_tset_load) begin
        tset_loaded_q <= 1'b1;
      end else if (!chn_grp_tset_ack) begin
        tset_loaded_q <= 1'b0;
      end
    end
  end

  // no acknowledge before the channel is idle and owes no refresh
  train_ack_after_quiet_a :
  assert property ($rose(
      dfi_phymstr_ack
  ) |-> $past(
      bke_mnt_idle && !dp_mnt_busy && !ref_pwr_owed, 3
  ));

  tset_ack_after_quiet_a :
  assert property ($rose(
      chn_grp_tset_ack
  ) && !in_switch |-> $past(
      bke_mnt_idle && !dp_mnt_busy && !ref_pwr_owed
  ));

  // a switch is acknowledged from the cycle after SRE is on the DFI
  switch_ack_after_entry_a :
  assert property (in_switch && !ack_last_q |-> $past(
      sre_out, 2
  ) && chn_grp_pwr_state == PWR_SELF_REF);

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

  load_while_acknowledged_a :
  assert property (pwr_ini_tset_load |-> chn_grp_tset_ack && grp_chn_tset_req && !tset_loaded_q);

  load_taken_a :
  assert property (grp_chn_tset_load && chn_grp_tset_ack && !tset_loaded_q |-> pwr_ini_tset_load);

  tset_wait_refreshes_a :
  assert property (chn_grp_tset_ack && !in_switch && !tset_loaded_q |-> !pwr_bke_hold
      && pwr_txq_stop && pwr_bke_close_all && pwr_ref_pay && !pwr_bke_cmd_valid);

  tset_writes_held_a :
  assert property (tset_loaded_q && chn_grp_tset_ack && !in_switch |-> pwr_bke_hold
      && pwr_txq_stop && !pwr_ref_pay && !pwr_bke_cmd_valid);

  tset_ack_held_for_writes_a :
  assert property (ini_pwr_tset_busy && tset_loaded_q && chn_grp_tset_ack |=> chn_grp_tset_ack);

  tset_ack_falls_without_writes_a :
  assert property (pwr_ini_tset_load && !in_switch ##1 !ini_pwr_tset_busy |=> !chn_grp_tset_ack);

  tset_ack_falls_after_writes_a :
  assert property (tset_loaded_q && !in_switch && !grp_chn_tset_req && !ini_pwr_tset_busy
      |=> !chn_grp_tset_ack);

  tset_busy_only_after_load_a :
  assert property (ini_pwr_tset_busy && !pwr_ini_tset_load |-> tset_loaded_q);

  // Switch. The channel stays in self-refresh until the request falls, then
  // leaves it, pays the REFab and every debt, and only then writes. The
  // acknowledge falls after the last write.
  logic switch_exited_q;
  logic switch_paid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      switch_exited_q <= 1'b0;
      switch_paid_q   <= 1'b0;
    end else if (!in_switch) begin
      switch_exited_q <= 1'b0;
      switch_paid_q   <= 1'b0;
    end else begin
      if (srx_out) switch_exited_q <= 1'b1;
      if (switch_exited_q && !ref_pwr_owed) switch_paid_q <= 1'b1;
    end
  end

  switch_held_in_self_refresh_a :
  assert property (in_switch && !switch_exited_q |-> chn_grp_pwr_state == PWR_SELF_REF
      && pwr_bke_hold && pwr_txq_stop && pwr_dp_scrub_hold && !pwr_ref_pay);

  switch_exit_after_request_a :
  assert property (in_switch && srx_out |-> !grp_chn_tset_req);

  switch_exit_for_request_a :
  assert property (in_switch && !switch_exited_q && !grp_chn_tset_req && stay_q == '0
      |=> switch_exited_q || (pwr_bke_cmd_valid && pwr_bke_cmd.op == ROW_SRX));

  switch_only_srx_a :
  assert property (in_switch && pwr_bke_cmd_valid |-> pwr_bke_cmd.op == ROW_SRX);

  switch_pays_after_exit_a :
  assert property (switch_exited_q && !switch_paid_q |-> pwr_ref_pay && !pwr_bke_hold
      && pwr_txq_stop && !pwr_ini_mrw_en);

  switch_writes_held_a :
  assert property (switch_paid_q && chn_grp_tset_ack |-> pwr_bke_hold && pwr_txq_stop
      && !pwr_ref_pay && !pwr_bke_cmd_valid);

  switch_writes_after_exit_a :
  assert property (in_switch && pwr_ini_mrw_en |-> switch_exited_q);

  switch_ack_falls_after_work_a :
  assert property (switch_q && !chn_grp_tset_ack |-> switch_paid_q && $past(
      !ini_pwr_tset_busy && !grp_chn_tset_req
  ));

  switch_ack_falls_when_done_a :
  assert property (in_switch && switch_exited_q && (switch_paid_q || !ref_pwr_owed)
      && !ini_pwr_tset_busy && !grp_chn_tset_req |=> !chn_grp_tset_ack);

  switch_refresh_restart_a :
  assert property (pwr_ref_restart == (in_switch && pwr_ref_sr_exit));

  // no training window inside a switch
  switch_no_training_a :
  assert property (in_switch |-> !dfi_phymstr_ack);

  // nothing but the maintenance port in a training window or a low-power state
  window_holds_a :
  assert property (dfi_phymstr_ack |-> pwr_bke_hold && pwr_txq_stop);

  low_power_holds_a :
  assert property (chn_grp_pwr_state != PWR_ACTIVE |-> pwr_bke_hold && pwr_txq_stop);

  // the scrub interval runs in power-down and stops in self-refresh
  scrub_interval_in_power_down_a :
  assert property (chn_grp_pwr_state == PWR_POWER_DOWN |-> !pwr_dp_scrub_hold);

  scrub_interval_held_in_self_refresh_a :
  assert property (chn_grp_pwr_state == PWR_SELF_REF |-> pwr_dp_scrub_hold);

  // Idle count. A request or a state other than normal operation and power-down holds it at zero
  // until the channel is next empty, and nothing else stops it.
  logic channel_empty;
  logic request_in_q;

  assign channel_empty = !up_req_valid && !ing_mnt_busy && txq_mnt_empty && !dp_mnt_busy
      && bke_mnt_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_in_q <= 1'b1;
    end else if (up_req_valid || !idle_counting) begin
      request_in_q <= 1'b1;
    end else if (channel_empty) begin
      request_in_q <= 1'b0;
    end
  end

  idle_count_request_a :
  assert property (up_req_valid || (request_in_q && !channel_empty) || !idle_counting
      |=> idle_count_q == '0);

  idle_count_runs_a :
  assert property (!up_req_valid && !(request_in_q && !channel_empty) && idle_counting
      |=> idle_count_q == ($past(idle_count_q) == '1 ? '1 : $past(idle_count_q) + 16'd1));

  cov_idle_count_patrol :
  cover property (idle_counting && !request_in_q && !bke_mnt_idle && idle_count_q != '0);

  // power commands
  command_kind_a :
  assert property (pwr_bke_cmd_valid |-> pwr_bke_cmd.op inside {ROW_PDE, ROW_PDX, ROW_SRE, ROW_SRX});

  command_held_a :
  assert property (pwr_bke_cmd_valid && !bke_pwr_cmd_ready |=> pwr_bke_cmd_valid && $stable(
      pwr_bke_cmd
  ));

  self_refresh_residency_a :
  assert property (pwr_bke_cmd_valid && pwr_bke_cmd.op == ROW_SRX |-> stay_q == '0);

  // SRX no earlier than floor(tXS / 2) + 3 cycles after SRE, and in a switch
  // after a load as well, with the new set
  int unsigned since_start_q;
  logic [8:0] start_half_xs_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_start_q   <= 0;
      start_half_xs_q <= '0;
    end else if (sre_out || (pwr_ini_tset_load && chn_grp_pwr_state == PWR_SELF_REF)) begin
      since_start_q   <= 1;
      start_half_xs_q <= grp_chn_timing.t_xs[9:1];
    end else if (since_start_q < 32'hffff_ffff) begin
      since_start_q <= since_start_q + 1;
    end
  end

  residency_after_start_a :
  assert property (srx_out |-> since_start_q >= 32'(start_half_xs_q) + 32'd3);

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

  cov_switch_load :
  cover property (in_switch && pwr_ini_tset_load);

  cov_switch_refused :
  cover property (in_switch && srx_out && !tset_loaded_q);

  cov_switch_writes :
  cover property (in_switch && pwr_ini_mrw_en && ini_pwr_tset_busy);

endmodule

bind lbn_power lbn_power_chk u_power_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .bke_mnt_idle       (bke_mnt_idle),
    .dp_mnt_busy        (dp_mnt_busy),
    .up_req_valid       (up_req_valid),
    .ing_mnt_busy       (ing_mnt_busy),
    .txq_mnt_empty      (txq_mnt_empty),
    .ref_pwr_owed       (ref_pwr_owed),
    .dfi_phymstr_req    (dfi_phymstr_req),
    .grp_chn_tset_req   (grp_chn_tset_req),
    .grp_chn_tset_load  (grp_chn_tset_load),
    .grp_chn_tset_switch(grp_chn_tset_switch),
    .pwr_ini_tset_load  (pwr_ini_tset_load),
    .ini_pwr_done       (ini_pwr_done),
    .ini_pwr_tset_busy  (ini_pwr_tset_busy),
    .dfi_phymstr_ack    (dfi_phymstr_ack),
    .chn_grp_tset_ack   (chn_grp_tset_ack),
    .pwr_bke_cmd_valid  (pwr_bke_cmd_valid),
    .bke_pwr_cmd_ready  (bke_pwr_cmd_ready),
    .pwr_bke_cmd        (pwr_bke_cmd),
    .pwr_bke_hold       (pwr_bke_hold),
    .pwr_txq_stop       (pwr_txq_stop),
    .pwr_bke_close_all  (pwr_bke_close_all),
    .pwr_ref_pay        (pwr_ref_pay),
    .pwr_ref_freeze     (pwr_ref_freeze),
    .pwr_ref_sr_exit    (pwr_ref_sr_exit),
    .pwr_ref_restart    (pwr_ref_restart),
    .pwr_dp_scrub_hold  (pwr_dp_scrub_hold),
    .pwr_ini_mrw_en     (pwr_ini_mrw_en),
    .stay_q             (stay_q),
    .idle_count_q       (idle_count_q),
    .idle_counting      (state_q == PWR_RUN || low_power),
    .grp_chn_timing     (grp_chn_timing),
    .chn_grp_pwr_state  (chn_grp_pwr_state)
);
