  function automatic void set_config(int high, int low, int age, int drain, int streak);
    cfg.wq_high_mark = 6'(high);
    cfg.wq_low_mark = 6'(low);
    cfg.wq_age_max = 10'(age);
    cfg.drain_max = 6'(drain);
    cfg.streak_max = 4'(streak);
    model.high_mark = high;
    model.low_mark = low;
    model.age_max = age;
    model.drain_max = drain;
    model.streak_max = streak;
  endfunction

  // taken by the driver at the start of the next cycle
  function automatic void set_qos(int enable, int run_max);
    qos_en_next = enable != 0;
    qos_run_max_next = run_max;
    qos_pending = 1'b1;
  endfunction

  // priority on three times in four, with the run limits at their ends drawn often
  function automatic void draw_qos();
    int run_max;
    case ($urandom_range(3))
      0: run_max = 0;
      1: run_max = 1;
      2: run_max = 15;
      default: run_max = $urandom_range(15);
    endcase
    set_qos($urandom_range(3) != 0, run_max);
  endfunction

  // settings change in mid-traffic
  task automatic run_drawing_qos(int cycles);
    int left = cycles;
    while (left > 0) begin
      int span = $urandom_range(20, 400);
      if (span > left) span = left;
      run(span);
      left -= span;
      draw_qos();
    end
  endtask

  task automatic issue(request_t request);
    script.push_back(request);
  endtask

  // run until the script and held request are taken
  task automatic run_script(int limit);
    for (int k = 0; k < limit && (script.size() != 0 || held_valid); k++) @(cycle_done);
    checks++;
    if (script.size() != 0 || held_valid) fail("script not taken");
  endtask

  function automatic int count_pushes(bit write, int bank, int row, int col);
    int found = 0;
    foreach (push_log[k]) begin
      if ((push_log[k].entry.kind != TXN_READ) == write &&
            int'(push_log[k].entry.addr.bank) == bank && int'(push_log[k].entry.addr.row) == row &&
            int'(push_log[k].entry.addr.col) == col) begin
        found++;
      end
    end
    return found;
  endfunction

  task automatic expect_pushed(string what, int found);
    checks++;
    if (found < 0) fail($sformatf("%s never pushed", what));
  endtask

  // long random traffic with a reset in the middle of it
  task automatic test_random();
    int high = $urandom_range(8, 30);
    set_config(high, $urandom_range(high - 1), $urandom_range(20, 600), $urandom_range(1, 20),
               $urandom_range(6));
    random_requests = 1;
    request_percent = $urandom_range(40, 95);
    write_percent = $urandom_range(15, 60);
    pinned_percent = $urandom_range(60);
    full_percent = 50;
    rows_per_bank = $urandom_range(1, 4);
    // rows that differ only above the signature make false hits
    row_stride = $urandom_range(1) == 1 ? 16'h0110 : 16'h0101;
    banks_used = $urandom_range(1, NUM_BANKS);
    fill_delay_max = $urandom_range(8);
    pop_percent = $urandom_range(10, 80);
    clear_percent = $urandom_range(20);
    block_percent = $urandom_range(30);
    stop_percent = $urandom_range(10);
    critical_percent = $urandom_range(1) == 1 ? $urandom_range(100) : 0;
    war_percent = $urandom_range(30);
    draw_qos();
    $display("random: marks %0d/%0d age %0d drain %0d streak %0d, %0d%% writes, %0d banks, stride %0h",
             cfg.wq_high_mark, cfg.wq_low_mark, cfg.wq_age_max, cfg.drain_max, cfg.streak_max,
             write_percent, banks_used, row_stride);
    $display("random: %0d%% critical, %0d%% writes to queued reads, priority %0d, run limit %0d",
             critical_percent, war_percent, qos_en_next, qos_run_max_next);
    run_drawing_qos(5000);

    // reset in mid-traffic, with a request in the first cycle after it
    apply_reset(2);
    random_requests = 1;
    issue(make_request(1'b0, 0, 0, 0));
    run_drawing_qos(3000);
    drain_all(20000);
  endtask

  // DR1: dependencies inserted in the grant cycle and the push cycle clear
  task automatic test_dr1();
    request_t request;
    int first_line = 0;
    int second_line = 2;

    // a write inserted in the cycle the write it depends on is granted
    request = make_request(1'b1, 2, 5, 1);
    request.fill_delay = 3;
    issue(request);
    request = make_request(1'b1, 2, 5, 1);
    request.when = WHEN_WRITE_GRANTED;
    request.when_index = first_line;
    issue(request);
    run_script(50);

    // a read inheriting a dependency in the cycle the write is pushed
    request = make_request(1'b1, 3, 7, 2);
    request.fill_delay = 3;
    issue(request);
    request = make_request(1'b1, 3, 7, 2);
    request.full = 1'b0;
    issue(request);
    request = make_request(1'b0, 3, 7, 2);
    request.when = WHEN_WRITE_PUSHED;
    request.when_index = second_line;
    issue(request);
    run_script(50);

    // and one inheriting it in the grant cycle
    request = make_request(1'b1, 4, 9, 3);
    request.fill_delay = 3;
    issue(request);
    request = make_request(1'b1, 4, 9, 3);
    request.full = 1'b0;
    issue(request);
    request = make_request(1'b0, 4, 9, 3);
    request.when = WHEN_WRITE_GRANTED;
    request.when_index = 4;
    issue(request);
    run_script(50);

    run(40);
    expect_equal("writes to the first line", count_pushes(1'b1, 2, 5, 1), 2);
    expect_pushed("read inserted in the push cycle", find_push(1'b0, 3, 7, 2, 0));
    expect_pushed("read inserted in the grant cycle", find_push(1'b0, 4, 9, 3, 0));
    expect_equal("pushes", pushed, 8);
    drain_all(200);
  endtask

  // DR5: a hit to the old row arriving as a miss is granted must wait
  task automatic test_dr5();
    int release_cycle;
    int found;

    issue(make_request(1'b0, 4, 1, 0));
    issue(make_request(1'b0, 5, 1, 0));
    run_script(10);
    run(10);

    bank_hold[4] = 1;
    bank_hold[5] = 1;
    // hit inserted in the grant cycle of the miss
    issue(make_request(1'b0, 4, 2, 0));
    issue(make_request(1'b0, 4, 1, 1));
    run_script(10);
    // and one inserted in the push cycle
    issue(make_request(1'b0, 5, 2, 0));
    issue(make_request(1'b0, 0, 3, 0));
    issue(make_request(1'b0, 5, 1, 1));
    run_script(10);
    run(30);
    checks++;
    if (find_push(1'b0, 4, 1, 1, 0) >= 0 || find_push(1'b0, 5, 1, 1, 0) >= 0) begin
      fail("old-row read admitted behind a miss");
    end

    release_cycle = cycle;
    bank_hold[4]  = 0;
    bank_hold[5]  = 0;
    run(20);
    found = find_push(1'b0, 4, 1, 1, release_cycle);
    expect_pushed("bank 4 old-row read", found);
    found = find_push(1'b0, 5, 1, 1, release_cycle);
    expect_pushed("bank 5 old-row read", found);
    drain_all(200);
  endtask

  // DR14: A, M, H; the hit goes ahead of the older miss on an open row
  task automatic test_dr14();
    int hit_cycle;
    int miss_cycle;

    issue(make_request(1'b0, 6, 1, 0));
    run_script(10);
    run(10);

    // B holds read entry 0 so that M and H take entries 1 and 2, with the
    // pointer at 1: plain round robin would grant M first
    block_forced[6] = 1;
    block_forced[7] = 1;
    issue(make_request(1'b0, 7, 3, 0));
    issue(make_request(1'b0, 6, 2, 0));
    issue(make_request(1'b0, 6, 1, 1));
    run_script(10);
    run(5);
    block_forced[6] = 0;
    run(30);
    hit_cycle  = find_push(1'b0, 6, 1, 1, 0);
    miss_cycle = find_push(1'b0, 6, 2, 0, 0);
    expect_pushed("hit", hit_cycle);
    expect_pushed("miss", miss_cycle);
    checks++;
    if (hit_cycle >= miss_cycle) fail("miss granted ahead of the waiting hit");
    drain_all(200);
  endtask

  // streak limit: a waiting miss sees at most streak_max hits
  task automatic test_streak();
    int miss_cycle;
    int hits_before;
    int release_cycle;

    set_config(24, 8, 1023, 16, 3);
    issue(make_request(1'b0, 1, 1, 0));
    run_script(10);
    run(10);

    block_forced[1] = 1;
    issue(make_request(1'b0, 1, 2, 0));
    for (int k = 0; k < 8; k++) issue(make_request(1'b0, 1, 1, k % 4));
    run_script(20);
    run(3);
    block_forced[1] = 0;
    release_cycle   = cycle;
    run(60);
    miss_cycle = find_push(1'b0, 1, 2, 0, 0);
    expect_pushed("miss", miss_cycle);
    hits_before = 0;
    foreach (push_log[k]) begin
      if (push_log[k].cycle < miss_cycle && push_log[k].entry.addr.bank == 1 &&
            push_log[k].entry.addr.row == 1 && push_log[k].cycle >= release_cycle) begin
        hits_before++;
      end
    end
    expect_equal("hits admitted ahead of the miss", hits_before, 3);
    drain_all(200);
  endtask

  // an urgent queue whose only waiting miss is new: the streak must not stop
  // the old hits, or nothing in the bank can go
  task automatic test_streak_urgent();
    set_config(24, 8, 30, 16, 1);
    issue(make_request(1'b0, 0, 0, 0));
    run_script(10);
    run(10);

    // X keeps the first epoch open until both hits are waiting
    block_forced[0] = 1;
    block_forced[3] = 1;
    issue(make_request(1'b0, 3, 5, 0));
    issue(make_request(1'b0, 0, 0, 1));
    issue(make_request(1'b0, 0, 0, 2));
    run_script(10);
    run(5);
    block_forced[3] = 0;
    run(6);

    // the miss arrives after the hits became old, then the epoch ages out
    issue(make_request(1'b0, 0, 1, 0));
    run_script(10);
    run(40);
    checks++;
    if (!model.urgent[ReadQueue]) fail("read queue not urgent");
    block_forced[0] = 0;
    drain_all(200);
    expect_equal("hits pushed", count_pushes(1'b0, 0, 0, 1) + count_pushes(1'b0, 0, 0, 2), 2);
  endtask

  // queue full and empty
  task automatic test_full_empty();
    request_t request;

    stop_forced = 1;
    for (int k = 0; k < 31; k++) issue(make_request(1'b1, k % 8, k / 8, k % 4));
    request = make_request(1'b1, 3, 9, 1);
    request.scrub = 1'b1;
    issue(request);
    for (int k = 0; k < 32; k++) issue(make_request(1'b0, k % 8, 8 + k / 8, k % 4));
    run_script(200);
    run(2);
    expect_equal("rq_count when full", rq_count, 32);
    expect_equal("wq_count when full", wq_count, 32);
    expect_equal("rd_space when full", rd_space, 0);
    expect_equal("empty when full", empty, 0);

    // one more read waits for space
    issue(make_request(1'b0, 2, 12, 0));
    run(5);
    expect_equal("read held while full", held_valid, 1);
    stop_forced = 0;
    drain_all(400);
    expect_equal("rq_count when empty", rq_count, 0);
    expect_equal("wq_count when empty", wq_count, 0);
    expect_equal("pushes", pushed, 65);
  endtask

  // The logged cycles must start in read mode. Each grant is seen as a push in
  // the next cycle, and the mode of a cycle follows from the marks and the
  // write count of the cycle before. The drain limit and the age limit must
  // be out of reach, so that only the marks move the mode.
  function automatic void check_mark_turns(int start);
    string    names    [3] = '{"nothing", "a write", "a read"};
    int       granted  [int];
    bit       write_mode;
    bit       entered;
    bit       left;

    foreach (push_log[k]) granted[push_log[k].cycle] = push_log[k].entry.kind == TXN_READ ? 2 : 1;
    write_mode = 0;
    entered = 0;
    left = 0;
    for (int k = 0; k + 1 < cycle_log.size(); k++) begin
      cycle_record_t now = cycle_log[k];
      if (now.cycle >= start) begin
        int expected;
        int seen;
        if (write_mode) expected = now.write_eligible ? 1 : now.read_eligible ? 2 : 0;
        else expected = now.read_eligible ? 2 : now.write_eligible ? 1 : 0;
        seen = granted.exists(now.cycle + 1) ? granted[now.cycle + 1] : 0;
        checks++;
        if (seen != expected) begin
          fail($sformatf("%s mode at cycle %0d (write count %0d) granted %s, expected %s",
                         write_mode ? "write" : "read", now.cycle, now.wq_count, names[seen],
                         names[expected]));
        end
      end
      if (write_mode) begin
        write_mode = now.wq_count > int'(cfg.wq_low_mark);
        if (!write_mode) left = 1;
      end else begin
        write_mode = now.wq_count >= int'(cfg.wq_high_mark);
        if (write_mode) entered = 1;
      end
    end
    checks++;
    if (!entered || !left) fail($sformatf("write mode entered %0d, left %0d", entered, left));
  endfunction

  // drain mode at the high and low watermarks
  task automatic test_drain_marks();
    int start;
    int first_write;
    int reads_before;

    set_config(24, 8, 1023, 63, 4);

    // below the high mark the reads go first
    stop_forced = 1;
    for (int k = 0; k < 23; k++) issue(make_request(1'b1, k % 8, 1, k % 4));
    for (int k = 0; k < 30; k++) issue(make_request(1'b0, k % 8, 0, k % 4));
    run_script(200);
    start = cycle;
    stop_forced = 0;
    run(150);
    first_write  = -1;
    reads_before = 0;
    foreach (push_log[k]) begin
      if (push_log[k].cycle < start) continue;
      if (push_log[k].entry.kind != TXN_READ) begin
        first_write = k;
        break;
      end
      reads_before++;
    end
    checks++;
    if (reads_before < 20)
      fail($sformatf("write drained below the high mark after %0d reads", reads_before));
    drain_all(400);

    // At the high mark the writes go until the low mark. Each mode grants the
    // other queue only when its own has nothing eligible. The first cycle in
    // read mode can have no eligible read, because the reads are misses and
    // the writes of the cycle before left hits ready in their banks.
    stop_forced = 1;
    cycle_log.delete();
    log_cycles = 1;
    for (int k = 0; k < 24; k++) issue(make_request(1'b1, k % 8, 2, k % 4));
    for (int k = 0; k < 30; k++) issue(make_request(1'b0, k % 8, 3, k % 4));
    run_script(200);
    start = cycle;
    stop_forced = 0;
    run(150);
    log_cycles = 0;
    check_mark_turns(start);
    drain_all(400);
  endtask

  // write-age timer starts a drain under a steady read stream; the reads
  // rotate over seven banks so that exactly one is eligible in every cycle
  task automatic test_age();
    int write_cycle;
    int insert_cycle;

    set_config(24, 8, 60, 16, 4);
    random_requests = 1;
    request_percent = 100;
    write_percent = 0;
    rows_per_bank = 1;
    banks_used = 7;
    rotate_banks = 1;
    run(20);
    issue(make_request(1'b1, 7, 0, 3));
    run_script(20);
    insert_cycle = cycle - 1;
    run(120);
    write_cycle = find_push(1'b1, 7, 0, 3, 0);
    expect_pushed("aged write", write_cycle);
    checks++;
    if (write_cycle < insert_cycle + 60 || write_cycle > insert_cycle + 70) begin
      fail($sformatf("aged write inserted at %0d pushed at %0d", insert_cycle, write_cycle));
    end
    drain_all(400);
  endtask

  // a drain ends after drain_max writes while reads wait
  task automatic test_drain_limit();
    int run_length;
    int leading_writes;
    int longest;
    int full_runs;
    int reads_seen;
    int start;

    set_config(24, 8, 1023, 5, 4);
    stop_forced = 1;
    for (int k = 0; k < 30; k++) issue(make_request(1'b1, k % 8, 1, k % 4));
    for (int k = 0; k < 30; k++) issue(make_request(1'b0, k % 8, 0, k % 4));
    run_script(200);
    start = cycle;
    stop_forced = 0;
    run(200);
    run_length = 0;
    longest = 0;
    full_runs = 0;
    reads_seen = 0;
    foreach (push_log[k]) begin
      if (push_log[k].cycle < start) continue;
      if (push_log[k].entry.kind == TXN_READ) begin
        if (run_length == 5) full_runs++;
        run_length = 0;
        reads_seen++;
        if (reads_seen == 30) break;
      end else begin
        run_length++;
        if (run_length > longest) longest = run_length;
      end
    end
    checks++;
    if (longest > 5) fail($sformatf("%0d writes in a row while reads waited", longest));
    checks++;
    if (full_runs < 2) fail($sformatf("only %0d drains reached the limit", full_runs));
    drain_all(400);

    // reads that wait on a blocked bank still end the drain, so they go
    // first once the bank opens
    block_forced[0] = 1;
    stop_forced = 1;
    for (int k = 0; k < 10; k++) issue(make_request(1'b0, 0, 4, k % 4));
    for (int k = 0; k < 30; k++) issue(make_request(1'b1, k % 7 + 1, 5, k % 4));
    run_script(200);
    stop_forced = 0;
    run(14);
    block_forced[0] = 0;
    start = cycle;
    run(6);
    reads_seen = 0;
    foreach (push_log[k]) begin
      if (push_log[k].cycle > start && push_log[k].cycle <= start + 3 &&
            push_log[k].entry.kind == TXN_READ) begin
        reads_seen++;
      end
    end
    checks++;
    if (reads_seen == 0) fail("drain went on while reads waited on a blocked bank");
    drain_all(400);

    // A read granted in write mode, because the write banks are blocked,
    // clears the drain count, so the next run of writes is a whole drain.
    // The block must come before the limit, or the read would be owed, and
    // seven write banks keep a write eligible in every cycle after it.
    stop_forced = 1;
    for (int k = 0; k < 30; k++) issue(make_request(1'b1, k % 7 + 1, 6, k % 4));
    for (int k = 0; k < 20; k++) issue(make_request(1'b0, 0, 7, k % 4));
    run_script(200);
    start = cycle;
    stop_forced = 0;
    run(3);
    for (int b = 1; b < NUM_BANKS; b++) block_forced[b] = 1;
    run(2);
    for (int b = 1; b < NUM_BANKS; b++) block_forced[b] = 0;
    run(40);
    leading_writes = 0;
    run_length = 0;
    reads_seen = 0;
    foreach (push_log[k]) begin
      if (push_log[k].cycle < start) continue;
      if (push_log[k].entry.kind == TXN_READ) begin
        if (run_length > 0) break;
        reads_seen++;
      end else if (reads_seen == 0) begin
        leading_writes++;
      end else begin
        run_length++;
      end
    end
    checks++;
    if (leading_writes == 0 || leading_writes >= 5)
      fail($sformatf("%0d writes before the blocked read, expected 1 to 4", leading_writes));
    checks++;
    if (run_length != 5)
      fail($sformatf("%0d writes after a read granted in write mode, expected 5", run_length));
    drain_all(400);
  endtask

  // a coalescing write in the grant cycle cancels the push
  task automatic test_cancel();
    request_t request;
    int pushes;

    request = make_request(1'b1, 2, 3, 0);
    request.fill_delay = 2;
    issue(request);
    request = make_request(1'b1, 2, 3, 0);
    request.pinned = 1'b0;
    request.fill_delay = 6;
    request.when = WHEN_WRITE_GRANTED;
    request.when_index = 0;
    issue(request);
    run_script(30);
    run(30);
    expect_equal("cancelled grants", cancelled, 1);
    pushes = 0;
    foreach (push_log[k]) if (push_log[k].entry.kind != TXN_READ) pushes++;
    expect_equal("write pushes", pushes, 1);
    drain_all(200);
  endtask

  // A push refused by the guard clears the false hit, so the entry then waits
  // as a miss for its bank queue to empty.
  task automatic test_refused();
    int release_cycle;

    // rows 1 and 5 share a signature, so the push of row 1 marks row 5 a hit
    bank_hold[2] = 1;
    issue(make_request(1'b0, 2, 1, 0));
    issue(make_request(1'b0, 2, 5, 0));
    run_script(10);
    run(20);
    expect_equal("refused pushes", cancelled, 1);
    checks++;
    if (find_push(1'b0, 2, 5, 0, 0) >= 0) fail("false hit pushed behind a queued line");

    release_cycle = cycle;
    bank_hold[2]  = 0;
    run(20);
    expect_pushed("refused read", find_push(1'b0, 2, 5, 0, release_cycle));
    drain_all(200);
  endtask

  // Rows pushed to a bank since a cycle, one entry per change of row, which
  // is one activation each.
  function automatic string row_runs(int bank, int after);
    string runs = "";
    int last = -1;
    foreach (push_log[k]) begin
      int row = int'(push_log[k].entry.addr.row);
      if (push_log[k].cycle < after || int'(push_log[k].entry.addr.bank) != bank) continue;
      if (row != last) runs = {runs, $sformatf(" %0h", row)};
      last = row;
    end
    return runs;
  endfunction

  // Rows bb9, bbb and bbf, where bbb and bbf share a signature. The push of
  // bbb gives the queued bbf its false hit while the bank queue is empty, and
  // bbf must then wait as a miss until the lines of bbb have gone.
  task automatic test_false_hit_empty();
    int rows[7] = '{'hbb9, 'hbb9, 'hbbb, 'hbbf, 'hbbb, 'hbbb, 'hbbb};
    int cols[7] = '{0, 1, 1, 2, 0, 2, 3};
    int start;
    string runs;

    // reads offered in consecutive cycles to an idle bank
    start = cycle;
    for (int k = 0; k < 7; k++) issue(make_request(1'b0, 7, rows[k], cols[k]));
    run_script(20);
    run(60);
    runs = row_runs(7, start);
    $display("false_hit_empty: reads to rows%s", runs);
    expect_equal("cancelled read grants", cancelled, 1);
    checks++;
    if (runs != " bb9 bbb bbf") fail({"read rows opened as", runs, ", expected bb9 bbb bbf"});
    for (int k = 0; k < 7; k++) begin
      expect_equal($sformatf("pushes of read %0h/%0d", rows[k], cols[k]),
                   count_pushes(1'b0, 7, rows[k], cols[k]), 1);
    end
    drain_all(200);

    // the same lines as writes, all queued before the first grant
    cancelled = 0;
    stop_forced = 1;
    start = cycle;
    for (int k = 0; k < 7; k++) issue(make_request(1'b1, 6, rows[k], cols[k]));
    run_script(40);
    run(4);
    stop_forced = 0;
    run(60);
    runs = row_runs(6, start);
    $display("false_hit_empty: writes to rows%s", runs);
    expect_equal("cancelled write grants", cancelled, 1);
    checks++;
    if (runs != " bb9 bbb bbf") fail({"write rows opened as", runs, ", expected bb9 bbb bbf"});
    for (int k = 0; k < 7; k++) begin
      expect_equal($sformatf("pushes of write %0h/%0d", rows[k], cols[k]),
                   count_pushes(1'b1, 6, rows[k], cols[k]), 1);
    end
    drain_all(200);
  endtask

  // without the guard a miss joins a non-empty bank queue
  task automatic test_no_guard();
    int hold_cycle;

    issue(make_request(1'b0, 0, 1, 0));
    run_script(10);
    run(5);
    bank_hold[0] = 1;
    hold_cycle   = cycle;
    issue(make_request(1'b0, 0, 1, 1));
    issue(make_request(1'b0, 0, 2, 0));
    run_script(10);
    run(10);
    expect_pushed("miss behind a queued line", find_push(1'b0, 0, 2, 0, hold_cycle));
    drain_all(200);
  endtask

  // Classes of the read pushes since a cycle, one letter each. The class
  // cases send critical reads to columns 2 and 3 and ordinary reads below.
  function automatic string read_classes(int after);
    string classes = "";
    foreach (push_log[k]) begin
      if (push_log[k].cycle < after || push_log[k].entry.kind != TXN_READ) continue;
      classes = {classes, push_log[k].entry.addr.col >= 2 ? "c" : "o"};
    end
    return classes;
  endfunction

  // critical pushes in a row before each ordinary push
  function automatic void critical_runs(string classes, output int first, output int longest);
    int length = 0;
    first = -1;
    longest = 0;
    for (int k = 0; k < classes.len(); k++) begin
      if (classes[k] == "c") begin
        length++;
      end else begin
        if (first < 0) first = length;
        if (length > longest) longest = length;
        length = 0;
      end
    end
  endfunction

  // C is granted and inserted again at entry 0 while ordinary reads of one
  // row wait at entries 1 and 2, and entry 1 is refilled after each push. A
  // pointer shared by both scans would restart above C and grant entry 1 each
  // time, so entry 2 goes only if the ordinary pointer keeps its place.
  task automatic test_qos_pointers();
    int limits[3] = '{1, 4, 15};
    int critical_sent;
    int first_sent;
    request_t critical_read;

    critical_read = make_request(1'b0, 0, 1, 0);
    critical_read.critical = 1'b1;
    foreach (limits[n]) begin
      int start;
      int second_cycle;
      int first_reads;

      set_qos(1, limits[n]);
      stop_forced = 1;
      issue(critical_read);
      issue(make_request(1'b0, 1, 2, 1));
      issue(make_request(1'b0, 1, 2, 2));
      run_script(10);
      expect_equal("class of entry 0", model.queue[ReadQueue][0].critical, 1);
      expect_equal("column of entry 2", model.queue[ReadQueue][2].addr.col, 2);
      start = cycle;
      stop_forced = 0;
      critical_sent = 1;
      first_sent = 1;

      // refills follow the pushes seen at the port, not the model
      for (int k = 0; k < 80; k++) begin
        if (script.size() == 0 && !held_valid) begin
          if (count_pushes(1'b0, 0, 1, 0) == critical_sent) begin
            issue(critical_read);
            critical_sent++;
          end else if (count_pushes(1'b0, 1, 2, 1) == first_sent) begin
            issue(make_request(1'b0, 1, 2, 1));
            first_sent++;
          end
        end
        @(cycle_done);
      end
      second_cycle = find_push(1'b0, 1, 2, 2, start);
      expect_pushed("ordinary read at entry 2", second_cycle);
      first_reads = 0;
      foreach (push_log[k]) begin
        if (push_log[k].cycle >= start && (second_cycle < 0 || push_log[k].cycle < second_cycle) &&
            push_log[k].entry.kind == TXN_READ && push_log[k].entry.addr.bank == 1 &&
            push_log[k].entry.addr.col == 1) begin
          first_reads++;
        end
      end
      checks++;
      if (first_reads > 1) begin
        fail($sformatf("run limit %0d: entry 1 granted %0d times before entry 2", limits[n],
                       first_reads));
      end
      checks++;
      if (count_pushes(1'b0, 0, 1, 0) < 4) fail("critical read not granted again");
      drain_all(200);
      push_log.delete();
    end
  endtask

  // with critical and ordinary reads eligible in every bank, each run of
  // critical grants ends at the limit (0 acts as 1)
  task automatic test_qos_run();
    int limits[4] = '{0, 1, 4, 15};
    int first;
    int longest;
    int start;
    string classes;

    foreach (limits[n]) begin
      int limit = limits[n] == 0 ? 1 : limits[n];
      set_qos(1, limits[n]);
      stop_forced = 1;
      for (int k = 0; k < 16; k++) begin
        request_t request = make_request(1'b0, k % 8, 0, 2 + k / 8);
        request.critical = 1'b1;
        issue(request);
      end
      for (int k = 0; k < 8; k++) issue(make_request(1'b0, k, 0, 0));
      run_script(60);
      start = cycle;
      stop_forced = 0;
      drain_all(400);
      classes = read_classes(start);
      critical_runs(classes, first, longest);
      $display("qos_run: run limit %0d, reads %s", limits[n], classes);
      expect_equal("reads pushed", classes.len(), 24);
      expect_equal("first critical run", first, limit < 16 ? limit : 16);
      checks++;
      if (longest > limit) begin
        fail($sformatf("%0d critical grants in a row at limit %0d", longest, limit));
      end
      push_log.delete();
    end

    // the limit lowered in mid-run ends the run at once
    set_qos(1, 8);
    stop_forced = 1;
    for (int k = 0; k < 16; k++) begin
      request_t request = make_request(1'b0, k % 8, 0, 2 + k / 8);
      request.critical = 1'b1;
      issue(request);
    end
    for (int k = 0; k < 8; k++) issue(make_request(1'b0, k, 0, 0));
    run_script(60);
    start = cycle;
    stop_forced = 0;
    run(4);
    set_qos(1, 2);
    drain_all(400);
    classes = read_classes(start);
    critical_runs(classes, first, longest);
    $display("qos_run: run limit 8 then 2, reads %s", classes);
    expect_equal("critical run before the change", first, 4);
    checks++;
    if (classes.substr(5, 7) != "cco") fail("run after the change is not at the new limit");
  endtask

  // An ordinary read that a waiting write matches is scanned as critical,
  // but only with priority on and a critical read queued.
  task automatic test_qos_hold();
    request_t critical_read;
    request_t write;
    int held_cycle;
    int other_cycle;
    int start;

    critical_read = make_request(1'b0, 0, 0, 0);
    critical_read.critical = 1'b1;
    write = make_request(1'b1, 2, 0, 1);
    for (int phase = 0; phase < 3; phase++) begin
      apply_reset(2);
      push_log.delete();
      set_qos(phase != 2, 4);
      stop_forced = 1;
      if (phase == 1) issue(make_request(1'b0, 3, 0, 0));
      else issue(critical_read);
      issue(make_request(1'b0, 1, 0, 0));
      issue(make_request(1'b0, 2, 0, 1));
      issue(write);
      run(8);
      expect_equal("write held", held_valid, 1);
      start = cycle;
      stop_forced = 0;
      run(20);
      expect_equal("write taken", held_valid, 0);
      held_cycle  = find_push(1'b0, 2, 0, 1, start);
      other_cycle = find_push(1'b0, 1, 0, 0, start);
      expect_pushed("read that holds the write", held_cycle);
      expect_pushed("other ordinary read", other_cycle);
      checks++;
      if (phase == 0 && held_cycle > other_cycle) fail("read that holds a write not boosted");
      if (phase != 0 && held_cycle < other_cycle) begin
        fail($sformatf("read boosted %s",
                       phase == 1 ? "with no critical read" : "with priority off"));
      end
      drain_all(200);
    end
  endtask

  // mostly critical traffic, writes to queued reads and settings changed often
  task automatic test_qos_random();
    set_config(24, 8, $urandom_range(60, 600), $urandom_range(2, 16), $urandom_range(1, 6));
    random_requests = 1;
    request_percent = $urandom_range(60, 95);
    write_percent = $urandom_range(20, 40);
    critical_percent = $urandom_range(30, 90);
    war_percent = $urandom_range(30, 70);
    pinned_percent = 50;
    full_percent = 50;
    rows_per_bank = 2;
    row_stride = 16'h0101;
    banks_used = $urandom_range(2, NUM_BANKS);
    fill_delay_max = 3;
    pop_percent = $urandom_range(20, 80);
    clear_percent = 5;
    block_percent = 10;
    stop_percent = 2;
    draw_qos();
    $display("qos_random: %0d%% critical, %0d%% writes to queued reads, %0d banks",
             critical_percent, war_percent, banks_used);
    run_drawing_qos(6000);
    drain_all(20000);
  endtask

  // Ordinary reads in banks 5 to 7 under a steady stream of critical reads to
  // banks 0 to 4, each pushed critical read sent again at once. While two or
  // more ordinary reads wait, one of them is eligible in every cycle, so each
  // goes after exactly the run limit of critical grants.
  task automatic test_qos_stream();
    int first;
    int longest;
    int start;
    int sent;
    int last;
    int ordinary_pushed;
    string classes;

    set_qos(1, 15);
    stop_forced = 1;
    for (int k = 0; k < 12; k++) issue(make_request(1'b0, 5 + k % 3, 0, (k / 3) % 2));
    for (int k = 0; k < 16; k++) begin
      request_t request = make_request(1'b0, k % 5, 0, 2 + k % 2);
      request.critical = 1'b1;
      issue(request);
    end
    run_script(80);
    start = cycle;
    stop_forced = 0;
    sent = 16;
    for (int k = 0; k < 400; k++) begin
      int pushed_critical = 0;
      for (int bank = 0; bank < 5; bank++) begin
        pushed_critical += count_pushes(1'b0, bank, 0, 2) + count_pushes(1'b0, bank, 0, 3);
      end
      if (script.size() == 0 && !held_valid && pushed_critical + 16 > sent) begin
        request_t request = make_request(1'b0, sent % 5, 0, 2 + sent % 2);
        request.critical = 1'b1;
        issue(request);
        sent++;
      end
      @(cycle_done);
    end
    drain_all(400);
    classes = read_classes(start);
    $display("qos_stream: %0d critical reads sent, reads %s", sent, classes);

    // runs up to the last ordinary read, which may wait alone on its bank
    last = classes.len() - 1;
    while (last > 0 && classes[last] != "o") last--;
    critical_runs(classes.substr(0, last - 1), first, longest);
    ordinary_pushed = 0;
    for (int bank = 5; bank < 8; bank++) begin
      ordinary_pushed += count_pushes(1'b0, bank, 0, 0) + count_pushes(1'b0, bank, 0, 1);
    end
    expect_equal("ordinary reads pushed", ordinary_pushed, 12);
    expect_equal("first critical run", first, 15);
    expect_equal("longest critical run", longest, 15);
  endtask

  task automatic run_test(string name);
    case (name)
      "random": test_random();
      "dr1": test_dr1();
      "dr5": test_dr5();
      "dr14": test_dr14();
      "streak": test_streak();
      "streak_urgent": test_streak_urgent();
      "full_empty": test_full_empty();
      "drain_marks": test_drain_marks();
      "age": test_age();
      "drain_limit": test_drain_limit();
      "cancel": test_cancel();
      "refused": test_refused();
      "false_hit_empty": test_false_hit_empty();
      "no_guard": test_no_guard();
      "qos_pointers": test_qos_pointers();
      "qos_run": test_qos_run();
      "qos_hold": test_qos_hold();
      "qos_random": test_qos_random();
      "qos_stream": test_qos_stream();
      default: fail({"unknown test ", name});
    endcase
  endtask
