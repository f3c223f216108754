module lbn_power
  import lbn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input timing_t    grp_chn_timing,
    input ctrl_cfg_t  grp_chn_cfg,
    input pwr_state_e grp_chn_pwr_req,
    input logic       grp_chn_tset_req,
    input logic       grp_chn_tset_load,
    input logic       grp_chn_tset_switch,
    input logic       dfi_phymstr_req,

    // channel activity
    input logic ini_pwr_done,
    input logic ini_pwr_tset_busy,
    input logic up_req_valid,
    input logic ing_mnt_busy,
    input logic txq_mnt_empty,
    input logic bke_mnt_idle,
    input logic dp_mnt_busy,
    input logic dp_mnt_scrub_valid,
    input logic ref_pwr_owed,
    input logic ref_pwr_need,

    // power commands
    output logic     pwr_bke_cmd_valid,
    input  logic     bke_pwr_cmd_ready,
    output mnt_cmd_t pwr_bke_cmd,

    // control of the other units
    output logic pwr_txq_stop,
    output logic pwr_bke_close_all,
    output logic pwr_bke_hold,
    output logic pwr_ref_pay,
    output logic pwr_ref_freeze,
    output logic pwr_ref_sr_exit,
    output logic pwr_ref_restart,
    output logic pwr_ref_chan_idle,
    output logic pwr_dp_scrub_hold,
    output logic pwr_ini_tset_load,
    output logic pwr_ini_mrw_en,

    // handshakes
    output logic       dfi_phymstr_ack,
    output logic       chn_grp_tset_ack,
    output pwr_state_e chn_grp_pwr_state
);

  typedef enum logic [3:0] {
    PWR_INIT     = 4'd0,
    PWR_RUN      = 4'd1,
    PWR_QUIESCE  = 4'd2,
    PWR_TRAIN    = 4'd3,
    PWR_TSET     = 4'd4,
    PWR_PD_ENTER = 4'd5,
    PWR_PD       = 4'd6,
    PWR_PD_EXIT  = 4'd7,
    PWR_SR_ENTER = 4'd8,
    PWR_SR       = 4'd9,
    PWR_SR_EXIT  = 4'd10,
    PWR_SR_PAY   = 4'd11,
    PWR_TSET_MRW = 4'd12
  } pwr_fsm_e;

  pwr_fsm_e state_q;
  pwr_fsm_e state_d;
  logic     for_sr_q;
  logic     for_sr_d;

  // activity
  logic     traffic_idle;
  logic     channel_empty;
  logic     idle_ok;
  logic     quiet;
  logic     quiesce_seen_q;
  logic     low_power;

  assign traffic_idle = txq_mnt_empty && !ing_mnt_busy && !up_req_valid && !dp_mnt_busy;
  assign channel_empty = traffic_idle && bke_mnt_idle;
  assign idle_ok = channel_empty && !dp_mnt_scrub_valid;
  // A line granted in the last cycle before the quiesce is pushed in its first cycle, which
  // therefore never counts as quiet.
  assign quiet = quiesce_seen_q && bke_mnt_idle && !dp_mnt_busy && !ref_pwr_owed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiesce_seen_q <= 1'b0;
    end else begin
      quiesce_seen_q <= state_q == PWR_QUIESCE;
    end
  end
  assign low_power = state_q == PWR_PD_ENTER || state_q == PWR_PD || state_q == PWR_PD_EXIT;

  // A request holds the idle count at zero until the channel is next empty, so a count above zero
  // means that its lines have gone. Patrol reads and scrub corrections that enter the channel
  // after that leave the count running, and refresh is not activity.
  logic        upstream_busy;
  logic [15:0] idle_count_q;

  assign upstream_busy = up_req_valid || (idle_count_q == '0 && !channel_empty);

  // idle time is counted through power-down as well, so that a long idle period reaches sr_idle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_count_q <= '0;
    end else if (!(state_q == PWR_RUN || low_power) || upstream_busy) begin
      idle_count_q <= '0;
    end else if (idle_count_q != '1) begin
      idle_count_q <= idle_count_q + 16'd1;
    end
  end

  logic sr_allowed;
  logic pd_allowed;
  logic sr_wanted;
  logic pd_wanted;
  logic pd_leave;
  logic sr_leave;

  assign sr_allowed = grp_chn_pwr_req == PWR_SELF_REF || grp_chn_cfg.sr_en;
  assign pd_allowed = grp_chn_pwr_req == PWR_POWER_DOWN || grp_chn_cfg.pd_en;
  assign sr_wanted = grp_chn_pwr_req == PWR_SELF_REF
      || (grp_chn_cfg.sr_en && idle_count_q >= grp_chn_cfg.sr_idle);
  assign pd_wanted = grp_chn_pwr_req == PWR_POWER_DOWN
      || (grp_chn_cfg.pd_en && idle_count_q >= 16'(grp_chn_cfg.pd_idle));

  assign pd_leave = !traffic_idle || ref_pwr_need || dp_mnt_scrub_valid || dfi_phymstr_req
      || grp_chn_tset_req || sr_wanted || !pd_allowed;
  assign sr_leave = !traffic_idle || dfi_phymstr_req || grp_chn_tset_req || !sr_allowed;

  // Self-refresh residency, tXS from SRE to SRX. A load in the self-refresh
  // of a frequency switch starts it again with the new set's tXS.
  logic [9:0] stay_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stay_q <= '0;
    end else if (state_q == PWR_SR_ENTER || pwr_ini_tset_load) begin
      stay_q <= 10'(grp_chn_timing.t_xs[9:1]) + 10'd1;
    end else if (stay_q != '0) begin
      stay_q <= stay_q - 10'd1;
    end
  end

  always_comb begin
    state_d  = state_q;
    for_sr_d = for_sr_q;

    case (state_q)
      PWR_INIT: begin
        if (ini_pwr_done) begin
          state_d = PWR_RUN;
        end
      end

      PWR_RUN: begin
        if (dfi_phymstr_req || grp_chn_tset_req) begin
          state_d  = PWR_QUIESCE;
          for_sr_d = 1'b0;
        end else if (idle_ok && sr_wanted) begin
          state_d  = PWR_QUIESCE;
          for_sr_d = 1'b1;
        end else if (idle_ok && !ref_pwr_need && pd_wanted) begin
          state_d = PWR_PD_ENTER;
        end
      end

      // the reason is settled once the channel is quiet
      PWR_QUIESCE: begin
        if (quiet) begin
          if (dfi_phymstr_req) begin
            state_d = PWR_TRAIN;
          end else if (grp_chn_tset_req && grp_chn_tset_switch) begin
            state_d  = PWR_SR_ENTER;
            for_sr_d = 1'b0;
          end else if (grp_chn_tset_req) begin
            state_d = PWR_TSET;
          end else if (for_sr_q && traffic_idle && sr_allowed) begin
            state_d = PWR_SR_ENTER;
          end else begin
            state_d = PWR_RUN;
          end
        end
      end

      PWR_TRAIN: begin
        if (!dfi_phymstr_req) begin
          state_d = PWR_RUN;
        end
      end

      PWR_TSET: begin
        if (grp_chn_tset_load) begin
          state_d = PWR_TSET_MRW;
        end else if (!grp_chn_tset_req) begin
          state_d = PWR_RUN;
        end
      end

      PWR_TSET_MRW: begin
        if (!grp_chn_tset_req && !ini_pwr_tset_busy) begin
          state_d = PWR_RUN;
        end
      end

      PWR_PD_ENTER: begin
        if (bke_pwr_cmd_ready) begin
          state_d = PWR_PD;
        end
      end

      PWR_PD: begin
        if (pd_leave) begin
          state_d = PWR_PD_EXIT;
        end
      end

      PWR_PD_EXIT: begin
        if (bke_pwr_cmd_ready) begin
          state_d = PWR_RUN;
        end
      end

      PWR_SR_ENTER: begin
        if (bke_pwr_cmd_ready) begin
          state_d = PWR_SR;
        end
      end

      // the self-refresh of a switch is left only when the request falls
      PWR_SR: begin
        if (stay_q == '0 && (for_sr_q ? sr_leave : !grp_chn_tset_req)) begin
          state_d = PWR_SR_EXIT;
        end
      end

      PWR_SR_EXIT: begin
        if (bke_pwr_cmd_ready) begin
          state_d = PWR_SR_PAY;
        end
      end

      PWR_SR_PAY: begin
        if (!ref_pwr_owed) begin
          state_d = (!for_sr_q && ini_pwr_tset_busy) ? PWR_TSET_MRW : PWR_RUN;
        end
      end

      default: state_d = PWR_RUN;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= PWR_INIT;
      for_sr_q <= 1'b0;
    end else begin
      state_q  <= state_d;
      for_sr_q <= for_sr_d;
    end
  end

  // power commands
  always_comb begin
    pwr_bke_cmd       = '0;
    pwr_bke_cmd_valid = 1'b1;
    case (state_q)
      PWR_PD_ENTER: pwr_bke_cmd.op = ROW_PDE;
      PWR_PD_EXIT:  pwr_bke_cmd.op = ROW_PDX;
      PWR_SR_ENTER: pwr_bke_cmd.op = ROW_SRE;
      PWR_SR_EXIT:  pwr_bke_cmd.op = ROW_SRX;
      default: begin
        pwr_bke_cmd.op    = ROW_NOP;
        pwr_bke_cmd_valid = 1'b0;
      end
    endcase
  end

  // Commands stop from the entry request until the exit command is out, so
  // nothing can share a cycle with PDE, PDX, SRE or SRX. A channel that waits
  // for the timing-set load is not held, so that it keeps paying refreshes.
  assign pwr_bke_hold = state_q == PWR_TRAIN || state_q == PWR_TSET_MRW || low_power
      || state_q == PWR_SR_ENTER || state_q == PWR_SR || state_q == PWR_SR_EXIT;
  assign pwr_txq_stop = state_q != PWR_RUN;
  assign pwr_bke_close_all = state_q == PWR_QUIESCE || state_q == PWR_TSET
      || state_q == PWR_PD_ENTER || state_q == PWR_SR_ENTER;
  assign pwr_ref_pay = state_q == PWR_QUIESCE || state_q == PWR_TSET || state_q == PWR_SR_PAY;
  assign pwr_ref_freeze = state_q == PWR_SR || state_q == PWR_SR_EXIT;
  assign pwr_ref_sr_exit = state_q == PWR_SR_EXIT && bke_pwr_cmd_ready;
  assign pwr_ref_restart = pwr_ref_sr_exit && !for_sr_q;
  assign pwr_ref_chan_idle = state_q == PWR_RUN && traffic_idle;

  // The scrub interval runs on in power-down, so that a read falling due there wakes the channel.
  // The read itself waits for normal operation, which comes after PDX.
  assign pwr_dp_scrub_hold = !(state_q == PWR_RUN || low_power);

  // A self-refresh entered for a frequency switch has for_sr_q clear. Its
  // acknowledge starts in the cycle after SRE is on the DFI and lasts through
  // the exit, the refreshes owed after it and the mode-register writes.
  logic switch_sr;
  logic switch_ack_q;

  assign switch_sr = !for_sr_q
      && (state_q == PWR_SR || state_q == PWR_SR_EXIT || state_q == PWR_SR_PAY);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      switch_ack_q <= 1'b0;
    end else begin
      switch_ack_q <= switch_sr;
    end
  end

  // a channel that has not acknowledged ignores a load
  assign pwr_ini_tset_load = grp_chn_tset_load
      && (state_q == PWR_TSET || (state_q == PWR_SR && chn_grp_tset_ack));
  assign pwr_ini_mrw_en = state_q == PWR_TSET_MRW;

  // The bank engine takes the hold a cycle late, so a refresh it decides in the first training
  // cycle is on the bus in the second. The acknowledge waits for the third.
  logic [1:0] train_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      train_wait_q <= '0;
    end else if (state_q != PWR_TRAIN) begin
      train_wait_q <= '0;
    end else if (train_wait_q != 2'd2) begin
      train_wait_q <= train_wait_q + 2'd1;
    end
  end

  assign dfi_phymstr_ack = state_q == PWR_TRAIN && train_wait_q == 2'd2;
  assign chn_grp_tset_ack = state_q == PWR_TSET || state_q == PWR_TSET_MRW
      || (switch_sr && switch_ack_q);

  always_comb begin
    case (state_q)
      PWR_PD, PWR_PD_EXIT: chn_grp_pwr_state = PWR_POWER_DOWN;
      PWR_SR, PWR_SR_EXIT: chn_grp_pwr_state = PWR_SELF_REF;
      default:             chn_grp_pwr_state = PWR_ACTIVE;
    endcase
  end

endmodule
