module lbn_init_seq_chk
  import lbn_pkg::*;
#(
    parameter bit ECC_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input timing_t grp_chn_timing,
    input logic    grp_chn_clk_ready,
    input logic    pwr_ini_tset_load,
    input logic    pwr_ini_mrw_en,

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
    input logic ini_mnt_done,
    input logic ini_pwr_tset_busy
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
      if (ini_bke_cmd_valid && bke_ini_cmd_ready && !ini_mnt_done) mrw_count_q <= mrw_count_q + 1;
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

  // the PHY handshake ends only at dfi_init_complete with the clock ready
  init_start_held_for_clock_a :
  assert property (dfi_init_start && !(dfi_init_complete && grp_chn_clk_ready) |=> dfi_init_start);

  init_start_falls_when_ready_a :
  assert property (dfi_init_start && dfi_init_complete && grp_chn_clk_ready |=> !dfi_init_start);

  init_start_only_at_reset_a :
  assert property (!dfi_init_start |=> !dfi_init_start);

  first_command_late_enough_a :
  assert property (ini_bke_cmd_valid |-> dfi_reset_n && since_release_q >= 899);

  // mode-register writes in order, with the values of the timing set
  mrw_only_a :
  assert property (ini_bke_cmd_valid |-> ini_bke_cmd.op == ROW_MRW && (mrw_count_q < 5 || ini_mnt_done));

  mrw_order_a :
  assert property (ini_bke_cmd_valid && !ini_mnt_done |-> ini_bke_cmd.arg[15:8] == 8'(mrw_count_q + 1));

  mrw_values_a :
  assert property (ini_bke_cmd_valid && !ini_mnt_done |-> ini_bke_cmd.arg[7:0] ==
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

  // Timing-set update. The checker keeps its own copy of the latencies on
  // the device and the registers each load leaves to write.
  logic [2:0][7:0] device_q;
  logic [2:0] owed_q;
  logic [2:0] owed_at_load;
  logic [1:0] owed_lowest;
  logic write_taken;

  assign write_taken = ini_bke_cmd_valid && bke_ini_cmd_ready;
  assign owed_at_load = {
    grp_chn_timing.t_wr != device_q[2],
    grp_chn_timing.t_wl != device_q[1],
    grp_chn_timing.t_rl != device_q[0]
  };
  assign owed_lowest = owed_q[0] ? 2'd0 : owed_q[1] ? 2'd1 : 2'd2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      device_q <= '0;
      owed_q   <= '0;
    end else begin
      if (write_taken && ini_bke_cmd.arg[15:8] inside {MR_RL, MR_WL, MR_WR}) begin
        device_q[ini_bke_cmd.arg[9:8]-2'd1] <= ini_bke_cmd.arg[7:0];
      end
      if (pwr_ini_tset_load) begin
        owed_q <= owed_at_load;
      end else if (write_taken && ini_mnt_done) begin
        owed_q[owed_lowest] <= 1'b0;
      end
    end
  end

  load_after_init_a :
  assert property (pwr_ini_tset_load |-> ini_mnt_done && !ini_bke_cmd_valid && owed_q == '0);

  update_write_owed_a :
  assert property (ini_bke_cmd_valid && ini_mnt_done |-> owed_q != '0
      && ini_bke_cmd.arg[15:8] == 8'(owed_lowest) + 8'd1
      && ini_bke_cmd.arg[7:0] == (owed_lowest == 2'd0 ? grp_chn_timing.t_rl
      : owed_lowest == 2'd1 ? grp_chn_timing.t_wl : grp_chn_timing.t_wr));

  update_write_presented_a :
  assert property (ini_mnt_done && owed_q != '0 && pwr_ini_mrw_en |-> ini_bke_cmd_valid);

  update_write_opened_a :
  assert property (ini_bke_cmd_valid && ini_mnt_done |-> pwr_ini_mrw_en);

  update_busy_a :
  assert property (ini_mnt_done && !pwr_ini_tset_load
      |-> ini_pwr_tset_busy == (owed_q != '0 && !(write_taken && $onehot(
      owed_q
  ))));

  cov_update_none :
  cover property (pwr_ini_tset_load && owed_at_load == '0);

  cov_update_one :
  cover property (pwr_ini_tset_load && $onehot(owed_at_load));

  cov_update_three :
  cover property (pwr_ini_tset_load && owed_at_load == '1);

  cov_clock_late :
  cover property (dfi_init_start && dfi_init_complete && !grp_chn_clk_ready);

endmodule

bind lbn_init_seq lbn_init_seq_chk #(
    .ECC_EN(ECC_EN)
) u_init_seq_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .grp_chn_timing   (grp_chn_timing),
    .grp_chn_clk_ready(grp_chn_clk_ready),
    .pwr_ini_tset_load(pwr_ini_tset_load),
    .pwr_ini_mrw_en   (pwr_ini_mrw_en),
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
    .ini_mnt_done     (ini_mnt_done),
    .ini_pwr_tset_busy(ini_pwr_tset_busy)
);
