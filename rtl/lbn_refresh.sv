module lbn_refresh
  import lbn_pkg::*;
#(
    parameter bit RFM_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input timing_t    grp_chn_timing,
    input ctrl_cfg_t  grp_chn_cfg,
    input temp_rate_e dfi_temp_rate,

    // channel mode
    input  logic                 ini_ref_run,
    input  logic                 pwr_ref_pay,
    input  logic                 pwr_ref_freeze,
    input  logic                 pwr_ref_sr_exit,
    input  logic                 pwr_ref_restart,
    input  logic                 pwr_ref_chan_idle,
    input  logic [NUM_BANKS-1:0] mnt_ref_bank_load,
    input  logic [NUM_BANKS-1:0] mnt_ref_bank_hit,
    input  logic [NUM_BANKS-1:0] mnt_ref_bank_open,
    input  logic                 mnt_ref_queues_empty,
    output logic                 ref_pwr_owed,
    output logic                 ref_pwr_need,

    // requests to the bank engine
    output logic [NUM_BANKS-1:0] ref_bke_req,
    output logic [NUM_BANKS-1:0] ref_bke_urgent,
    output logic [NUM_BANKS-1:0] ref_bke_rfm_req,
    output logic                 ref_bke_refab_req,

    // issued commands
    input logic  bke_ref_refpb_done,
    input bank_t bke_ref_refpb_bank,
    input logic  bke_ref_refab_done,
    input logic  bke_ref_rfm_done,
    input bank_t bke_ref_rfm_bank,
    input logic  bke_ref_act,
    input bank_t bke_ref_act_bank
);

  localparam int unsigned IntervalW = 13;

  typedef logic signed [REF_DEBT_W-1:0] debt_t;
  typedef logic [IntervalW-1:0] interval_t;

  localparam debt_t DebtTop = debt_t'(2 ** (REF_DEBT_W - 1) - 1);

  // The rate and the base interval are registered at the input, so each cycle
  // counts at the rate shown in the cycle before. A rate change is kept as
  // one select for each step up or down. A new interval clears every select,
  // which starts the count from 0 and so ticks at once. The exit of a
  // frequency switch does the same one cycle after SRX is on the DFI, and
  // that cycle is not counted, so no time counted at the old clock is kept.
  localparam int unsigned MaxStep = 3;

  temp_rate_e rate_q;
  logic [11:0] base_interval;
  logic [11:0] base_q;
  logic restart_q;
  logic base_new;
  logic faster;
  logic slower;
  logic [1:0] rate_step;
  logic steady_q;
  logic [MaxStep:1] faster_by_q;
  logic [MaxStep:1] slower_by_q;

  assign base_interval = grp_chn_cfg.ref_pb_en ? grp_chn_timing.t_refi_pb : grp_chn_timing.t_refi;
  assign base_new = base_interval != base_q || restart_q;
  assign faster = dfi_temp_rate > rate_q;
  assign slower = dfi_temp_rate < rate_q;
  assign rate_step = faster ? 2'(dfi_temp_rate - rate_q) : 2'(rate_q - dfi_temp_rate);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_q      <= TEMP_RATE_1X;
      base_q      <= '0;
      restart_q   <= 1'b0;
      steady_q    <= 1'b1;
      faster_by_q <= '0;
      slower_by_q <= '0;
    end else begin
      rate_q    <= dfi_temp_rate;
      base_q    <= base_interval;
      restart_q <= pwr_ref_restart;
      steady_q  <= !base_new && !faster && !slower;
      for (int step = 1; step <= MaxStep; step++) begin
        faster_by_q[step] <= !base_new && faster && rate_step == 2'(step);
        slower_by_q[step] <= !base_new && slower && rate_step == 2'(step);
      end
    end
  end

  // interval of the current rate, in DRAM clocks
  interval_t interval;
  interval_t interval_less_one;
  interval_t interval_less_two;

  always_comb begin
    case (rate_q)
      TEMP_RATE_HALF: interval = {base_q, 1'b0};
      TEMP_RATE_2X:   interval = interval_t'(base_q[11:1]);
      TEMP_RATE_4X:   interval = interval_t'(base_q[11:2]);
      default:        interval = interval_t'(base_q);
    endcase
  end

  assign interval_less_one = interval - interval_t'(1);
  assign interval_less_two = interval - interval_t'(2);

  // The counter holds the DRAM clocks left to the next tick. A rate change
  // scales them by the ratio of the two intervals, rounded toward the tick,
  // and a rise takes three more off for the rounding of the intervals and the
  // cycle just counted at the old rate. A new timing set or refresh mode makes
  // a tick at once, because the time left cannot be scaled without a divide.
  interval_t left_q;
  interval_t [MaxStep:1] faster_origin;
  interval_t [MaxStep:1] slower_origin;
  interval_t origin;
  logic rate_rise;
  logic running;
  logic tick;
  bank_t tick_bank_q;

  assign running = ini_ref_run && grp_chn_cfg.ref_en && !pwr_ref_freeze && !restart_q;

  // On a rise the count starts at origin - 3, and the origin is held at 3 or
  // more, so that no subtract lies between the counter and the tick compare.
  for (genvar step = 1; step <= MaxStep; step++) begin : g_step
    assign faster_origin[step] = (left_q[IntervalW-1:step+2] == '0) ? interval_t'(3)
        : left_q >> step;
    assign slower_origin[step] = (left_q[IntervalW-1:IntervalW-step] != '0) ? '1 : left_q << step;
  end

  always_comb begin
    origin = steady_q ? left_q : '0;
    for (int step = 1; step <= MaxStep; step++) begin
      origin |= faster_by_q[step] ? faster_origin[step] : '0;
      origin |= slower_by_q[step] ? slower_origin[step] : '0;
    end
  end

  assign rate_rise = |faster_by_q;

  // next count for a tick, a counted cycle and a stopped one
  logic near;
  logic [1:0] start_low;
  interval_t reload;
  interval_t counted;
  interval_t held;

  // A tick finds the count at 0, 1 or 2, so its reload is one of three values
  // taken from the interval alone, which keeps an adder off the counter loop.
  assign near = origin <= (rate_rise ? interval_t'(5) : interval_t'(2));
  assign start_low = rate_rise ? 2'(origin[2:0] - 3'd3) : origin[1:0];

  always_comb begin
    case (start_low)
      2'd0:    reload = interval_less_two;
      2'd1:    reload = interval_less_one;
      default: reload = interval;
    endcase
  end

  assign counted = origin - (rate_rise ? interval_t'(5) : interval_t'(2));
  assign held = rate_rise ? origin - interval_t'(3) : origin;

  // two DRAM clocks pass in every counted cycle
  assign tick = running && near;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_q <= '0;
    end else if (!ini_ref_run) begin
      left_q <= interval;
    end else if (tick) begin
      left_q <= reload;
    end else if (running) begin
      left_q <= counted;
    end else begin
      left_q <= held;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_bank_q <= '0;
    end else if (tick) begin
      tick_bank_q <= tick_bank_q + 1'b1;
    end
  end

  // per-bank debt
  debt_t postpone_max;
  debt_t pullin_min;
  debt_t early_debt;
  logic [NUM_BANKS-1:0] refreshed;
  logic [NUM_BANKS-1:0] due;
  debt_t [NUM_BANKS-1:0] debt_q;

  assign postpone_max = debt_t'({1'b0, grp_chn_cfg.ref_postpone_max});
  assign pullin_min   = -debt_t'({1'b0, grp_chn_cfg.ref_pullin_max});
  assign early_debt   = debt_t'({1'b0, grp_chn_cfg.ref_early_debt});

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      refreshed[bank] = bke_ref_refab_done
          || (bke_ref_refpb_done && bke_ref_refpb_bank == bank_t'(bank));
      due[bank] = tick && (!grp_chn_cfg.ref_pb_en || tick_bank_q == bank_t'(bank));
    end
  end

  // A tick and a refresh in one cycle cancel. A refresh at the pull-in limit
  // earns no credit. The step is added without an enable to avoid a hold
  // multiplexer on every bit.
  debt_t [NUM_BANKS-1:0] debt_step;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      debt_step[bank] = '0;
      if (due[bank] && !refreshed[bank] && debt_q[bank] != DebtTop) begin
        debt_step[bank] = debt_t'(1);
      end else if (refreshed[bank] && !due[bank] && debt_q[bank] > pullin_min) begin
        debt_step[bank] = '1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      debt_q <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        debt_q[bank] <= debt_q[bank] + debt_step[bank];
      end
    end
  end

  // activation counters
  logic [NUM_BANKS-1:0] act_high;
  logic [NUM_BANKS-1:0] rfm_wanted;

  if (RFM_EN) begin : g_rfm
    logic [NUM_BANKS-1:0][RFM_CNT_W-1:0] act_count_q;

    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
      logic                 act_here;
      logic                 rfm_here;
      logic [  RFM_CNT_W:0] after_refresh;
      logic [  RFM_CNT_W:0] after_rfm;
      logic [  RFM_CNT_W:0] difference;
      logic [RFM_CNT_W-1:0] remain;
      logic [RFM_CNT_W-1:0] count_next;

      assign act_here      = bke_ref_act && bke_ref_act_bank == bank_t'(bank);
      assign rfm_here      = bke_ref_rfm_done && bke_ref_rfm_bank == bank_t'(bank);

      // Both decrements are formed before the reports arrive, and their
      // borrows serve as the threshold compares.
      assign after_refresh = {1'b0, act_count_q[bank]} - {1'b0, grp_chn_cfg.rfm_ref_decrement};
      assign after_rfm     = {1'b0, act_count_q[bank]} - {1'b0, grp_chn_cfg.rfm_threshold};

      // a bank never gets a refresh and an RFMpb in one cycle
      always_comb begin
        difference = {1'b0, act_count_q[bank]};
        if (refreshed[bank]) begin
          difference = after_refresh;
        end else if (rfm_here) begin
          difference = after_rfm;
        end
      end
      assign remain = difference[RFM_CNT_W] ? '0 : difference[RFM_CNT_W-1:0];

      // the activation is added after the decrement, as the device may count it
      always_comb begin
        count_next = remain;
        if (act_here && count_next != '1) begin
          count_next = count_next + 1'b1;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          act_count_q[bank] <= '0;
        end else begin
          act_count_q[bank] <= count_next;
        end
      end

      assign rfm_wanted[bank] = grp_chn_cfg.rfm_en && grp_chn_cfg.rfm_threshold != '0
          && !after_rfm[RFM_CNT_W];
      assign act_high[bank] = grp_chn_cfg.rfm_en && grp_chn_cfg.rfm_ref_decrement != '0
          && !after_refresh[RFM_CNT_W];
    end
  end else begin : g_no_rfm
    logic unused_rfm;

    assign unused_rfm = ^{bke_ref_rfm_done, bke_ref_rfm_bank, bke_ref_act, bke_ref_act_bank};
    assign rfm_wanted = '0;
    assign act_high   = '0;
  end

  // bank conditions
  logic [NUM_BANKS-1:0] owes;
  logic [NUM_BANKS-1:0] early;
  logic [NUM_BANKS-1:0] urgent;
  logic [NUM_BANKS-1:0] above_floor;
  logic [NUM_BANKS-1:0] pull_in;
  logic two_urgent;
  logic two_owe;

  function automatic logic at_least_two(logic [NUM_BANKS-1:0] flags);
    logic seen;
    logic two;
    seen = 1'b0;
    two  = 1'b0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      two  = two | (seen & flags[bank]);
      seen = seen | flags[bank];
    end
    return two;
  endfunction

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      owes[bank] = debt_q[bank] > debt_t'(0);
      early[bank] = debt_q[bank] >= early_debt;
      urgent[bank] = grp_chn_cfg.ref_en && debt_q[bank] >= postpone_max;
      above_floor[bank] = debt_q[bank] > pullin_min;
      pull_in[bank]     = pwr_ref_chan_idle && !mnt_ref_bank_load[bank] && !mnt_ref_bank_open[bank]
          && above_floor[bank];
    end
    two_urgent = at_least_two(urgent);
    two_owe    = at_least_two(owes);
  end

  // the all-bank refresh owed after self-refresh exit
  logic sr_refab_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sr_refab_q <= 1'b0;
    end else if (pwr_ref_sr_exit) begin
      sr_refab_q <= 1'b1;
    end else if (bke_ref_refab_done) begin
      sr_refab_q <= 1'b0;
    end
  end

  // per-bank mode: idle banks first, busy banks once they close at the early mark
  logic per_bank;
  logic all_bank;
  logic refab_per_bank;
  logic refab_all_bank;

  assign per_bank = grp_chn_cfg.ref_en && grp_chn_cfg.ref_pb_en;
  assign all_bank = grp_chn_cfg.ref_en && !grp_chn_cfg.ref_pb_en;

  logic [NUM_BANKS-1:0] ref_wanted;
  logic [NUM_BANKS-1:0] urgent_wanted;
  logic                 refab_wanted;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      ref_wanted[bank] = per_bank && (pull_in[bank]
          || (owes[bank] && (pwr_ref_pay || !mnt_ref_bank_load[bank]
          || (early[bank] && !mnt_ref_bank_hit[bank]))));
    end
  end

  // A bank whose activation count reaches the refresh decrement also refreshes
  // at once, pulled in if need be. That refresh is owed anyway, and a busy bank
  // left to postpone would collect activations until an RFMpb.
  assign urgent_wanted = per_bank ? (urgent | (act_high & above_floor)) : '0;
  // A quiesce pays with REFab only once every bank queue is empty. At 4X a
  // tRFCab spans more than two ticks, so one REFab after another would keep
  // the ACT of a queued line from ever being decided.
  assign refab_per_bank = per_bank
      && (two_urgent || (pwr_ref_pay && two_owe && mnt_ref_queues_empty));
  assign refab_all_bank = all_bank && ((|urgent) || (|(owes & early))
      || ((|owes) && (pwr_ref_pay || pwr_ref_chan_idle))
      || (pwr_ref_chan_idle && !(|mnt_ref_bank_load) && (&above_floor)));
  assign refab_wanted = sr_refab_q || refab_per_bank || refab_all_bank;

  // The requests are registered, so that neither a setting nor a debt or activation count
  // reaches the bank engine and the queue scan in the cycle it changes. Each request
  // therefore follows its cause by one cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_bke_req       <= '0;
      ref_bke_urgent    <= '0;
      ref_bke_rfm_req   <= '0;
      ref_bke_refab_req <= 1'b0;
    end else begin
      ref_bke_req       <= ref_wanted;
      ref_bke_urgent    <= urgent_wanted;
      ref_bke_rfm_req   <= rfm_wanted;
      ref_bke_refab_req <= refab_wanted;
    end
  end

  assign ref_pwr_owed = (grp_chn_cfg.ref_en && (|owes)) || sr_refab_q;
  assign ref_pwr_need = ref_pwr_owed || (|rfm_wanted);

endmodule
