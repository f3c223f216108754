module tb;
  import lbn_pkg::*;

  // dut ports
  logic clk;
  logic rst_n;
  timing_t timing;
  ctrl_cfg_t cfg;
  logic tset_req;
  logic tset_load;
  logic tset_switch;
  logic clk_ready;
  logic tset_ack;
  pwr_state_e pwr_req;
  pwr_state_e pwr_state;
  logic dfi_reset_n;
  logic dfi_init_start;
  logic dfi_init_complete;
  logic phymstr_req;
  logic phymstr_ack;
  logic up_init_busy;
  logic mnt_ing_busy;
  logic txq_stop;
  logic scrub_ready;
  logic scrub_hold;
  logic rd_restart;
  logic adm_valid;
  bq_entry_t adm;
  logic cmd_valid;
  logic cmd_ready;
  mnt_cmd_t cmd;
  logic [NUM_BANKS-1:0] ref_req;
  logic [NUM_BANKS-1:0] ref_urgent;
  logic [NUM_BANKS-1:0] rfm_req;
  logic refab_req;
  logic close_all;
  logic hold;
  logic refpb_done;
  bank_t refpb_bank;
  logic refab_done;
  logic bke_idle;

  initial clk = 1'b0;
  always #10 clk = ~clk;

  lbn_maint #(
      .ECC_EN(1'b1),
      .RFM_EN(1'b1)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .grp_chn_timing     (timing),
      .grp_chn_cfg        (cfg),
      .grp_chn_fill_rows  (17'd0),
      .grp_chn_tset_req   (tset_req),
      .grp_chn_tset_load  (tset_load),
      .grp_chn_tset_switch(tset_switch),
      .grp_chn_clk_ready  (clk_ready),
      .chn_grp_tset_ack   (tset_ack),
      .grp_chn_pwr_req    (pwr_req),
      .chn_grp_pwr_state  (pwr_state),
      .dfi_reset_n        (dfi_reset_n),
      .dfi_init_start     (dfi_init_start),
      .dfi_init_complete  (dfi_init_complete),
      .dfi_phymstr_req    (phymstr_req),
      .dfi_phymstr_ack    (phymstr_ack),
      .dfi_temp_rate      (TEMP_RATE_1X),
      .up_init_busy       (up_init_busy),
      .up_req_valid       (1'b0),
      .ing_mnt_busy       (1'b0),
      .mnt_ing_busy       (mnt_ing_busy),
      .txq_mnt_empty      (1'b1),
      .txq_bke_pend_hit   ('0),
      .txq_bke_pend_miss  ('0),
      .mnt_txq_stop       (txq_stop),
      .dp_mnt_scrub_valid (1'b0),
      .mnt_dp_scrub_ready (scrub_ready),
      .dp_mnt_scrub_addr  ('0),
      .mnt_dp_scrub_hold  (scrub_hold),
      .dp_mnt_busy        (1'b0),
      .mnt_dp_rd_restart  (rd_restart),
      .mnt_bke_adm_valid  (adm_valid),
      .bke_mnt_adm_ready  (1'b0),
      .mnt_bke_adm        (adm),
      .mnt_bke_cmd_valid  (cmd_valid),
      .bke_mnt_cmd_ready  (cmd_ready),
      .mnt_bke_cmd        (cmd),
      .mnt_bke_ref_req    (ref_req),
      .mnt_bke_ref_urgent (ref_urgent),
      .mnt_bke_rfm_req    (rfm_req),
      .mnt_bke_refab_req  (refab_req),
      .mnt_bke_close_all  (close_all),
      .mnt_bke_hold       (hold),
      .bke_mnt_refpb_done (refpb_done),
      .bke_mnt_refpb_bank (refpb_bank),
      .bke_mnt_refab_done (refab_done),
      .bke_mnt_rfm_done   (1'b0),
      .bke_mnt_rfm_bank   ('0),
      .bke_mnt_act        (1'b0),
      .bke_mnt_act_bank   ('0),
      .bke_mnt_idle       (bke_idle),
      .bke_mnt_bank_qempty('1),
      .bke_mnt_bank_open  ('0)
  );

  // bookkeeping

  int unsigned seed;
  string test_name;
  longint now;
  int errors;
  int switches_done;

  function automatic void fail(input string what);
    errors++;
    if (errors <= 30) $display("ERROR at cycle %0d: %s", now, what);
  endfunction

  function automatic int pick(input int low, input int high);
    return int'($urandom_range(high, low));
  endfunction

  function automatic longint cycles_of(input int tck);
    return (longint'(tck) + 1) / 2;
  endfunction

  function automatic longint max2(input longint first, input longint second);
    return first > second ? first : second;
  endfunction

  // Set B of the frequency switch, a 450 MHz DRAM clock. Set A is the reset set.
  function automatic timing_t set_b();
    timing_t value;
    value = '{
        t_rc: 8'd21,
        t_ras: 8'd14,
        t_rp: 8'd8,
        t_rrd: 8'd1,
        t_faw: 8'd8,
        t_ccd: 8'd1,
        t_rcd_rd: 8'd8,
        t_rcd_wr: 8'd3,
        t_rl: 8'd9,
        t_wl: 8'd7,
        t_wtr: 8'd2,
        t_rtp: 8'd2,
        t_wr: 8'd9,
        t_rtrs: 8'd1,
        t_rrefd: 8'd4,
        t_mrd: 8'd5,
        t_xp: 8'd4,
        t_rfc_pb: 10'd126,
        t_rfc_ab: 10'd171,
        t_rfm_pb: 10'd90,
        t_xs: 10'd176,
        t_refi_pb: 12'd219,
        t_refi: 12'd1755,
        dfi_t_rddata_en: 5'd4,
        dfi_t_wrdata: 5'd3,
        dfi_t_rdlat_max: 5'd16
    };
    return value;
  endfunction

  // stand-in for the bank engine and the scheduler, idle except for refresh

  bit in_sr;
  bit in_pd;
  bit refab_owed;
  bit refresh_off;
  longint cmd_until;
  longint refab_until;
  longint bank_until[NUM_BANKS];
  longint busy_until;
  bit grant_refpb;
  int grant_refpb_bank;
  bit grant_refab;
  int init_complete_delay;

  function automatic bit rested();
    for (int bank = 0; bank < NUM_BANKS; bank++) if (now < bank_until[bank]) return 1'b0;
    return now >= cmd_until && now >= refab_until;
  endfunction

  function automatic void answer();
    cmd_ready = 1'b0;
    if (cmd_valid && rested()) begin
      case (cmd.op)
        ROW_SRX: cmd_ready = in_sr;
        ROW_PDX: cmd_ready = in_pd;
        default: cmd_ready = !in_sr && !in_pd;
      endcase
    end
  endfunction

  function automatic void engine_step();
    grant_refpb = 1'b0;
    grant_refab = 1'b0;
    if (cmd_ready) begin
      case (cmd.op)
        ROW_MRW: cmd_until = now + 1 + cycles_of(int'(timing.t_mrd));
        ROW_PDE: in_pd = 1'b1;
        ROW_PDX: begin
          in_pd = 1'b0;
          cmd_until = now + 1 + cycles_of(int'(timing.t_xp));
        end
        ROW_SRE: begin
          in_sr = 1'b1;
          cmd_until = now + 1 + cycles_of(int'(timing.t_xs));
        end
        ROW_SRX: begin
          in_sr = 1'b0;
          refab_owed = 1'b1;
          cmd_until = now + 1 + cycles_of(int'(timing.t_xs));
        end
        default: fail($sformatf("unexpected command %s on the maintenance port", cmd.op.name()));
      endcase
      return;
    end
    if (hold || in_sr || in_pd || refresh_off || now < cmd_until || now < refab_until) return;
    if (refab_req) begin
      if (!rested()) return;
      grant_refab = 1'b1;
      refab_owed  = 1'b0;
      refab_until = now + cycles_of(int'(timing.t_rfc_ab));
      return;
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if ((ref_req[bank] || ref_urgent[bank]) && now >= bank_until[bank]) begin
        grant_refpb = 1'b1;
        grant_refpb_bank = bank;
        bank_until[bank] = now + cycles_of(int'(timing.t_rfc_pb));
        return;
      end
    end
  endfunction

  function automatic void apply_edge();
    refpb_done = grant_refpb;
    refpb_bank = bank_t'(grant_refpb_bank);
    refab_done = grant_refab;
    bke_idle   = now >= busy_until;
    // the PHY locks whether or not it has seen dfi_init_start fall
    if (!dfi_init_complete) begin
      if (init_complete_delay > 0) init_complete_delay--;
      else dfi_init_complete = 1'b1;
    end
  endfunction

  // events and the rules that hold in every cycle

  // Refresh debt from the specification: tick k is due to bank k mod 8, and
  // a refresh takes one off unless the bank is at the pull-in limit.
  int debt[NUM_BANKS];
  longint tick_count;
  bit prev_quiet;
  bit prev_sre_shown;
  bit prev_srx_shown;
  bit prev_ack;
  bit prev_train_ack;
  bit prev_stop;

  longint stop_rises[$];
  longint first_quiet;
  longint sre_shown[$];
  longint sre_taken[$];
  longint srx_shown[$];
  longint srx_taken[$];
  longint pdx_taken[$];
  longint refab_bus[$];
  longint ticks[$];
  longint mrw_taken[$];
  logic [15:0] mrw_arg[$];
  longint ack_rises[$];
  longint ack_falls[$];
  longint train_rises[$];

  function automatic void clear_log();
    stop_rises.delete();
    first_quiet = -1;
    sre_shown.delete();
    sre_taken.delete();
    srx_shown.delete();
    srx_taken.delete();
    pdx_taken.delete();
    refab_bus.delete();
    ticks.delete();
    mrw_taken.delete();
    mrw_arg.delete();
    ack_rises.delete();
    ack_falls.delete();
    train_rises.delete();
  endfunction

  function automatic bit owes();
    for (int bank = 0; bank < NUM_BANKS; bank++) if (debt[bank] > 0) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void observe();
    bit tick = dut.u_refresh.tick;  // the only internal signal the testbench reads
    bit sre_now = cmd_valid && cmd.op == ROW_SRE;
    bit srx_now = cmd_valid && cmd.op == ROW_SRX;

    if (!up_init_busy) begin
      if (in_sr && cmd_valid && cmd.op != ROW_SRX)
        fail($sformatf("%s presented in self-refresh", cmd.op.name()));
      if (cmd_valid && cmd.op == ROW_MRW && (in_sr || refab_owed))
        fail("MRW presented in self-refresh or before the REFab after it");
      if (cmd_valid && cmd.op == ROW_MRW && !hold) fail("MRW presented without the hold");
      if ((pwr_state == PWR_SELF_REF) != in_sr) fail("self-refresh misreported");
      if ((pwr_state == PWR_POWER_DOWN) != in_pd) fail("power-down misreported");
      if (in_sr && tick) fail("refresh tick in self-refresh");
      if (sre_now && !prev_sre_shown && !prev_quiet)
        fail("SRE presented before the channel was quiet");
    end
    if (tset_ack && phymstr_ack) fail("both acknowledges high");
    if (rd_restart != (tset_ack || phymstr_ack)) fail("read restart differs from the acknowledges");
    if (tset_ack && !txq_stop) fail("grants allowed during the timing-set acknowledge");
    if (tset_ack && tset_switch && !scrub_hold) fail("scrub reads allowed during a switch");

    if (sre_now && !prev_sre_shown) sre_shown.push_back(now);
    if (srx_now && !prev_srx_shown) srx_shown.push_back(now);
    if (cmd_valid && cmd_ready) begin
      if (cmd.op == ROW_SRE) sre_taken.push_back(now);
      if (cmd.op == ROW_SRX) srx_taken.push_back(now);
      if (cmd.op == ROW_PDX) pdx_taken.push_back(now);
      if (cmd.op == ROW_MRW && !up_init_busy) begin
        mrw_taken.push_back(now);
        mrw_arg.push_back(cmd.arg);
      end
    end
    if (refab_done) refab_bus.push_back(now);
    if (tick) ticks.push_back(now);
    if (tset_ack && !prev_ack) ack_rises.push_back(now);
    if (!tset_ack && prev_ack) ack_falls.push_back(now);
    if (phymstr_ack && !prev_train_ack) train_rises.push_back(now);
    if (txq_stop && !prev_stop) stop_rises.push_back(now);

    if (first_quiet < 0 && stop_rises.size() > 0 && now > stop_rises[0] && bke_idle && !owes())
      first_quiet = now;
    prev_quiet = bke_idle && !owes();
    prev_sre_shown = sre_now && !cmd_ready;
    prev_srx_shown = srx_now && !cmd_ready;
    prev_ack = tset_ack;
    prev_train_ack = phymstr_ack;
    prev_stop = txq_stop;

    // debt after this cycle's tick and refresh reports
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bit due = tick && (!cfg.ref_pb_en || tick_count % longint'(NUM_BANKS) == longint'(bank));
      bit refreshed = refab_done || (refpb_done && int'(refpb_bank) == bank);
      if (due && !refreshed) debt[bank]++;
      if (refreshed && !due && debt[bank] > -int'(cfg.ref_pullin_max)) debt[bank]--;
    end
    if (tick) tick_count++;
  endfunction

  bit sim_on;

  always @(negedge clk) begin
    if (sim_on) begin
      answer();
      observe();
      engine_step();
    end
  end

  always @(posedge clk) begin
    #2;
    if (sim_on) begin
      now++;
      apply_edge();
    end
  end

  // tests change inputs just after the stand-in's own updates
  task automatic step();
    @(posedge clk);
    #4;
  endtask

  task automatic run(input int cycles);
    repeat (cycles) step();
  endtask

  task automatic wait_for_state(input pwr_state_e state, input int limit, input string what);
    for (int count = 0; count < limit && pwr_state != state; count++) step();
    if (pwr_state != state) fail($sformatf("%s not reached", what));
  endtask

  task automatic wait_for_ack(input bit level, input int limit, input string what);
    for (int count = 0; count < limit && tset_ack != level; count++) step();
    if (tset_ack != level) fail($sformatf("%s", what));
  endtask

  // reset

  task automatic reset_only(input bit ready, input int complete_delay);
    @(negedge clk);
    sim_on = 1'b0;
    rst_n = 1'b0;
    timing = TIMING_DEFAULT;
    tset_req = 1'b0;
    tset_load = 1'b0;
    tset_switch = 1'b0;
    clk_ready = ready;
    pwr_req = PWR_ACTIVE;
    phymstr_req = 1'b0;
    dfi_init_complete = 1'b0;
    init_complete_delay = complete_delay;
    in_sr = 1'b0;
    in_pd = 1'b0;
    refab_owed = 1'b0;
    refresh_off = 1'b0;
    cmd_until = 0;
    refab_until = 0;
    busy_until = 0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_until[bank] = 0;
      debt[bank] = 0;
    end
    tick_count = 0;
    grant_refpb = 1'b0;
    grant_refpb_bank = 0;
    grant_refab = 1'b0;
    refpb_done = 1'b0;
    refpb_bank = '0;
    refab_done = 1'b0;
    bke_idle = 1'b1;
    cmd_ready = 1'b0;
    prev_quiet = 1'b0;
    prev_sre_shown = 1'b0;
    prev_srx_shown = 1'b0;
    prev_ack = 1'b0;
    prev_train_ack = 1'b0;
    prev_stop = 1'b1;
    clear_log();
    repeat (3) @(negedge clk);
    if (!dfi_init_start || dfi_reset_n || tset_ack) fail("outputs not reset");
    rst_n = 1'b1;
    @(posedge clk);
    #4;
    sim_on = 1'b1;
  endtask

  task automatic reset_and_init();
    reset_only(1'b1, pick(3, 30));
    for (int count = 0; count < 5000 && up_init_busy; count++) step();
    if (up_init_busy) fail("initialization did not end");
    run(200);
  endtask

  // scenarios

  // dfi_init_start falls in the cycle after the clock is ready, and step 1 ends
  // at the first dfi_init_complete from the second cycle after the fall. The
  // device reset is released 451 cycles after step 1 ends.
  task automatic clock_case();
    for (int round = 0; round < 3; round++) begin
      longint low_cycle;
      longint end_cycle;
      longint release_cycle;
      int ready_wait = pick(50, 400);
      bit complete_late = round == 1;

      reset_only(1'b0, complete_late ? ready_wait + pick(10, 100) : pick(1, 20));
      for (int count = 0; count < ready_wait; count++) begin
        if (!dfi_init_start || dfi_reset_n)
          fail("initialization left step 1 before the clock was ready");
        step();
      end
      clk_ready = 1'b1;
      if (!dfi_init_start) fail("dfi_init_start fell before the clock was ready");
      step();
      if (dfi_init_start) fail("dfi_init_start stays high with the clock ready");
      low_cycle = now;
      end_cycle = -1;
      while (!dfi_reset_n && now - low_cycle < 1000) begin
        if (dfi_init_start) fail("dfi_init_start rose again in initialization");
        if (end_cycle < 0 && now >= low_cycle + 2 && dfi_init_complete) end_cycle = now;
        step();
      end
      release_cycle = now;
      if (end_cycle < 0) fail("no dfi_init_complete taken");
      else if (release_cycle - end_cycle != 451)
        fail($sformatf("device reset released %0d cycles after step 1", release_cycle - end_cycle));
      for (int count = 0; count < 5000 && up_init_busy; count++) step();
      if (up_init_busy) fail("initialization did not end");

      // the clock input is only looked at in step 1
      clk_ready = 1'b0;
      run(300);
      if (dfi_init_start || !dfi_reset_n || up_init_busy)
        fail("the clock input changed a running channel");
      clk_ready = 1'b1;
    end
  endtask

  // raise a switch request and return the cycle SRE was taken
  task automatic request_switch(output longint sre_cycle);
    int sre_before = sre_taken.size();
    tset_req = 1'b1;
    tset_switch = 1'b1;
    for (int count = 0; count < 20000 && sre_taken.size() == sre_before; count++) step();
    if (sre_taken.size() == sre_before) begin
      fail("no SRE for the switch");
      sre_cycle = now;
      return;
    end
    sre_cycle = sre_taken[$];
    run(3);
    if (ack_rises.size() == 0 || ack_rises[$] != sre_cycle + 2)
      fail("switch not acknowledged in the cycle after SRE is on the DFI");
  endtask

  // Drop the request and check the exit. A refused switch has no load and
  // load_cycle < 0. Returns the cycle SRX was taken.
  task automatic release_switch(input longint sre_cycle, input longint load_cycle,
                                input timing_t set_before, input bit change_switch,
                                output longint srx_cycle);
    longint drop_cycle;
    longint first_srx;
    longint start_cycle = load_cycle >= 0 ? load_cycle : sre_cycle;
    longint xs = load_cycle >= 0 ? longint'(timing.t_xs) : longint'(set_before.t_xs);
    int srx_before = srx_taken.size();
    logic [7:0] expected_addr[$];
    logic [7:0] expected_value[$];

    tset_req = 1'b0;
    if (change_switch) tset_switch = 1'b0;
    drop_cycle = now;
    for (int count = 0; count < 2000 && srx_taken.size() == srx_before; count++) step();
    if (srx_taken.size() == srx_before) begin
      fail("no SRX after the switch request fell");
      srx_cycle = now;
      return;
    end
    srx_cycle = srx_taken[$];
    first_srx = srx_shown[$];

    // SRX once the request has fallen and tXS has passed since SRE or the load
    if (first_srx != max2(drop_cycle + 1, start_cycle + xs / 2 + 3)) begin
      fail($sformatf(
           "SRX presented in cycle %0d, expected %0d (request fell in %0d, start %0d, tXS %0d)",
           first_srx,
           max2(
               drop_cycle + 1, start_cycle + xs / 2 + 3
           ),
           drop_cycle,
           start_cycle,
           xs
           ));
    end
    // the acknowledge falls after the REFab, the debts and the writes
    wait_for_ack(1'b0, 3000, "acknowledge still high after the switch");
    run(2);
    if (refab_bus.size() == 0 || refab_bus[$] <= srx_cycle + 1)
      fail("no REFab after the switch's SRX");
    for (int index = 0; index < 3; index++) begin
      if (load_cycle >= 0) begin
        logic [7:0] old_value = index == 0 ? set_before.t_rl : index == 1 ? set_before.t_wl
            : set_before.t_wr;
        logic [7:0] new_value = index == 0 ? timing.t_rl : index == 1 ? timing.t_wl : timing.t_wr;
        if (old_value != new_value) begin
          expected_addr.push_back(index == 0 ? MR_RL : index == 1 ? MR_WL : MR_WR);
          expected_value.push_back(new_value);
        end
      end
    end
    if (mrw_taken.size() != expected_addr.size()) begin
      fail($sformatf(
           "%0d mode-register writes, expected %0d", mrw_taken.size(), expected_addr.size()));
    end else begin
      for (int index = 0; index < mrw_taken.size(); index++) begin
        if (mrw_arg[index] != {expected_addr[index], expected_value[index]})
          fail($sformatf(
               "write %0d is %04h, expected %02h%02h",
               index,
               mrw_arg[index],
               expected_addr[index],
               expected_value[index]
               ));
        if (refab_bus.size() == 0 || mrw_taken[index] <= refab_bus[$])
          fail("mode-register write before the REFab after self-refresh");
      end
    end
    if (ack_falls.size() == 0) begin
      fail("acknowledge never fell");
    end else if (mrw_taken.size() > 0) begin
      if (ack_falls[$] != mrw_taken[$] + 1)
        fail("acknowledge did not fall in the cycle after the last write");
    end else if (refab_bus.size() > 0
        && (ack_falls[$] <= refab_bus[$] || ack_falls[$] > refab_bus[$] + 3)) begin
      fail($sformatf("acknowledge fell %0d cycles after the REFab", ack_falls[$] - refab_bus[$]));
    end

    // Refresh restarts at the exit: no tick from SRE to the cycle SRX is on
    // the DFI, a tick in the cycle after it, then one interval of the set in
    // force to the next.
    begin
      longint interval = cfg.ref_pb_en ? longint'(timing.t_refi_pb) : longint'(timing.t_refi);
      longint next_low = srx_cycle + 2 + (interval + 1) / 2 - 1;
      longint next_high = srx_cycle + 2 + interval / 2;
      bit restart_seen = 1'b0;
      bit next_seen = 1'b0;
      run(int'(interval / 2) + 20);
      foreach (ticks[index]) begin
        if (ticks[index] > sre_cycle && ticks[index] <= srx_cycle + 1)
          fail($sformatf("tick in cycle %0d, inside the switch", ticks[index]));
        if (ticks[index] == srx_cycle + 2) restart_seen = 1'b1;
        if (ticks[index] > srx_cycle + 2 && !next_seen) begin
          next_seen = 1'b1;
          if (ticks[index] < next_low || ticks[index] > next_high)
            fail($sformatf(
                 "next tick %0d cycles after the restart, interval %0d tCK",
                 ticks[index] - srx_cycle - 2,
                 interval
                 ));
        end
      end
      if (!restart_seen) fail("no tick in the cycle after SRX is on the DFI");
      if (!next_seen) fail("no tick after the restart");
    end
    switches_done++;
  endtask

  // A switch with a load that changes every latency, and training and power
  // requests while it runs.
  task automatic switch_case(input int rounds);
    for (int round = 0; round < rounds; round++) begin
      longint sre_cycle;
      longint load_cycle;
      longint srx_cycle;
      longint stop_cycle;
      timing_t old_set;
      bit train = round % 2 == 0;

      cfg.pd_en = 1'b0;
      reset_and_init();
      run(pick(100, 3000));
      clear_log();

      // the quiesce starts in the cycle after the request and SRE follows the quiet point
      request_switch(sre_cycle);
      stop_cycle = stop_rises.size() > 0 ? stop_rises[0] : 0;
      if (sre_shown.size() == 0 || sre_shown[0] != first_quiet + 1)
        fail($sformatf(
             "SRE presented in cycle %0d, quiesce from %0d, quiet from %0d",
             sre_shown.size() > 0 ? sre_shown[0] : -1,
             stop_cycle,
             first_quiet
             ));
      if (pwr_state != PWR_SELF_REF) fail("switch not in self-refresh");

      // requests that the switch ignores
      if (train) phymstr_req = 1'b1;
      for (int count = 0; count < 6; count++) begin
        pwr_req = pwr_state_e'(pick(0, 2));
        run(pick(1, 10));
        if (!tset_ack || phymstr_ack || pwr_state != PWR_SELF_REF || srx_shown.size() != 0)
          fail("the switch did not ignore a training or power-state request");
      end
      pwr_req = PWR_ACTIVE;

      // load in self-refresh, then the clock change and the PHY relock
      run(pick(0, 20));
      old_set = timing;
      timing = set_b();
      tset_load = 1'b1;
      load_cycle = now;
      step();
      tset_load = 1'b0;
      run(pick(1, 160));
      if (!tset_ack || mrw_taken.size() != 0 || srx_shown.size() != 0)
        fail("the channel left the switch before the request fell");
      release_switch(sre_cycle, load_cycle, old_set, round % 3 == 0, srx_cycle);
      if (train) begin
        if (train_rises.size() == 0 || train_rises[0] <= ack_falls[$])
          fail("training not served after the switch");
        phymstr_req = 1'b0;
        run(50);
      end

      // and back to set A with the next switch
      clear_log();
      request_switch(sre_cycle);
      run(pick(2, 30));
      old_set = timing;
      timing = TIMING_DEFAULT;
      tset_load = 1'b1;
      load_cycle = now;
      step();
      tset_load = 1'b0;
      run(pick(1, 300));
      release_switch(sre_cycle, load_cycle, old_set, 1'b0, srx_cycle);

      // a held self-refresh request is served once the switch has ended
      pwr_req = PWR_SELF_REF;
      wait_for_state(PWR_SELF_REF, 3000, "self-refresh after the switch");
      pwr_req = PWR_ACTIVE;
      wait_for_state(PWR_ACTIVE, 3000, "exit after the switch");
      run(500);
    end
  endtask

  // loads that change one latency or none
  task automatic partial_case();
    longint  sre_cycle;
    longint  load_cycle;
    longint  srx_cycle;
    timing_t old_set;
    cfg.pd_en = 1'b0;
    reset_and_init();
    for (int round = 0; round < 4; round++) begin
      run(pick(200, 2000));
      clear_log();
      request_switch(sre_cycle);
      run(pick(0, 10));
      old_set = timing;
      if (round % 2 == 0) timing.t_wl = timing.t_wl + 8'd1;
      timing.t_xs = 10'(pick(60, 400));
      timing.t_refi_pb = 12'(pick(150, 500));
      tset_load = 1'b1;
      load_cycle = now;
      step();
      tset_load = 1'b0;
      run(pick(1, 250));
      release_switch(sre_cycle, load_cycle, old_set, 1'b0, srx_cycle);
    end
  endtask

  // a refused switch: the request falls without a load, the old set stays
  task automatic refused_case();
    longint sre_cycle;
    longint srx_cycle;
    cfg.pd_en = 1'b0;
    reset_and_init();
    for (int round = 0; round < 4; round++) begin
      timing_t old_set = timing;
      run(pick(100, 2000));
      clear_log();
      request_switch(sre_cycle);
      run(pick(1, 250));
      release_switch(sre_cycle, -1, old_set, 1'b1, srx_cycle);
      if (timing != old_set) fail("refused switch changed the set");
    end
  endtask

  // a channel in power-down or self-refresh leaves it old_set the switch
  task automatic low_power_case();
    longint  sre_cycle;
    longint  srx_cycle;
    timing_t old_set;
    reset_and_init();

    cfg.pd_en   = 1'b1;
    cfg.pd_idle = 10'd20;
    wait_for_state(PWR_POWER_DOWN, 20000, "power-down");
    clear_log();
    request_switch(sre_cycle);
    if (pdx_taken.size() != 1 || pdx_taken[0] > sre_taken[0]) fail("switch without PDX first");
    cfg.pd_en = 1'b0;
    old_set   = timing;
    run(pick(5, 200));
    release_switch(sre_cycle, -1, old_set, 1'b0, srx_cycle);

    pwr_req = PWR_SELF_REF;
    wait_for_state(PWR_SELF_REF, 5000, "self-refresh");
    run(pick(1, 300));
    clear_log();
    request_switch(sre_cycle);
    if (srx_taken.size() != 1 || sre_taken.size() != 1 || srx_taken[0] > sre_taken[0])
      fail("switch without SRX of the self-refresh it met");
    if (refab_bus.size() == 0 || refab_bus[0] > sre_taken[0])
      fail("switch entered self-refresh without the REFab owed after the first");
    if (ack_rises.size() != 1 || ack_rises[0] < sre_taken[0])
      fail("switch acknowledged in the self-refresh it met");
    pwr_req = PWR_ACTIVE;
    run(pick(5, 200));
    srx_taken.delete();
    srx_shown.delete();
    refab_bus.delete();
    release_switch(sre_cycle, -1, old_set, 1'b0, srx_cycle);
    run(500);
  endtask

  // debt owed at the request is paid old_set SRE, and training goes first
  task automatic debt_case();
    longint  sre_cycle;
    longint  srx_cycle;
    timing_t old_set;
    // without pull-in every bank starts at a debt of 0
    cfg.pd_en = 1'b0;
    cfg.ref_pullin_max = 4'd0;
    reset_and_init();
    for (int round = 0; round < 3; round++) begin
      refresh_off = 1'b1;
      run(pick(2, 4) * 8 * int'(timing.t_refi_pb) / 2);
      if (!owes()) fail("no debt built up");
      clear_log();
      tset_req = 1'b1;
      tset_switch = 1'b1;
      phymstr_req = round != 0;
      busy_until = now + longint'(pick(0, 40));
      step();
      refresh_off = 1'b0;
      if (round != 0) begin
        for (int count = 0; count < 5000 && !phymstr_ack; count++) step();
        if (!phymstr_ack) fail("training not acknowledged ahead of the switch");
        if (sre_shown.size() != 0) fail("SRE before the training window");
        run(pick(10, 100));
        phymstr_req = 1'b0;
      end
      request_switch(sre_cycle);
      old_set = timing;
      run(pick(1, 200));
      release_switch(sre_cycle, -1, old_set, 1'b0, srx_cycle);
    end
    cfg.ref_pullin_max = CTRL_CFG_DEFAULT.ref_pullin_max;
  endtask


  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    void'($urandom(seed));
    errors = 0;
    now = 0;
    switches_done = 0;
    cfg = CTRL_CFG_DEFAULT;
    rst_n = 1'b0;
    sim_on = 1'b0;

    case (test_name)
      "clock": clock_case();
      "switch": switch_case(6);
      "partial": partial_case();
      "refused": refused_case();
      "low_power": low_power_case();
      "debt": debt_case();
      default: begin
        clock_case();
        switch_case(4);
        partial_case();
        refused_case();
        low_power_case();
        debt_case();
      end
    endcase

    if (test_name != "clock" && switches_done == 0) fail("no switch was checked");
    if (errors == 0)
      $display("PASS: %s, seed %0d, %0d switches, %0d cycles", test_name, seed, switches_done, now);
    else $fatal(1, "FAIL: %s, %0d errors", test_name, errors);
    $finish;
  end

endmodule
