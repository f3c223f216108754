module lbn_init_seq_chk
  import lbn_pkg::*;
#(
    parameter bit ECC_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input timing_t grp_chn_timing,

    input logic dfi_reset_n,
    input logic dfi_init_start,
    input logic dfi_init_complete,

    input logic     ini_bke_cmd_valid,
    input logic     bke_ini_cmd_ready,
    input mnt_cmd_t ini_bke_cmd,

    input logic      ini_bke_adm_valid,
    input logic      bke_ini_adm_ready,
    input bq_entry_t ini_bke_adm,
    input logic      bke_mnt_idle,

    input logic ini_mnt_mrw_done,
    input logic ini_mnt_done
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // cycles since dfi_init_complete, and since the device reset was released
  int unsigned since_complete_q;
  int unsigned since_release_q;
  logic complete_seen_q;
  int unsigned mrw_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      complete_seen_q  <= 1'b0;
      since_complete_q <= 0;
      since_release_q  <= 0;
      mrw_count_q      <= 0;
    end else begin
      if (dfi_init_complete) complete_seen_q <= 1'b1;
      if (complete_seen_q || dfi_init_complete) since_complete_q <= since_complete_q + 1;
      if (dfi_reset_n) since_release_q <= since_release_q + 1;
      if (ini_bke_cmd_valid && bke_ini_cmd_ready) mrw_count_q <= mrw_count_q + 1;
    end
  end

  control_known_a :
  assert property (!$isunknown(
      {
        dfi_reset_n,
        dfi_init_start,
        ini_bke_cmd_valid,
        ini_bke_adm_valid,
        ini_mnt_mrw_done,
        ini_mnt_done
      }
  ));

  // device reset and power-up waits: 900 tCK low, 1800 tCK before the first command
  reset_low_during_phy_init_a :
  assert property (dfi_init_start |-> !dfi_reset_n);

  reset_release_late_enough_a :
  assert property ($rose(dfi_reset_n) |-> complete_seen_q && since_complete_q >= 450);

  reset_stays_released_a :
  assert property (dfi_reset_n |=> dfi_reset_n);

  first_command_late_enough_a :
  assert property (ini_bke_cmd_valid |-> dfi_reset_n && since_release_q >= 899);

  // mode-register writes in order, with the values of the timing set
  mrw_only_a :
  assert property (ini_bke_cmd_valid |-> ini_bke_cmd.op == ROW_MRW && mrw_count_q < 5);

  mrw_order_a :
  assert property (ini_bke_cmd_valid |-> ini_bke_cmd.arg[15:8] == 8'(mrw_count_q + 1));

  mrw_values_a :
  assert property (ini_bke_cmd_valid |-> ini_bke_cmd.arg[7:0] ==
      (mrw_count_q == 0 ? grp_chn_timing.t_rl : mrw_count_q == 1 ? grp_chn_timing.t_wl
      : mrw_count_q == 2 ? grp_chn_timing.t_wr : mrw_count_q == 3 ? {6'd0, ECC_EN, !ECC_EN} : 8'd0));

  mrw_held_a :
  assert property (ini_bke_cmd_valid && !bke_ini_cmd_ready |=> ini_bke_cmd_valid && $stable(
      ini_bke_cmd
  ));

  // fill after the writes, then done for good
  if (ECC_EN) begin : g_fill
    fill_after_mrw_a :
    assert property (ini_bke_adm_valid |-> ini_mnt_mrw_done && !ini_mnt_done && ini_bke_adm.kind == TXN_FILL);
  end else begin : g_no_fill
    no_fill_a :
    assert property (!ini_bke_adm_valid);
  end

  fill_held_a :
  assert property (ini_bke_adm_valid && !bke_ini_adm_ready |=> ini_bke_adm_valid && $stable(
      ini_bke_adm
  ));

  mrw_done_after_five_a :
  assert property ($rose(ini_mnt_mrw_done) |-> mrw_count_q == 5);

  done_stays_a :
  assert property (ini_mnt_done |=> ini_mnt_done && ini_mnt_mrw_done);

  // every fill line has gone out before the channel runs
  done_after_idle_a :
  assert property ($rose(ini_mnt_done) |-> $past(bke_mnt_idle) || !ECC_EN);

endmodule

bind lbn_init_seq lbn_init_seq_chk #(
    .ECC_EN(ECC_EN)
) u_init_seq_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .grp_chn_timing   (grp_chn_timing),
    .dfi_reset_n      (dfi_reset_n),
    .dfi_init_start   (dfi_init_start),
    .dfi_init_complete(dfi_init_complete),
    .ini_bke_cmd_valid(ini_bke_cmd_valid),
    .bke_ini_cmd_ready(bke_ini_cmd_ready),
    .ini_bke_cmd      (ini_bke_cmd),
    .ini_bke_adm_valid(ini_bke_adm_valid),
    .bke_ini_adm_ready(bke_ini_adm_ready),
    .ini_bke_adm      (ini_bke_adm),
    .bke_mnt_idle     (bke_mnt_idle),
    .ini_mnt_mrw_done (ini_mnt_mrw_done),
    .ini_mnt_done     (ini_mnt_done)
);
