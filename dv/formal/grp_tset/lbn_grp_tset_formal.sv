module lbn_grp_tset_formal
  import lbn_pkg::*;
#(
    parameter int unsigned LIMIT_W = 2,
    parameter int unsigned SEED_W  = 3
) (
    input logic clk,
    input logic rst_n,

    // register side
    input logic                apply,
    input logic                apply_set,
    input logic                set_write,
    input logic                set_write_index,
    input logic  [ SEED_W-1:0] set_write_seed,
    input freq_t               set_write_freq,
    input logic                limit_write,
    input logic  [LIMIT_W-1:0] accept_max_write,
    input logic  [LIMIT_W-1:0] lock_max_write,

    // channels, PHYs and clock source
    input logic  [NUM_CHANNELS-1:0] chn_grp_tset_ack,
    input logic  [NUM_CHANNELS-1:0] dfi_init_complete,
    input logic                     clk_ack,
    input freq_t                    clk_freq
);

  localparam int unsigned TimingW = $bits(timing_t);

  // The proof starts from this initial value, so the first cycle is in reset.
  // Later resets are left to the solver.
  logic started_q = 1'b0;
  logic dut_rst_n;

  always_ff @(posedge clk) started_q <= 1'b1;

  assign dut_rst_n = started_q && rst_n;

  // Register stand-in. Each set is a small seed spread over every timing field, and the sets
  // and limits take writes only while no apply runs and never with the apply itself, as in
  // lbn_grp_regs.
  logic    [ SEED_W-1:0] seed_q       [2];
  freq_t   [        1:0] set_freq_q;
  logic    [LIMIT_W-1:0] accept_max_q;
  logic    [LIMIT_W-1:0] lock_max_q;
  timing_t [        1:0] set_timing;
  logic                  busy;

  always_ff @(posedge clk or negedge dut_rst_n) begin
    if (!dut_rst_n) begin
      seed_q[0]    <= '0;
      seed_q[1]    <= '0;
      set_freq_q   <= '0;
      accept_max_q <= '0;
      lock_max_q   <= '0;
    end else if (!busy && !apply) begin
      if (set_write) begin
        seed_q[set_write_index]     <= set_write_seed;
        set_freq_q[set_write_index] <= set_write_freq;
      end
      if (limit_write) begin
        accept_max_q <= accept_max_write;
        lock_max_q   <= lock_max_write;
      end
    end
  end

  for (genvar set = 0; set < 2; set++) begin : g_set
    assign set_timing[set] = timing_t'({(TimingW + SEED_W - 1) / SEED_W{seed_q[set]}});
  end

  // design under proof
  logic    active;
  logic    switch_kind;
  logic    done;
  logic    refused;
  logic    lock_late;
  logic    status_ack;
  freq_t   status_freq;
  timing_t grp_chn_timing;
  logic    grp_chn_tset_req;
  logic    grp_chn_tset_switch;
  logic    grp_chn_tset_load;
  logic    grp_chn_clk_ready;
  logic    init_start;
  freq_t   dfi_frequency;
  logic    clk_req;
  freq_t   clk_req_freq;

  lbn_grp_tset u_dut (
      .clk                (clk),
      .rst_n              (dut_rst_n),
      .grg_gts_apply      (apply),
      .grg_gts_apply_set  (apply_set),
      .grg_gts_set_timing (set_timing),
      .grg_gts_set_freq   (set_freq_q),
      .grg_gts_accept_max (16'(accept_max_q)),
      .grg_gts_lock_max   (16'(lock_max_q)),
      .gts_grg_busy       (busy),
      .gts_grg_active     (active),
      .gts_grg_switch     (switch_kind),
      .gts_grg_done       (done),
      .gts_grg_refused    (refused),
      .gts_grg_lock_late  (lock_late),
      .gts_grg_clk_ack    (status_ack),
      .gts_grg_clk_freq   (status_freq),
      .grp_chn_timing     (grp_chn_timing),
      .grp_chn_tset_req   (grp_chn_tset_req),
      .grp_chn_tset_switch(grp_chn_tset_switch),
      .grp_chn_tset_load  (grp_chn_tset_load),
      .grp_chn_clk_ready  (grp_chn_clk_ready),
      .chn_grp_tset_ack   (chn_grp_tset_ack),
      .gts_dfi_init_start (init_start),
      .gts_dfi_frequency  (dfi_frequency),
      .dfi_init_complete  (dfi_init_complete),
      .gts_clk_req        (clk_req),
      .gts_clk_req_freq   (clk_req_freq),
      .clk_ack            (clk_ack),
      .clk_freq           (clk_freq)
  );

  logic  ack_sync;
  freq_t freq_sync;

  assign ack_sync  = u_dut.ack_sync;
  assign freq_sync = u_dut.freq_sync;

  // Clock source, which a group reset does not reach. It takes a request seen with its
  // acknowledge low, may change the code only until it raises the acknowledge, and lowers
  // the acknowledge only after it has seen the request low. The code may still change in
  // the cycle the acknowledge rises, because its synchronizer can resolve a cycle later.
  logic  source_taken_q = 1'b0;
  logic  source_req_low_q = 1'b0;
  logic  source_ack_q = 1'b0;
  freq_t source_freq_q = '0;

  always_ff @(posedge clk) begin
    source_ack_q     <= clk_ack;
    source_freq_q    <= clk_freq;
    source_taken_q   <= !clk_ack && (source_taken_q || clk_req);
    source_req_low_q <= clk_ack && (source_req_low_q || !clk_req);
  end

  always_comb begin
    if (!started_q) begin
      assume (!clk_ack);
    end else begin
      assume (!clk_ack || source_ack_q || source_taken_q);
      assume (clk_ack || !source_ack_q || source_req_low_q);
      assume (clk_freq == source_freq_q || (source_taken_q && !source_ack_q));
    end
    assume (!apply || !busy);
  end

  // history for the properties
  localparam int unsigned QuietCycles = 32;
  localparam int unsigned SettleCycles = 3;
  localparam int unsigned ResetCountW = $clog2(QuietCycles + 1);
  localparam int unsigned SettleW = $clog2(SettleCycles + 1);

  logic    [            2:0] ack_sync_past_q;
  freq_t   [            1:0] freq_sync_past_q;
  logic                      clk_req_past_q;
  freq_t                     req_freq_past_q;
  freq_t                     status_freq_past_q;
  logic                      clk_ready_past_q;
  logic                      init_start_past_q;
  freq_t                     dfi_frequency_past_q;
  logic                      dfi_return_q;
  logic                      req_past_q;
  logic                      load_past_q;
  logic                      switch_past_q;
  timing_t                   timing_past_q;
  logic    [ResetCountW-1:0] reset_cycles_q;
  logic    [    SettleW-1:0] settle_q;
  logic                      acks_seen_q;
  logic                      accepted_q;
  logic                      unaccepted_q;
  logic                      unaccepted_past_q;
  logic                      locked_q;
  logic                      match_seen_q;
  logic                      raw_ack_low_seen_q;
  logic                      init_start_change;
  logic                      settled;
  logic                      ack_taken;
  logic                      dfi_return;

  // A PHY answer counts only from the third cycle after a change of dfi_init_start.
  assign init_start_change = init_start != init_start_past_q;
  assign settled = !init_start_change && settle_q == SettleW'(SettleCycles);
  assign ack_taken = clk_req && ack_sync && freq_sync == freq_sync_past_q[0];
  assign dfi_return = init_start && init_start_past_q && dfi_frequency != dfi_frequency_past_q;

  always_ff @(posedge clk or negedge dut_rst_n) begin
    if (!dut_rst_n) begin
      ack_sync_past_q      <= '1;
      freq_sync_past_q     <= '0;
      clk_req_past_q       <= 1'b0;
      req_freq_past_q      <= FREQ_DEFAULT;
      status_freq_past_q   <= FREQ_DEFAULT;
      clk_ready_past_q     <= 1'b0;
      init_start_past_q    <= 1'b0;
      dfi_frequency_past_q <= FREQ_DEFAULT;
      dfi_return_q         <= 1'b0;
      req_past_q           <= 1'b0;
      load_past_q          <= 1'b0;
      switch_past_q        <= 1'b0;
      timing_past_q        <= TIMING_DEFAULT;
      reset_cycles_q       <= '0;
      settle_q             <= '0;
      acks_seen_q          <= 1'b0;
      accepted_q           <= 1'b0;
      unaccepted_q         <= 1'b0;
      unaccepted_past_q    <= 1'b0;
      locked_q             <= 1'b0;
      match_seen_q         <= 1'b0;
      raw_ack_low_seen_q   <= 1'b0;
    end else begin
      ack_sync_past_q      <= {ack_sync_past_q[1:0], ack_sync};
      freq_sync_past_q     <= {freq_sync_past_q[0], freq_sync};
      clk_req_past_q       <= clk_req;
      req_freq_past_q      <= clk_req_freq;
      status_freq_past_q   <= status_freq;
      clk_ready_past_q     <= grp_chn_clk_ready;
      init_start_past_q    <= init_start;
      dfi_frequency_past_q <= dfi_frequency;
      dfi_return_q         <= dfi_return;
      req_past_q           <= grp_chn_tset_req;
      load_past_q          <= grp_chn_tset_load;
      switch_past_q        <= grp_chn_tset_switch;
      timing_past_q        <= grp_chn_timing;
      if (reset_cycles_q != ResetCountW'(QuietCycles)) reset_cycles_q <= reset_cycles_q + 1'b1;
      if (init_start_change) settle_q <= SettleW'(1);
      else if (!settled) settle_q <= settle_q + 1'b1;
      acks_seen_q        <= grp_chn_tset_req && (acks_seen_q || &chn_grp_tset_ack);
      accepted_q         <= init_start && (accepted_q || (settled && ~|dfi_init_complete));
      unaccepted_q       <= init_start && settled && |dfi_init_complete;
      unaccepted_past_q  <= unaccepted_q;
      locked_q           <= !init_start && (locked_q || (settled && &dfi_init_complete));
      match_seen_q       <= match_seen_q || (ack_taken && freq_sync == clk_req_freq);
      raw_ack_low_seen_q <= raw_ack_low_seen_q || !clk_ack;
    end
  end

  logic clk_req_rise;
  logic clk_req_fall;
  logic ack_quiet_past;
  logic freq_stable_past;

  assign clk_req_rise = clk_req && !clk_req_past_q;
  assign clk_req_fall = !clk_req && clk_req_past_q;
  assign ack_quiet_past = ~|ack_sync_past_q;
  assign freq_stable_past = freq_sync_past_q[0] == freq_sync_past_q[1];

  // properties of lbn_grp_tset_chk, one expression each
  always_comb begin
    if (dut_rst_n) begin
      clk_req_rise_allowed_a :
      assert (!clk_req_rise || !grp_chn_clk_ready ||
          (grp_chn_tset_req && grp_chn_tset_switch && acks_seen_q && accepted_q));
      switch_load_after_accept_a :
      assert (!(grp_chn_tset_load && grp_chn_tset_switch) || accepted_q);
      clk_req_after_ack_quiet_a : assert (!clk_req_rise || ack_quiet_past);
      clk_req_after_raw_ack_low_a : assert (!clk_req_rise || raw_ack_low_seen_q);
      clk_req_quiet_after_reset_a :
      assert (!clk_req || reset_cycles_q == ResetCountW'(QuietCycles));
      clk_req_held_until_ack_a : assert (!clk_req_fall || (ack_sync_past_q[0] && freq_stable_past));
      clk_req_falls_at_ack_a :
      assert (!(clk_req_past_q && ack_sync_past_q[0] && freq_stable_past) || !clk_req);
      clk_req_freq_stable_a :
      assert (!(clk_req && clk_req_past_q) || clk_req_freq == req_freq_past_q);
      clk_freq_taken_at_ack_a : assert (!clk_req_fall || status_freq == freq_sync_past_q[0]);
      clk_freq_changes_at_ack_a : assert (status_freq == status_freq_past_q || clk_req_fall);
      clk_ready_after_match_a :
      assert (!(grp_chn_clk_ready && !clk_ready_past_q) || (match_seen_q && !ack_sync_past_q[0]));
      clk_ready_stays_a : assert (grp_chn_clk_ready || !clk_ready_past_q);
      init_start_falls_at_match_a :
      assert (!(clk_req_fall && grp_chn_clk_ready) || init_start == (status_freq != clk_req_freq));
      dfi_frequency_returns_first_a :
      assert (!dfi_return || (dfi_frequency == clk_req_freq && !clk_req));
      init_start_falls_after_return_a : assert (!dfi_return_q || !init_start);
      refusal_order_a :
      assert (!(init_start_past_q && !init_start) || clk_req_past_q || dfi_return_q);
      refusal_after_settled_answer_a : assert (!dfi_return || unaccepted_past_q);
      release_after_lock_a :
      assert (!(req_past_q && !grp_chn_tset_req && grp_chn_tset_switch) || locked_q);
      init_start_in_switch_a : assert (!init_start || (grp_chn_tset_req && grp_chn_tset_switch));
      timing_changes_at_load_a : assert (grp_chn_timing == timing_past_q || grp_chn_tset_load);
      load_after_acks_a : assert (!grp_chn_tset_load || (grp_chn_tset_req && acks_seen_q));
      load_one_cycle_a : assert (!(grp_chn_tset_load && load_past_q));
      switch_stable_a :
      assert (!(grp_chn_tset_req && req_past_q) || grp_chn_tset_switch == switch_past_q);
      request_while_busy_a : assert (!grp_chn_tset_req || busy);
    end
  end

  // reachability
  switch_clock_c :
  cover property (@(posedge clk) dut_rst_n && clk_req_rise && grp_chn_clk_ready);
  switch_done_c :
  cover property (@(posedge clk) dut_rst_n && done && switch_kind);
  update_done_c :
  cover property (@(posedge clk) dut_rst_n && done && !switch_kind);
  refused_c :
  cover property (@(posedge clk) dut_rst_n && refused);
  lock_late_c :
  cover property (@(posedge clk) dut_rst_n && lock_late);
  switch_retry_c :
  cover property (@(posedge clk) dut_rst_n && grp_chn_clk_ready && ack_taken &&
      freq_sync != clk_req_freq);
  post_reset_retry_c :
  cover property (@(posedge clk) dut_rst_n && !grp_chn_clk_ready && ack_taken &&
      freq_sync != clk_req_freq);
  late_code_c :
  cover property (@(posedge clk) dut_rst_n && clk_req && ack_sync && !ack_taken);

endmodule
