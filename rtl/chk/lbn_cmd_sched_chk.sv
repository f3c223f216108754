module lbn_cmd_sched_chk
  import lbn_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input row_cmd_t                      dfi_row_cmd_p0,
    input row_cmd_t                      dfi_row_cmd_p1,
    input col_cmd_t                      dfi_col_cmd_p0,
    input col_cmd_t                      dfi_col_cmd_p1,
    input logic                          mnt_bke_cmd_valid,
    input logic                          bke_mnt_cmd_ready,
    input mnt_cmd_t                      mnt_bke_cmd,
    input logic                          cmd_go,
    input logic                          maint_go,
    input logic                          maint_slot,
    input logic                          maint_exclusive,
    input logic                          act_go,
    input logic                          act_slot,
    input logic     [NUM_BANKS-1:0]      act_grant,
    input logic                          pre_go,
    input logic                          pre_slot,
    input logic     [NUM_BANKS-1:0]      pre_grant,
    input logic     [NUM_BANKS-1:0]      ref_grant,
    input logic                          line_valid,
    input logic                          line_slot,
    input logic     [NUM_BANKS-1:0]      line_grant,
    input logic     [          1:0]      col_left_q,
    input logic                          line_write,
    input logic                          col_write_q,
    input logic     [NUM_BANKS-1:0]      ap_grant,
    input logic                          prea_grant,
    input logic                          refab_grant,
    input logic     [NUM_BANKS-1:0]      refpb_grant,
    input logic     [NUM_BANKS-1:0]      rfm_grant,
    input logic     [NUM_BANKS-1:0]      eng_sch_ref_urgent,
    input logic     [NUM_BANKS-1:0]      act_cand1,
    input logic                          faw_ok,
    input logic                          rrd_ok,
    input logic                          rrefd_ok,
    input logic                          any_ok,
    input logic     [NUM_BANKS-1:0]      eng_sch_head_load,
    input logic     [NUM_BANKS-1:0]      eng_sch_col_req,
    input logic     [NUM_BANKS-1:0]      eng_sch_col_write,
    input logic     [NUM_BANKS-1:0]      eng_sch_col_critical,
    input logic     [          4:0]      eng_sch_turn_max,
    input logic                          eng_sch_qos_en,
    input logic     [          3:0]      eng_sch_qos_run_max,
    input logic                          eng_sch_hold,
    input logic                          eng_sch_rd_block,
    input logic     [NUM_BANKS-1:0]      turn_hold,
    input timing_t                       timing,
    input logic     [NUM_BANKS-1:0]      line_pick,
    input logic     [NUM_BANKS-1:0][1:0] rd_ok,
    input logic     [NUM_BANKS-1:0][1:0] wr_ok
);

  logic maint_used;
  logic [1:0] row_used;
  logic [1:0] col_used;

  assign maint_used = cmd_go || maint_go;
  assign row_used[0] = (maint_used && !maint_slot) || (act_go && !act_slot)
      || (pre_go && !pre_slot);
  assign row_used[1] = (maint_used && maint_slot) || (act_go && act_slot) || (pre_go && pre_slot);
  assign col_used[0] = col_left_q != 2'd0 || (line_valid && !line_slot);
  assign col_used[1] = col_left_q >= 2'd2 || line_valid;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // known values
  dfi_known_a :
  assert property (!$isunknown({dfi_row_cmd_p0, dfi_row_cmd_p1, dfi_col_cmd_p0, dfi_col_cmd_p1}));

  // at most one ACT per cycle
  one_act_dfi_a :
  assert property (!(dfi_row_cmd_p0.op == ROW_ACT && dfi_row_cmd_p1.op == ROW_ACT));

  one_act_grant_a :
  assert property ($onehot0(act_grant));

  // no two row commands in one slot, maintenance first
  maint_excludes_act_a :
  assert property (maint_used |-> !act_go);

  act_pre_slots_a :
  assert property (act_go && pre_go |-> act_slot != pre_slot);

  maint_pre_slots_a :
  assert property (maint_used && pre_go |-> maint_slot != pre_slot && !maint_exclusive && !cmd_go);

  one_pre_a :
  assert property ($onehot0(pre_grant) && $onehot0(ref_grant));

  // no two column commands in one slot
  line_start_slot_a :
  assert property (line_valid |-> (line_slot ? col_left_q <= 2'd1 : col_left_q == 2'd0));

  one_line_a :
  assert property ($onehot0(line_grant));

  // dfi slots carry NOP when nothing is issued
  row_nop_p0_a :
  assert property (!row_used[0] |=> dfi_row_cmd_p0 == '0);

  row_nop_p1_a :
  assert property (!row_used[1] |=> dfi_row_cmd_p1 == '0);

  col_nop_p0_a :
  assert property (!col_used[0] |=> dfi_col_cmd_p0 == '0);

  col_nop_p1_a :
  assert property (!col_used[1] |=> dfi_col_cmd_p1 == '0);

  row_used_p0_a :
  assert property (row_used[0] |=> dfi_row_cmd_p0.op != ROW_NOP);

  col_used_p0_a :
  assert property (col_used[0] |=> dfi_col_cmd_p0.op != COL_NOP);

  // maintenance command port
  cmd_ready_valid_a :
  assert property (bke_mnt_cmd_ready |-> mnt_bke_cmd_valid);

  cmd_stable_a :
  assert property (mnt_bke_cmd_valid && !bke_mnt_cmd_ready |=> mnt_bke_cmd_valid && $stable(
      mnt_bke_cmd
  ));

  cmd_on_bus_a :
  assert property (bke_mnt_cmd_ready |=> dfi_row_cmd_p0.op == $past(
      mnt_bke_cmd.op
  ) || dfi_row_cmd_p1.op == $past(
      mnt_bke_cmd.op
  ));

  // From SRE on the DFI to SRX on the DFI the device takes no command but SRX.
  logic sre_on_bus;
  logic srx_on_bus;
  logic device_sr_q;

  assign sre_on_bus = dfi_row_cmd_p0.op == ROW_SRE || dfi_row_cmd_p1.op == ROW_SRE;
  assign srx_on_bus = dfi_row_cmd_p0.op == ROW_SRX || dfi_row_cmd_p1.op == ROW_SRX;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      device_sr_q <= 1'b0;
    end else if (sre_on_bus) begin
      device_sr_q <= 1'b1;
    end else if (srx_on_bus) begin
      device_sr_q <= 1'b0;
    end
  end

  sre_alone_a :
  assert property (dfi_row_cmd_p0.op == ROW_SRE |-> dfi_row_cmd_p1 == '0 && dfi_col_cmd_p1 == '0);

  self_refresh_quiet_a :
  assert property (device_sr_q && !srx_on_bus |-> dfi_row_cmd_p0 == '0 && dfi_row_cmd_p1 == '0
      && dfi_col_cmd_p0 == '0 && dfi_col_cmd_p1 == '0);

  self_refresh_exit_first_a :
  assert property (device_sr_q && dfi_row_cmd_p1.op == ROW_SRX |-> dfi_row_cmd_p0 == '0
      && dfi_col_cmd_p0 == '0);

  self_refresh_single_entry_a :
  assert property (device_sr_q |-> !sre_on_bus);

  // Commands to every bank wait for the refresh of each bank. Each bank
  // keeps the DRAM clocks from p0 of the previous DFI cycle to the end of its
  // last REFpb or RFMpb, with the lengths of the set in force when the
  // refresh was decided.
  typedef logic [10:0] clocks_t;

  timing_t timing_q;
  clocks_t [NUM_BANKS-1:0] refresh_left_q;
  clocks_t [NUM_BANKS-1:0] refresh_left;
  row_cmd_t [1:0] row_on_bus;
  logic prea_in_refresh;
  logic pde_in_refresh;
  logic sre_in_refresh;
  logic prea_at_refresh_end;

  always_comb begin
    row_on_bus[0] = dfi_row_cmd_p0;
    row_on_bus[1] = dfi_row_cmd_p1;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      refresh_left[bank] = (refresh_left_q[bank] > clocks_t'(2)) ? refresh_left_q[bank] - clocks_t'(2)
          : '0;
    end
    prea_in_refresh = 1'b0;
    pde_in_refresh = 1'b0;
    sre_in_refresh = 1'b0;
    prea_at_refresh_end = 1'b0;
    for (int slot = 0; slot < 2; slot++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (refresh_left[bank] > clocks_t'(slot)) begin
          if (row_on_bus[slot].op == ROW_PREA) prea_in_refresh = 1'b1;
          if (row_on_bus[slot].op == ROW_PDE) pde_in_refresh = 1'b1;
          if (row_on_bus[slot].op == ROW_SRE) sre_in_refresh = 1'b1;
        end
        if (row_on_bus[slot].op == ROW_PREA && refresh_left_q[bank] == clocks_t'(slot + 2)) begin
          prea_at_refresh_end = 1'b1;
        end
      end
      if (row_on_bus[slot].op == ROW_REFPB
          && clocks_t'(timing_q.t_rfc_pb) + clocks_t'(slot) > refresh_left[row_on_bus[slot].bank]) begin
        refresh_left[row_on_bus[slot].bank] = clocks_t'(timing_q.t_rfc_pb) + clocks_t'(slot);
      end
      if (row_on_bus[slot].op == ROW_RFMPB
          && clocks_t'(timing_q.t_rfm_pb) + clocks_t'(slot) > refresh_left[row_on_bus[slot].bank]) begin
        refresh_left[row_on_bus[slot].bank] = clocks_t'(timing_q.t_rfm_pb) + clocks_t'(slot);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timing_q <= '0;
      refresh_left_q <= '0;
    end else begin
      timing_q <= timing;
      refresh_left_q <= refresh_left;
    end
  end

  prea_after_refresh_a :
  assert property (!prea_in_refresh);

  pde_after_refresh_a :
  assert property (!pde_in_refresh);

  sre_after_refresh_a :
  assert property (!sre_in_refresh);

  // Wait bound of the turnaround counts. Heads are ordered by the cycle in
  // which they were loaded, and by bank in one cycle. A head waits when it
  // asked for its line in the previous cycle. A waiting head that is
  // the oldest waiting head of its direction counts the lines of the other
  // direction that start past it, and its count restarts when it or an older
  // head of its direction starts.
  logic [31:0] cycle_q;
  logic [NUM_BANKS-1:0][31:0] head_cycle_q;
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0] head_older;
  logic [NUM_BANKS-1:0] first_waiting;
  logic [NUM_BANKS-1:0] oldest_waiting;
  logic start_write;
  logic [NUM_BANKS-1:0] passed;
  logic [NUM_BANKS-1:0] restart;
  logic [NUM_BANKS-1:0][7:0] passed_count_q;
  logic [4:0] turn_limit;
  logic [NUM_BANKS-1:0][4:0] limit_max_q;
  logic [NUM_BANKS-1:0][4:0] limit_max;
  logic [NUM_BANKS-1:0] passed_over;
  logic [NUM_BANKS-1:0] at_limit;
  logic [NUM_BANKS-1:0] ready;
  logic [NUM_BANKS-1:0] older_than_oldest;
  logic [NUM_BANKS-1:0] waiting_q;
  logic [NUM_BANKS-1:0] waiting_write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
      head_cycle_q <= '0;
      waiting_q <= '0;
      waiting_write_q <= '0;
    end else begin
      cycle_q <= cycle_q + 32'd1;
      waiting_q <= eng_sch_col_req;
      waiting_write_q <= eng_sch_col_write;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (eng_sch_head_load[bank]) head_cycle_q[bank] <= cycle_q;
      end
    end
  end

  always_comb begin
    for (int first = 0; first < NUM_BANKS; first++) begin
      for (int second = 0; second < NUM_BANKS; second++) begin
        head_older[first][second] = head_cycle_q[first] < head_cycle_q[second]
            || (head_cycle_q[first] == head_cycle_q[second] && first < second);
      end
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      first_waiting[bank]  = waiting_q[bank];
      oldest_waiting[bank] = waiting_q[bank];
      for (int other = 0; other < NUM_BANKS; other++) begin
        if (other != bank && waiting_q[other] && head_older[other][bank]) begin
          oldest_waiting[bank] = 1'b0;
          if (waiting_write_q[other] == waiting_write_q[bank]) first_waiting[bank] = 1'b0;
        end
      end
    end

    start_write = |(line_grant & eng_sch_col_write);
    turn_limit  = (eng_sch_turn_max == 5'd0) ? 5'd1 : eng_sch_turn_max;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      passed[bank] = line_valid && first_waiting[bank]
          && waiting_write_q[bank] != start_write && |(line_grant & head_older[bank]);
      restart[bank] = eng_sch_head_load[bank] || (line_valid && line_grant[bank]);
      for (int other = 0; other < NUM_BANKS; other++) begin
        if (line_valid && line_grant[other] && other != bank && head_older[other][bank]
            && eng_sch_col_write[other] == waiting_write_q[bank]) begin
          restart[bank] = 1'b1;
        end
      end
      limit_max[bank] = (limit_max_q[bank] > turn_limit) ? limit_max_q[bank] : turn_limit;
      passed_over[bank] = passed[bank] && passed_count_q[bank] >= 8'(limit_max[bank]);
      at_limit[bank] = waiting_q[bank] && passed_count_q[bank] >= 8'(turn_limit);
      ready[bank] = eng_sch_col_req[bank] && col_left_q <= 2'd1
          && (eng_sch_col_write[bank] ? wr_ok[bank][1] : rd_ok[bank][1]);
      older_than_oldest[bank] = 1'b0;
      for (int other = 0; other < NUM_BANKS; other++) begin
        if (oldest_waiting[other] && head_older[bank][other]) older_than_oldest[bank] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_count_q <= '0;
      limit_max_q <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (restart[bank]) begin
          passed_count_q[bank] <= '0;
          limit_max_q[bank] <= turn_limit;
        end else begin
          if (passed[bank]) passed_count_q[bank] <= passed_count_q[bank] + 8'd1;
          limit_max_q[bank] <= limit_max[bank];
        end
      end
    end
  end

  // A new turn_max reaches the scheduler one cycle late, so a count is
  // checked against the largest limit set since it began.
  turn_bound_a :
  assert property (passed_over == '0);

  // Read classes. A read head is critical when it was at the front of its
  // queue in the previous cycle with its class set, so a head in its first
  // cycle at the front is ordinary. Only a critical head that also waits
  // holds younger writes.
  function automatic logic [NUM_BANKS-1:0] oldest_of(input logic [NUM_BANKS-1:0] heads,
                                                   input logic [NUM_BANKS-1:0][NUM_BANKS-1:0] older);
    logic [NUM_BANKS-1:0] pick;
    pick = heads;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int other = 0; other < NUM_BANKS; other++) begin
        if (other != bank && heads[other] && older[other][bank]) pick[bank] = 1'b0;
      end
    end
    return pick;
  endfunction

  logic [NUM_BANKS-1:0] head_load_q;
  logic [NUM_BANKS-1:0] class_q;
  logic [NUM_BANKS-1:0] head_critical;
  logic [NUM_BANKS-1:0] critical_waiting;
  logic [NUM_BANKS-1:0] older_critical;
  logic [NUM_BANKS-1:0] class_held;
  logic [NUM_BANKS-1:0] free;
  logic [NUM_BANKS-1:0] free_critical;
  logic [NUM_BANKS-1:0] free_ordinary;
  logic [NUM_BANKS-1:0] older_ordinary_free;
  logic [NUM_BANKS-1:0] oldest_free;
  logic [NUM_BANKS-1:0] oldest_critical;
  logic [NUM_BANKS-1:0] expected_line;
  logic age_ordinary;
  logic class_first;
  logic expected_start;
  logic start_critical;
  logic start_ordinary_read;
  logic start_passing;
  logic [4:0] run_limit;
  logic [4:0] run_limit_q;
  logic [4:0] run_count_q;
  logic [4:0] order_count_q;
  logic [NUM_BANKS-1:0] oldest_unmasked;
  logic start_counted;
  logic [4:0] run_limit_max_q;
  logic [4:0] run_limit_max;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_load_q <= '0;
      class_q <= '0;
    end else begin
      head_load_q <= eng_sch_head_load;
      class_q <= eng_sch_col_critical;
    end
  end

  always_comb begin
    head_critical = class_q & ~head_load_q;
    critical_waiting = waiting_q & ~waiting_write_q & head_critical;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      older_critical[bank] = 1'b0;
      for (int other = 0; other < NUM_BANKS; other++) begin
        if (other != bank && critical_waiting[other] && head_older[other][bank]) begin
          older_critical[bank] = 1'b1;
        end
      end
    end
    class_held = eng_sch_qos_en ? eng_sch_col_write & ~eng_sch_ref_urgent & older_critical : '0;
    free = ready & ~turn_hold & ~class_held;
    free_critical = free & ~eng_sch_col_write & head_critical;
    free_ordinary = free & ~eng_sch_col_write & ~head_critical;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      older_ordinary_free[bank] = 1'b0;
      for (int other = 0; other < NUM_BANKS; other++) begin
        if (other != bank && free_ordinary[other] && head_older[other][bank]) begin
          older_ordinary_free[bank] = 1'b1;
        end
      end
    end
    oldest_free = oldest_of(free, head_older);
    oldest_critical = oldest_of(free_critical, head_older);
    oldest_unmasked = oldest_of(free & ~free_ordinary, head_older);
    age_ordinary = |(oldest_free & free_ordinary);
    class_first = eng_sch_qos_en && |free_critical && order_count_q < run_limit_q;
    expected_line = class_first ? oldest_unmasked : oldest_free;
    expected_start = |expected_line && !eng_sch_hold
        && !(eng_sch_rd_block && !(|(expected_line & eng_sch_col_write)));

    start_critical = line_valid && |(line_grant & head_critical & ~eng_sch_col_write);
    start_ordinary_read = line_valid && |(line_grant & ~head_critical & ~eng_sch_col_write);
    start_passing = start_critical && |(line_grant & older_ordinary_free);
    start_counted = start_critical && class_first && |free_ordinary;
    run_limit = (eng_sch_qos_run_max == 4'd0) ? 5'd1 : {1'b0, eng_sch_qos_run_max};
    run_limit_max = (run_limit_max_q > run_limit) ? run_limit_max_q : run_limit;
  end

  // Two counts. The order count is the rule's run count, which counts the
  // critical starts while any ordinary read head is left out, and steers the
  // expected pick. The pass count takes only the starts past a free older
  // ordinary read, which the bound is about.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_count_q <= '0;
      order_count_q <= '0;
      run_limit_q <= 5'd1;
      run_limit_max_q <= 5'd1;
    end else begin
      run_limit_q <= run_limit;
      if (!eng_sch_qos_en || start_ordinary_read) begin
        run_count_q <= '0;
        order_count_q <= '0;
        run_limit_max_q <= run_limit;
      end else begin
        if (start_passing && run_count_q != 5'd31) run_count_q <= run_count_q + 5'd1;
        if (start_counted) order_count_q <= order_count_q + 5'd1;
        run_limit_max_q <= run_limit_max;
      end
    end
  end

  // class hold
  class_hold_a :
  assert property (line_valid && eng_sch_qos_en |-> !(|(line_grant & eng_sch_col_write
      & ~eng_sch_ref_urgent & older_critical)));

  // A new RUN_MAX reaches the compare one cycle late, so the run is checked
  // against the largest limit set since it began.
  class_run_bound_a :
  assert property (!(start_passing && run_count_q >= run_limit_max));

  // The count never holds the oldest waiting head. A head older than it that
  // has just begun to wait may go first, and the class order may leave it out
  // when it is an ordinary read and a critical read head is free.
  oldest_not_held_a :
  assert property (|(oldest_waiting & ready) |-> |(line_pick & (oldest_waiting | older_than_oldest))
      || (eng_sch_qos_en && |(oldest_waiting & ~waiting_write_q & ~head_critical)
      && |free_critical));

  // the pick starts unless hold, or rd_block for a read, stops it
  class_order_a :
  assert property (line_valid || expected_start |-> line_valid && line_grant == expected_line);

  // The oldest waiting head is never held, so it starts once it meets its
  // timing, at most the longer tRCD or turnaround after it began to wait or
  // after the last line. Heads older than it begin to wait at most once each
  // while no line starts, so a stall is bounded by NUM_BANKS such times and
  // the two cycles that hold and rd_block take to reach the bank flags.
  logic [9:0] ready_slots;
  logic [9:0] rtw_slots;
  logic [11:0] progress_limit;
  logic [11:0] stall_count_q;
  logic stalled;

  always_comb begin
    ready_slots = 10'(timing.t_rcd_rd);
    if (10'(timing.t_rcd_wr) > ready_slots) ready_slots = 10'(timing.t_rcd_wr);
    if (10'(timing.t_wl) + 10'(timing.t_wtr) + 10'd4 > ready_slots) begin
      ready_slots = 10'(timing.t_wl) + 10'(timing.t_wtr) + 10'd4;
    end
    rtw_slots = 10'(timing.t_rl) + 10'(timing.t_rtrs) + 10'd4;
    rtw_slots = (rtw_slots > 10'(timing.t_wl)) ? rtw_slots - 10'(timing.t_wl) : '0;
    if (rtw_slots > ready_slots) ready_slots = rtw_slots;
    progress_limit = 12'(NUM_BANKS) * (12'(ready_slots / 10'd2) + 12'd3) + 12'd2;
    stalled = |ready && !eng_sch_hold && !eng_sch_rd_block && !line_valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_count_q <= '0;
    end else if (!stalled) begin
      stall_count_q <= '0;
    end else if (stall_count_q != '1) begin
      stall_count_q <= stall_count_q + 12'd1;
    end
  end

  line_progress_a :
  assert property (stall_count_q < progress_limit);

  // cover points
  logic line_seen_q;
  logic prea_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_seen_q <= 1'b0;
      prea_seen_q <= 1'b0;
    end else begin
      if (line_valid) line_seen_q <= 1'b1;
      if (prea_grant) prea_seen_q <= 1'b1;
      else if (refab_grant) prea_seen_q <= 1'b0;
    end
  end

  // a bank ready for its ACT that only the tFAW window stops
  cov_faw_block :
  cover property (|act_cand1 && !maint_used && !faw_ok && rrd_ok && rrefd_ok && any_ok);

  cov_read_to_write :
  cover property (line_valid && line_seen_q && line_write && !col_write_q);

  cov_write_to_read :
  cover property (line_valid && line_seen_q && !line_write && col_write_q);

  cov_auto_precharge :
  cover property (|ap_grant);

  cov_prea_refab :
  cover property (refab_grant && prea_seen_q);

  // a PREA in the first slot after the refresh of a bank
  cov_prea_refresh_end :
  cover property (prea_at_refresh_end);

  cov_refpb_urgent :
  cover property (|(refpb_grant & eng_sch_ref_urgent));

  cov_rfmpb :
  cover property (|rfm_grant);

  cov_mrw :
  cover property (cmd_go && mnt_bke_cmd.op == ROW_MRW);

  cov_pde :
  cover property (cmd_go && mnt_bke_cmd.op == ROW_PDE);

  cov_pdx :
  cover property (cmd_go && mnt_bke_cmd.op == ROW_PDX);

  cov_sre :
  cover property (cmd_go && mnt_bke_cmd.op == ROW_SRE);

  cov_srx :
  cover property (cmd_go && mnt_bke_cmd.op == ROW_SRX);

  // a read head passed by the limit of write lines, and a write head by reads
  cov_turn_limit_writes :
  cover property (|(at_limit & ~waiting_write_q));

  cov_turn_limit_reads :
  cover property (|(at_limit & waiting_write_q));

  // read classes at the line start
  cov_class_hold_write :
  cover property (|(ready & eng_sch_col_write & class_held & ~turn_hold));

  cov_class_critical_first :
  cover property (line_valid && class_first && age_ordinary && line_grant == oldest_critical);

  cov_class_run_limit :
  cover property (line_valid && eng_sch_qos_en && age_ordinary && |free_critical
      && order_count_q >= run_limit_q && line_grant == oldest_free);

  cov_class_urgent_write :
  cover property (line_valid && eng_sch_qos_en
      && |(line_grant & eng_sch_col_write & eng_sch_ref_urgent & older_critical));

endmodule

bind lbn_cmd_sched lbn_cmd_sched_chk cmd_sched_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .dfi_row_cmd_p0      (dfi_row_cmd_p0),
    .dfi_row_cmd_p1      (dfi_row_cmd_p1),
    .dfi_col_cmd_p0      (dfi_col_cmd_p0),
    .dfi_col_cmd_p1      (dfi_col_cmd_p1),
    .mnt_bke_cmd_valid   (mnt_bke_cmd_valid),
    .bke_mnt_cmd_ready   (bke_mnt_cmd_ready),
    .mnt_bke_cmd         (mnt_bke_cmd),
    .cmd_go              (cmd_go),
    .maint_go            (maint_go),
    .maint_slot          (maint_slot),
    .maint_exclusive     (maint_exclusive),
    .act_go              (act_go),
    .act_slot            (act_slot),
    .act_grant           (act_grant),
    .pre_go              (pre_go),
    .pre_slot            (pre_slot),
    .pre_grant           (pre_grant),
    .ref_grant           (ref_grant),
    .line_valid          (line_valid),
    .line_slot           (line_slot),
    .line_grant          (line_grant),
    .col_left_q          (col_left_q),
    .line_write          (line_write),
    .col_write_q         (col_write_q),
    .ap_grant            (ap_grant),
    .prea_grant          (prea_grant),
    .refab_grant         (refab_grant),
    .refpb_grant         (refpb_grant),
    .rfm_grant           (rfm_grant),
    .eng_sch_ref_urgent  (eng_sch_ref_urgent),
    .act_cand1           (act_cand1),
    .faw_ok              (u_timing.faw_ready[u_timing.faw_oldest_q][1]),
    .rrd_ok              (u_timing.rrd_ready[1]),
    .rrefd_ok            (u_timing.rrefd_ready[1]),
    .any_ok              (u_timing.any_ok[1]),
    .eng_sch_head_load   (eng_sch_head_load),
    .eng_sch_col_req     (eng_sch_col_req),
    .eng_sch_col_write   (eng_sch_col_write),
    .eng_sch_col_critical(eng_sch_col_critical),
    .eng_sch_turn_max    (eng_sch_turn_max),
    .eng_sch_qos_en      (eng_sch_qos_en),
    .eng_sch_qos_run_max (eng_sch_qos_run_max),
    .eng_sch_hold        (eng_sch_hold),
    .eng_sch_rd_block    (eng_sch_rd_block),
    .turn_hold           (eng_sch_col_write & hold_write | ~eng_sch_col_write & hold_read),
    .timing              (grp_chn_timing),
    .line_pick           (line_pick),
    .rd_ok               (rd_ok),
    .wr_ok               (wr_ok)
);
