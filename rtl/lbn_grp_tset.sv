module lbn_grp_tset
  import lbn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // apply from the group registers
    input  logic           grg_gts_apply,
    input  logic           grg_gts_apply_set,
    input  timing_t [ 1:0] grg_gts_set_timing,
    input  freq_t   [ 1:0] grg_gts_set_freq,
    input  logic    [15:0] grg_gts_accept_max,
    input  logic    [15:0] grg_gts_lock_max,
    output logic           gts_grg_busy,
    output logic           gts_grg_active,
    output logic           gts_grg_switch,
    output logic           gts_grg_done,
    output logic           gts_grg_refused,
    output logic           gts_grg_lock_late,
    output logic           gts_grg_clk_ack,
    output freq_t          gts_grg_clk_freq,

    // channels
    output timing_t                    grp_chn_timing,
    output logic                       grp_chn_tset_req,
    output logic                       grp_chn_tset_switch,
    output logic                       grp_chn_tset_load,
    output logic                       grp_chn_clk_ready,
    input  logic    [NUM_CHANNELS-1:0] chn_grp_tset_ack,

    // dfi frequency handshake
    output logic                     gts_dfi_init_start,
    output freq_t                    gts_dfi_frequency,
    input  logic  [NUM_CHANNELS-1:0] dfi_init_complete,

    // clock source
    output logic  gts_clk_req,
    output freq_t gts_clk_req_freq,
    input  logic  clk_ack,
    input  freq_t clk_freq
);

  typedef enum logic [3:0] {
    TSET_IDLE    = 4'd0,
    TSET_HOLD    = 4'd1,
    TSET_WAIT    = 4'd2,
    TSET_ACCEPT  = 4'd3,
    TSET_REFUSE  = 4'd4,
    TSET_COPY    = 4'd5,
    TSET_LOAD    = 4'd6,
    TSET_CLOCK   = 4'd7,
    TSET_LOCK    = 4'd8,
    TSET_RELEASE = 4'd9
  } tset_state_e;

  typedef enum logic [1:0] {
    CLOCK_IDLE = 2'd0,
    CLOCK_LOW  = 2'd1,
    CLOCK_REQ  = 2'd2,
    CLOCK_DONE = 2'd3
  } clock_state_e;

  localparam int unsigned QuietCycles = 32;
  localparam int unsigned QuietW = $clog2(QuietCycles);
  localparam int unsigned SettleCycles = 3;
  localparam int unsigned SettleW = $clog2(SettleCycles + 1);

  tset_state_e  state_q;
  tset_state_e  state_d;
  clock_state_e clock_q;
  clock_state_e clock_d;

  // The acknowledge synchronizer leaves reset high, so that an acknowledge left high by a
  // change started before the reset is never taken for a low one.
  logic         ack_sync;
  freq_t        freq_sync;

  lbn_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_ack_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .async_data(clk_ack),
      .sync_data (ack_sync)
  );

  lbn_sync #(
      .WIDTH      (FREQ_W),
      .RESET_VALUE(FREQ_DEFAULT)
  ) u_freq_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .async_data(clk_freq),
      .sync_data (freq_sync)
  );

  // clock source history
  logic  [       1:0] ack_past_q;
  freq_t              freq_past_q;
  logic  [QuietW-1:0] quiet_q;
  logic               quiet_end;
  logic               clock_raise;

  assign quiet_end = quiet_q == QuietW'(QuietCycles - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_past_q  <= '1;
      freq_past_q <= FREQ_DEFAULT;
    end else begin
      ack_past_q  <= {ack_past_q[0], ack_sync};
      freq_past_q <= freq_sync;
    end
  end

  // The source sees a change of clk_req only within 32 cycles, so after a reset the request
  // stays low that long, and the source never misses the fall.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= '0;
    end else if (!quiet_end) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  // A request rises only after three cycles of a low acknowledge, so that no acknowledge is
  // still on its way through the synchronizer.
  assign clock_raise = quiet_end && !ack_sync && ~|ack_past_q;

  // Registered agreement of the eight channels and PHYs. The acknowledges count only while the
  // request is up. The PHY answers are taken only from the third cycle after a change of
  // dfi_init_start, when the round trip through both registers has ended, so that a level
  // left from before never moves the sequence on.
  logic               all_ack_q;
  logic               no_ack_q;
  logic               accepted_q;
  logic               unaccepted_q;
  logic               locked_q;
  logic               req_q;
  logic               init_start_q;
  logic               init_start_d;
  logic [SettleW-1:0] settle_q;
  logic               settled;

  assign settled = settle_q == SettleW'(SettleCycles);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (init_start_d != init_start_q) begin
      settle_q <= '0;
    end else if (!settled) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      all_ack_q    <= 1'b0;
      no_ack_q     <= 1'b1;
      accepted_q   <= 1'b0;
      unaccepted_q <= 1'b0;
      locked_q     <= 1'b0;
    end else begin
      all_ack_q    <= req_q && &chn_grp_tset_ack;
      no_ack_q     <= ~|chn_grp_tset_ack;
      accepted_q   <= init_start_q && settled && ~|dfi_init_complete;
      unaccepted_q <= init_start_q && settled && |dfi_init_complete;
      locked_q     <= !init_start_q && settled && &dfi_init_complete;
    end
  end

  // apply kind and target, taken at the apply
  logic  target_q;
  logic  switch_q;
  logic  refused_q;
  logic  active_q;
  freq_t active_freq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_q <= 1'b0;
      switch_q <= 1'b0;
    end else if (grg_gts_apply) begin
      target_q <= grg_gts_apply_set;
      switch_q <= grg_gts_set_freq[grg_gts_apply_set] != active_freq_q;
    end
  end

  // phase timer, shared by the accept and lock waits
  logic [15:0] timer_q;
  logic [15:0] timer_limit;
  logic        timer_counting;
  logic        timer_end;
  logic        accept_end_q;
  logic        refuse;
  logic        late_q;
  logic        lock_late;

  assign timer_counting = state_q == TSET_ACCEPT || state_q == TSET_LOCK;
  assign timer_limit = (state_q == TSET_ACCEPT) ? grg_gts_accept_max : grg_gts_lock_max;
  assign timer_end = timer_q == timer_limit;
  assign lock_late = state_q == TSET_LOCK && !locked_q && timer_end && !late_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_q <= '0;
    end else if (!timer_counting) begin
      timer_q <= '0;
    end else if (!timer_end) begin
      timer_q <= timer_q + 16'd1;
    end
  end

  // The refusal waits one cycle past the timer, so that an answer in the last cycle of the
  // accept window still counts, and for a settled answer when the window is shorter than the
  // round trip.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_end_q <= 1'b0;
    end else begin
      accept_end_q <= state_q == TSET_ACCEPT && timer_end;
    end
  end

  assign refuse = state_q == TSET_ACCEPT && accept_end_q && unaccepted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_q <= 1'b0;
    end else begin
      late_q <= state_q == TSET_LOCK && (late_q || lock_late);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_q <= 1'b0;
    end else if (grg_gts_apply || refuse) begin
      refused_q <= refuse;
    end
  end

  // clock handshake, run after each reset for the reset code and at each switch
  logic  clk_req_q;
  logic  clk_ready_q;
  logic  ack_taken;
  logic  clock_match;
  freq_t clk_freq_q;

  // The code is taken once it has been the same for two cycles, because its synchronizer can
  // resolve a cycle later than the acknowledge.
  assign ack_taken   = clock_q == CLOCK_REQ && ack_sync && freq_sync == freq_past_q;
  assign clock_match = ack_taken && freq_sync == active_freq_q;

  always_comb begin
    clock_d = clock_q;
    case (clock_q)
      CLOCK_IDLE: begin
        if (state_q == TSET_LOAD && switch_q) clock_d = clock_raise ? CLOCK_REQ : CLOCK_LOW;
      end
      CLOCK_LOW: if (clock_raise) clock_d = CLOCK_REQ;
      CLOCK_REQ: begin
        if (ack_taken) clock_d = clock_match ? CLOCK_DONE : CLOCK_LOW;
      end
      CLOCK_DONE: if (!ack_sync) clock_d = CLOCK_IDLE;
      default: clock_d = CLOCK_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clock_q     <= CLOCK_LOW;
      clk_req_q   <= 1'b0;
      clk_ready_q <= 1'b0;
    end else begin
      clock_q     <= clock_d;
      clk_req_q   <= clock_d == CLOCK_REQ;
      clk_ready_q <= clk_ready_q || (clock_q == CLOCK_DONE && !ack_sync);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clk_freq_q <= FREQ_DEFAULT;
    end else if (ack_taken) begin
      clk_freq_q <= freq_sync;
    end
  end

  // apply sequence
  logic release_end;

  assign release_end = state_q == TSET_RELEASE && no_ack_q && !ack_sync;

  always_comb begin
    state_d = state_q;
    case (state_q)
      TSET_IDLE: begin
        if (grg_gts_apply) state_d = clk_ready_q ? TSET_WAIT : TSET_HOLD;
      end
      TSET_HOLD: if (clk_ready_q) state_d = TSET_WAIT;
      TSET_WAIT: begin
        if (all_ack_q) state_d = switch_q ? TSET_ACCEPT : TSET_COPY;
      end
      TSET_ACCEPT: begin
        if (accepted_q) state_d = TSET_COPY;
        else if (refuse) state_d = TSET_REFUSE;
      end
      TSET_REFUSE: state_d = TSET_LOCK;
      TSET_COPY: state_d = TSET_LOAD;
      TSET_LOAD: state_d = switch_q ? TSET_CLOCK : TSET_RELEASE;
      TSET_CLOCK: if (clock_match) state_d = TSET_LOCK;
      TSET_LOCK: if (locked_q) state_d = TSET_RELEASE;
      TSET_RELEASE: if (release_end) state_d = TSET_IDLE;
      default: state_d = TSET_IDLE;
    endcase
  end

  assign init_start_d = switch_q && (state_d == TSET_ACCEPT || state_d == TSET_REFUSE
      || state_d == TSET_COPY || state_d == TSET_LOAD || state_d == TSET_CLOCK);

  logic load_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= TSET_IDLE;
      req_q        <= 1'b0;
      load_q       <= 1'b0;
      init_start_q <= 1'b0;
    end else begin
      state_q <= state_d;
      req_q <= state_d != TSET_IDLE && state_d != TSET_HOLD && state_d != TSET_RELEASE;
      load_q <= state_d == TSET_LOAD;
      init_start_q <= init_start_d;
    end
  end

  // Outside a switch the PHYs see the active code. The new code goes out with the rise of
  // dfi_init_start, and a refusal takes it back one cycle before dfi_init_start falls.
  freq_t dfi_freq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dfi_freq_q <= FREQ_DEFAULT;
    end else if (state_q == TSET_WAIT && state_d == TSET_ACCEPT) begin
      dfi_freq_q <= grg_gts_set_freq[target_q];
    end else if (refuse) begin
      dfi_freq_q <= active_freq_q;
    end
  end

  // active set and its broadcast copy, changed only while every channel is quiesced
  timing_t timing_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q      <= 1'b0;
      active_freq_q <= FREQ_DEFAULT;
      timing_q      <= TIMING_DEFAULT;
    end else if (state_q == TSET_COPY) begin
      active_q      <= target_q;
      active_freq_q <= grg_gts_set_freq[target_q];
      timing_q      <= grg_gts_set_timing[target_q];
    end
  end

  assign gts_grg_busy = state_q != TSET_IDLE;
  assign gts_grg_active = active_q;
  assign gts_grg_switch = switch_q;
  assign gts_grg_done = release_end && !refused_q;
  assign gts_grg_refused = release_end && refused_q;
  assign gts_grg_lock_late = lock_late;
  assign gts_grg_clk_ack = ack_sync;
  assign gts_grg_clk_freq = clk_freq_q;

  assign grp_chn_timing = timing_q;
  assign grp_chn_tset_req = req_q;
  assign grp_chn_tset_switch = switch_q;
  assign grp_chn_tset_load = load_q;
  assign grp_chn_clk_ready = clk_ready_q;

  assign gts_dfi_init_start = init_start_q;
  assign gts_dfi_frequency = dfi_freq_q;

  assign gts_clk_req = clk_req_q;
  assign gts_clk_req_freq = active_freq_q;

endmodule
