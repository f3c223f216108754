module lbn_maint_chk
  import lbn_pkg::*;
(
    input logic clk,
    input logic rst_n,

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
    input logic     bke_mnt_refab_done
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // device state as the command port leaves it
  logic taken;
  logic in_sr_q;
  logic refab_owed_q;

  assign taken = mnt_bke_cmd_valid && bke_mnt_cmd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_sr_q      <= 1'b0;
      refab_owed_q <= 1'b0;
    end else begin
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

endmodule

bind lbn_maint lbn_maint_chk u_maint_chk (
    .clk                (clk),
    .rst_n              (rst_n),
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
    .bke_mnt_refab_done (bke_mnt_refab_done)
);
