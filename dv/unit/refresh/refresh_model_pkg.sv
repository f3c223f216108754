package refresh_model_pkg;

  localparam int Banks = 8;

  function automatic longint gcd(input longint a, input longint b);
    longint x = a;
    longint y = b;
    while (y != 0) begin
      longint t = x % y;
      x = y;
      y = t;
    end
    return x;
  endfunction

  function automatic longint lcm(input longint a, input longint b);
    return a / gcd(a, b) * b;
  endfunction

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

    // exact phase of the tick counter, in units of 1/phase_unit of an interval
    longint phase_unit;
    longint phase;
    longint ticks_total;

    // device rule, refreshes due per bank
    real    device_due;

    longint ticks       [Banks];
    longint refs        [Banks];
    int     debt        [Banks];
    int     worst_debt;

    function new();
      reset(438, 3510, 1'b1, 8, 8);
    endfunction

    function automatic longint base_interval();
      return pb_en ? refi_pb : refi;
    endfunction

    function automatic longint unit_for(input longint base);
      longint unit = 1;
      for (int rate = 0; rate < 4; rate++) begin
        if (scaled(base, rate) > 0) unit = lcm(unit, scaled(base, rate));
      end
      return unit;
    endfunction

    function automatic void reset(input longint new_refi_pb, input longint new_refi,
                                  input bit new_pb_en, input int new_postpone,
                                  input int new_pullin);
      refi_pb = new_refi_pb;
      refi = new_refi;
      pb_en = new_pb_en;
      postpone = new_postpone;
      pullin = new_pullin;
      phase_unit = unit_for(base_interval());
      phase = 0;
      ticks_total = 0;
      device_due = 0.0;
      worst_debt = 0;
      for (int bank = 0; bank < Banks; bank++) begin
        ticks[bank] = 0;
        refs[bank]  = 0;
        debt[bank]  = 0;
      end
    endfunction

    // a new interval keeps the elapsed fraction, rounded toward the next tick
    function automatic void set_interval(input longint new_refi_pb, input longint new_refi,
                                         input bit new_pb_en);
      longint old_unit = phase_unit;
      refi_pb = new_refi_pb;
      refi = new_refi;
      pb_en = new_pb_en;
      phase_unit = unit_for(base_interval());
      if (old_unit != phase_unit) begin
        phase = longint'($ceil(real'(phase) * real'(phase_unit) / real'(old_unit)));
      end
    endfunction

    // One controller cycle: the refreshes reported in it and whether the
    // counter runs. The controller counts at the rate of the cycle before,
    // the device at the rate of the cycle itself.
    function automatic void cycle(input int rate, input int device_rate, input bit running,
                                  input bit [Banks-1:0] refreshed);
      bit [Banks-1:0] due = '0;
      if (running) begin
        longint interval = scaled(base_interval(), rate);
        longint device_interval = scaled(base_interval(), device_rate);
        longint period = pb_en ? 8 * device_interval : device_interval;
        if (interval > 0) begin
          phase += 2 * (phase_unit / interval);
          if (phase >= phase_unit) begin
            phase -= phase_unit;
            if (pb_en) due[int'(ticks_total%longint'(Banks))] = 1'b1;
            else due = '1;
            ticks_total++;
          end
        end
        if (period > 0) device_due += 2.0 / real'(period);
      end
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
