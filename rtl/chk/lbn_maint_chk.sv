module lbn_maint_chk
  import lbn_pkg::*;
#(
    parameter bit ECC_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input ctrl_cfg_t  grp_chn_cfg,
    input logic       grp_chn_tset_req,
    input logic       grp_chn_tset_switch,
    input logic       chn_grp_tset_ack,
    input pwr_state_e chn_grp_pwr_state,
    input logic       dfi_phymstr_ack,
    input logic       mnt_dp_rd_restart,
    input logic       up_init_busy,

    input logic     mnt_bke_cmd_valid,
    input logic     bke_mnt_cmd_ready,
    input mnt_cmd_t mnt_bke_cmd,
    input logic     bke_mnt_refab_done,

    input logic dp_mnt_scrub_valid,
    input logic mnt_dp_scrub_ready,
    input logic mnt_bke_adm_valid
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // device state as the command port leaves it
  logic taken;
  logic in_pd_q;
  logic in_sr_q;
  logic refab_owed_q;

  assign taken = mnt_bke_cmd_valid && bke_mnt_cmd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_pd_q      <= 1'b0;
      in_sr_q      <= 1'b0;
      refab_owed_q <= 1'b0;
    end else begin
      if (taken && mnt_bke_cmd.op == ROW_PDE) in_pd_q <= 1'b1;
      if (taken && mnt_bke_cmd.op == ROW_PDX) in_pd_q <= 1'b0;
      if (taken && mnt_bke_cmd.op == ROW_SRE) in_sr_q <= 1'b1;
      if (taken && mnt_bke_cmd.op == ROW_SRX) begin
        in_sr_q      <= 1'b0;
        refab_owed_q <= 1'b1;
      end else if (bke_mnt_refab_done) begin
        refab_owed_q <= 1'b0;
      end
    end
  end

  // nothing but SRX is presented in self-refresh, and no write before the REFab after it
  self_refresh_only_exit_a :
  assert property (in_sr_q && mnt_bke_cmd_valid |-> mnt_bke_cmd.op == ROW_SRX);

  no_write_in_self_refresh_a :
  assert property (mnt_bke_cmd_valid && mnt_bke_cmd.op == ROW_MRW |-> !in_sr_q && !refab_owed_q);

  self_refresh_reported_a :
  assert property (!up_init_busy |-> in_sr_q == (chn_grp_pwr_state == PWR_SELF_REF));

  // the first read line after any acknowledge measures the return offset again
  read_restart_a :
  assert property (mnt_dp_rd_restart == (dfi_phymstr_ack || chn_grp_tset_ack));

  // a switch is acknowledged only in self-refresh or after its exit
  switch_ack_needs_entry_a :
  assert property ($rose(chn_grp_tset_ack) && grp_chn_tset_switch && grp_chn_tset_req |-> in_sr_q);

  cov_switch_write :
  cover property (grp_chn_tset_switch && chn_grp_tset_ack && taken && mnt_bke_cmd.op == ROW_MRW);

  // patrol-scrub reads and power-down
  logic power_command;
  logic pdx_taken;
  logic scrub_offered;

  assign power_command = mnt_bke_cmd_valid
      && mnt_bke_cmd.op inside {ROW_PDE, ROW_PDX, ROW_SRE, ROW_SRX};
  assign pdx_taken = taken && mnt_bke_cmd.op == ROW_PDX;
  assign scrub_offered = !up_init_busy && mnt_bke_adm_valid;

  no_scrub_in_low_power_a :
  assert property (scrub_offered |-> !in_pd_q && !in_sr_q && !refab_owed_q && !power_command);

  scrub_taken_when_offered_a :
  assert property (dp_mnt_scrub_valid && mnt_dp_scrub_ready |-> scrub_offered);

  // In power-down every bank is closed, no line is in flight and no timing separates PDE from
  // PDX, so PDX is taken in the cycle after a scrub request is seen.
  scrub_wakes_power_down_a :
  assert property (in_pd_q && dp_mnt_scrub_valid |-> ##[0:1] pdx_taken);

  cov_scrub_wakes_power_down :
  cover property (in_pd_q && dp_mnt_scrub_valid && pdx_taken);

  // The interval runs through power-down, so with scrubbing on a power-down ends no later than
  // the longest interval seen in it, plus a cycle for the request, a cycle for PDX and a cycle
  // for an interval that changed.
  if (ECC_EN) begin : g_scrub_bound
    int unsigned power_down_cycles_q;
    int unsigned longest_interval_q;
    int unsigned longest_interval;
    int unsigned interval_now;

    assign interval_now = grp_chn_cfg.scrub_interval == '0 ? 1 : 32'(grp_chn_cfg.scrub_interval);
    assign longest_interval = power_down_cycles_q == 0 || interval_now > longest_interval_q
        ? interval_now : longest_interval_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        power_down_cycles_q <= 0;
        longest_interval_q  <= 0;
      end else if (in_pd_q && grp_chn_cfg.scrub_en) begin
        power_down_cycles_q <= power_down_cycles_q + 1;
        longest_interval_q  <= longest_interval;
      end else begin
        power_down_cycles_q <= 0;
        longest_interval_q  <= 0;
      end
    end

    scrub_power_down_bound_a :
    assert property (in_pd_q && grp_chn_cfg.scrub_en |-> power_down_cycles_q < longest_interval + 3);
  end

endmodule

bind lbn_maint lbn_maint_chk #(
    .ECC_EN(ECC_EN)
) u_maint_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .grp_chn_cfg        (grp_chn_cfg),
    .grp_chn_tset_req   (grp_chn_tset_req),
    .grp_chn_tset_switch(grp_chn_tset_switch),
    .chn_grp_tset_ack   (chn_grp_tset_ack),
    .chn_grp_pwr_state  (chn_grp_pwr_state),
    .dfi_phymstr_ack    (dfi_phymstr_ack),
    .mnt_dp_rd_restart  (mnt_dp_rd_restart),
    .up_init_busy       (up_init_busy),
    .mnt_bke_cmd_valid  (mnt_bke_cmd_valid),
    .bke_mnt_cmd_ready  (bke_mnt_cmd_ready),
    .mnt_bke_cmd        (mnt_bke_cmd),
    .bke_mnt_refab_done (bke_mnt_refab_done),
    .dp_mnt_scrub_valid (dp_mnt_scrub_valid),
    .mnt_dp_scrub_ready (mnt_dp_scrub_ready),
    .mnt_bke_adm_valid  (mnt_bke_adm_valid)
);
