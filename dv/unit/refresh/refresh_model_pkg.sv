package refresh_model_pkg;

  localparam int Banks = 8;

  // interval at a temperature rate: 0 half, 1 1x, 2 2x, 3 4x
  function automatic longint scaled(input longint base, input int rate);
    case (rate)
      0: return base * 2;
      2: return base / 2;
      3: return base / 4;
      default: return base;
    endcase
  endfunction

  // Refresh deadlines and debts written from the specification. Time is
  // counted in DRAM clocks, two per running controller cycle.
  class refresh_model;
    // settings
    longint refi_pb;
    longint refi;
    bit     pb_en;
    int     postpone;
    int     pullin;

    // tick counter: DRAM clocks left to the next tick, at the rate last counted
    longint left;
    int     counted_rate;
    bit     restart;
    bit     interval_pending;
    longint next_refi_pb;
    longint next_refi;
    bit     next_pb_en;
    longint ticks_total;

    // device rule, refreshes due per bank
    real    device_due;

    longint ticks            [Banks];
    longint refs             [Banks];
    int     debt             [Banks];
    int     worst_debt;

    function new();
      reset(438, 3510, 1'b1, 8, 8);
    endfunction

    function automatic longint base_interval();
      return pb_en ? refi_pb : refi;
    endfunction

    function automatic void reset(input longint new_refi_pb, input longint new_refi,
                                  input bit new_pb_en, input int new_postpone,
                                  input int new_pullin);
      refi_pb = new_refi_pb;
      refi = new_refi;
      pb_en = new_pb_en;
      postpone = new_postpone;
      pullin = new_pullin;
      left = scaled(base_interval(), 1);
      counted_rate = 1;
      restart = 1'b0;
      interval_pending = 1'b0;
      ticks_total = 0;
      device_due = 0.0;
      worst_debt = 0;
      for (int bank = 0; bank < Banks; bank++) begin
        ticks[bank] = 0;
        refs[bank]  = 0;
        debt[bank]  = 0;
      end
    endfunction

    // A new interval is taken at the end of the cycle it is set in, and the
    // next cycle ticks and starts the interval afresh.
    function automatic void set_interval(input longint new_refi_pb, input longint new_refi,
                                         input bit new_pb_en);
      next_refi_pb = new_refi_pb;
      next_refi = new_refi;
      next_pb_en = new_pb_en;
      interval_pending = 1'b1;
    endfunction

    // before refresh counting starts the counter holds the interval
    function automatic void wait_start(input int rate);
      left = scaled(base_interval(), rate);
      counted_rate = rate;
    endfunction

    // One controller cycle: the refreshes reported in it and whether the
    // counter runs. The controller counts at the rate of the cycle before,
    // the device at the rate of the cycle itself.
    function automatic void cycle(input int rate, input int device_rate, input bit running,
                                  input bit [Banks-1:0] refreshed);
      bit [Banks-1:0] due = '0;
      longint interval = scaled(base_interval(), rate);
      longint device_interval = scaled(base_interval(), device_rate);
      longint period = pb_en ? 8 * device_interval : device_interval;
      longint start = left;

      // a rate change scales the time left, rounded toward the tick, and a rise
      // takes three more clocks off
      if (restart) begin
        start = 0;
      end else if (rate > counted_rate) begin
        start = (left >> (rate - counted_rate)) - 3;
        if (start < 0) start = 0;
      end else if (rate < counted_rate) begin
        start = left << (counted_rate - rate);
      end
      restart = 1'b0;
      counted_rate = rate;

      if (running && start <= 2) begin
        left = start + interval - 2;
        if (pb_en) due[int'(ticks_total%longint'(Banks))] = 1'b1;
        else due = '1;
        ticks_total++;
      end else if (running) begin
        left = start - 2;
      end else begin
        left = start;
      end
      if (running && period > 0) device_due += 2.0 / real'(period);

      for (int bank = 0; bank < Banks; bank++) begin
        if (due[bank]) ticks[bank]++;
        if (refreshed[bank]) refs[bank]++;
        if (due[bank] && !refreshed[bank]) begin
          if (debt[bank] < 15) debt[bank]++;
        end else if (refreshed[bank] && !due[bank]) begin
          if (debt[bank] > -pullin) debt[bank]--;
        end
        if (debt[bank] > worst_debt) worst_debt = debt[bank];
      end

      if (interval_pending) begin
        restart = (next_pb_en ? next_refi_pb : next_refi) != base_interval();
        refi_pb = next_refi_pb;
        refi = next_refi;
        pb_en = next_pb_en;
        interval_pending = 1'b0;
      end
    endfunction

    // deadline as the device model checks it
    function automatic bit device_ok(input int bank);
      return refs[bank] >= longint'($floor(device_due)) - longint'(postpone);
    endfunction

    // the controller's own deadline, counted in due ticks
    function automatic bit tick_ok(input int bank);
      return refs[bank] >= ticks[bank] - longint'(postpone);
    endfunction
  endclass

  // activation counts, the controller's rule and the device's own
  class rfm_model;
    int count[Banks];
    int device[Banks];
    int device_worst;
    int rfm_issued;

    function new();
      clear();
    endfunction

    function automatic void clear();
      for (int bank = 0; bank < Banks; bank++) begin
        count[bank]  = 0;
        device[bank] = 0;
      end
      device_worst = 0;
      rfm_issued   = 0;
    endfunction

    function automatic void cycle(input bit [Banks-1:0] act, input bit [Banks-1:0] refreshed,
                                  input bit [Banks-1:0] rfm, input int decrement,
                                  input int threshold);
      for (int bank = 0; bank < Banks; bank++) begin
        int lower = (refreshed[bank] ? decrement : 0) + (rfm[bank] ? threshold : 0);
        count[bank] = (count[bank] > lower) ? count[bank] - lower : 0;
        if (act[bank] && count[bank] < 255) count[bank]++;
        if (refreshed[bank]) device[bank] = (device[bank] > 80) ? device[bank] - 80 : 0;
        if (rfm[bank]) begin
          device[bank] = (device[bank] > 96) ? device[bank] - 96 : 0;
          rfm_issued++;
        end
        if (act[bank]) device[bank]++;
        if (device[bank] > device_worst) device_worst = device[bank];
      end
    endfunction
  endclass

endpackage
