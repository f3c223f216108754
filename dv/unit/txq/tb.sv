// The checks take every compared value as a 64-bit number, so narrower
// values widen at each call on purpose.
/* verilator lint_off WIDTHEXPAND */
module tb;

  import lbn_pkg::*;
  import txq_model_pkg::*;

`ifdef TXQ_NO_GUARD
  localparam bit GUARD_EN = 1'b0;
`else
  localparam bit GUARD_EN = 1'b1;
`endif
`ifdef TXQ_NO_ECC
  localparam bit ECC_EN = 1'b0;
`else
  localparam bit ECC_EN = 1'b1;
`endif

  localparam int ScrubLine = int'(WB_SCRUB_LINE);

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // design under test
  ctrl_cfg_t                  cfg;
  line_addr_t                 lookup;
  logic                       lookup_write;
  logic       [ RQ_DEPTH-1:0] rd_match;
  logic       [ WQ_DEPTH-1:0] wr_match;
  logic                       wr_dep_valid;
  wbidx_t                     wr_dep_idx;
  logic                       wr_full;
  logic                       wr_granted;
  logic                       rd_space;
  logic                       rd_free;
  logic                       ins_valid;
  txq_ins_t                   ins;
  logic                       fill_set_valid;
  wbidx_t                     fill_set_idx;
  logic                       fill_done_valid;
  wbidx_t                     fill_done_idx;
  logic                       fill_done_full;
  logic                       push_valid;
  bq_entry_t                  push;
  logic       [NUM_BANKS-1:0] pend_hit;
  logic       [NUM_BANKS-1:0] pend_miss;
  logic       [NUM_BANKS-1:0] bank_empty;
  logic       [NUM_BANKS-1:0] bank_full;
  logic       [NUM_BANKS-1:0] tail_clear;
  logic       [NUM_BANKS-1:0] bank_block;
  logic                       stop;
  logic       [          5:0] rq_count;
  logic       [          5:0] wq_count;
  logic                       empty;

  lbn_txn_queue #(
      .ECC_EN  (ECC_EN),
      .GUARD_EN(GUARD_EN)
  ) dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .grp_chn_cfg            (cfg),
      .ing_txq_lookup_s1      (lookup),
      .ing_txq_lookup_write_s1(lookup_write),
      .txq_ing_rd_match_s1    (rd_match),
      .txq_ing_wr_match_s1    (wr_match),
      .txq_ing_wr_dep_valid_s1(wr_dep_valid),
      .txq_ing_wr_dep_idx_s1  (wr_dep_idx),
      .txq_ing_wr_full_s1     (wr_full),
      .txq_ing_wr_granted_s1  (wr_granted),
      .txq_ing_rd_space       (rd_space),
      .txq_ing_rd_free        (rd_free),
      .ing_txq_ins_valid_s1   (ins_valid),
      .ing_txq_ins_s1         (ins),
      .ing_txq_fill_set_valid (fill_set_valid),
      .ing_txq_fill_set_idx   (fill_set_idx),
      .ing_txq_fill_done_valid(fill_done_valid),
      .ing_txq_fill_done_idx  (fill_done_idx),
      .ing_txq_fill_done_full (fill_done_full),
      .txq_bke_push_valid     (push_valid),
      .txq_bke_push           (push),
      .txq_bke_pend_hit       (pend_hit),
      .txq_bke_pend_miss      (pend_miss),
      .bke_txq_bank_empty     (bank_empty),
      .bke_txq_bank_full      (bank_full),
      .bke_txq_tail_clear     (tail_clear),
      .bke_txq_bank_block     (bank_block),
      .mnt_txq_stop           (stop),
      .txq_crg_rq_count       (rq_count),
      .txq_crg_wq_count       (wq_count),
      .txq_mnt_empty          (empty)
  );

  txq_model model;
  inputs_t  in;

  int       reset_request;
  bit       started;
  event     cycle_done;
  int       cycle;
  int       errors;
  int       checks;
  string    test_name;

  // bank engine stand-in
  int       bank_count       [NUM_BANKS];
  bit       bank_hold        [NUM_BANKS];
  bit       bank_pop         [NUM_BANKS];
  int       block_left       [NUM_BANKS];
  bit       block_forced     [NUM_BANKS];
  bit       clear_forced     [NUM_BANKS];
  bit       tail_valid       [NUM_BANKS];
  row_t     tail_row         [NUM_BANKS];
  int       pop_percent;
  int       clear_percent;
  int       block_percent;
  int       stop_percent;
  int       stop_left;
  bit       stop_forced;

  // ingress stand-in
  typedef enum int {
    WHEN_NOW,
    WHEN_WRITE_GRANTED,
    WHEN_WRITE_PUSHED
  } when_e;

  typedef struct {
    bit         write;
    bit         critical;
    line_addr_t addr;
    bit         pinned;
    bit         full;
    int         fill_delay;
    bit         scrub;
    when_e      when;
    int         when_index;
  } request_t;

  request_t script          [$];
  request_t held;
  bit       held_valid;
  bit       random_requests;
  int       request_percent;
  int       write_percent;
  int       critical_percent;
  int       war_percent;
  int       pinned_percent;
  int       full_percent;
  int       rows_per_bank;
  row_t     row_stride;
  int       banks_used;
  bit       rotate_banks;
  int       next_bank;
  int       fill_delay_max;
  bit       fill_waiting;
  int       fill_due;
  int       fill_index;
  bit       fill_full;
  int       free_lines      [$];
  bit       scrub_line_free;
  int       release_due     [$];
  int       release_line    [$];
  int       next_tag;

  // class settings waiting for the next cycle
  bit       qos_pending;
  bit       qos_en_next;
  int       qos_run_max_next;

  // statistics
  int       inserted;
  int       pushed;
  int       forwarded;
  int       coalesced;
  int       cancelled;

  // push log for directed checks
  typedef struct {
    int        cycle;
    bq_entry_t entry;
    int        wq_count;
  } push_record_t;

  push_record_t push_log[$];

  // write count and eligibility of each cycle, for the drain checks
  typedef struct {
    int cycle;
    int wq_count;
    bit read_eligible;
    bit write_eligible;
  } cycle_record_t;

  cycle_record_t cycle_log[$];
  bit            log_cycles;

  function automatic void fail(string message);
    errors++;
    $error("%s cycle %0d: %s", test_name, cycle, message);
  endfunction

  function automatic void expect_equal(string what, longint actual, longint expected);
    checks++;
    if (actual != expected) fail($sformatf("%s is %0h, expected %0h", what, actual, expected));
  endfunction

  // state of the stand-ins
  function automatic void reset_environment();
    model.reset();
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_count[b] = 0;
      bank_hold[b] = 0;
      block_left[b] = 0;
      block_forced[b] = 0;
      clear_forced[b] = 0;
      tail_valid[b] = 0;
    end
    stop_left   = 0;
    stop_forced = 0;
    script.delete();
    held_valid   = 0;
    fill_waiting = 0;
    free_lines.delete();
    for (int line = 0; line < ScrubLine; line++) free_lines.push_back(line);
    scrub_line_free = 1;
    release_due.delete();
    release_line.delete();
  endfunction

  task automatic apply_reset(int cycles);
    reset_request = cycles;
    wait (reset_request == 0);
  endtask

  function automatic line_addr_t random_addr();
    line_addr_t addr;
    if (rotate_banks) begin
      addr.bank = bank_t'(next_bank % banks_used);
      next_bank++;
    end else begin
      addr.bank = bank_t'($urandom_range(banks_used - 1));
    end
    addr.row = row_t'($urandom_range(rows_per_bank - 1)) * row_stride;
    addr.col = lcol_t'($urandom_range(3));
    return addr;
  endfunction

  // address of a queued read, so that a write waits on it
  function automatic line_addr_t queued_read_addr();
    int queued[$];
    for (int i = 0; i < Depth; i++) if (model.queue[ReadQueue][i].valid) queued.push_back(i);
    if (queued.size() == 0) return random_addr();
    return model.queue[ReadQueue][queued[$urandom_range(queued.size() - 1)]].addr;
  endfunction

  // a write's class is drawn as well, and the queues must ignore it
  function automatic request_t random_request();
    request_t request;
    request.write = $urandom_range(99) < write_percent;
    request.critical = $urandom_range(99) < critical_percent;
    request.addr = request.write && $urandom_range(99) < war_percent ? queued_read_addr() :
        random_addr();
    request.pinned = $urandom_range(99) < pinned_percent;
    request.full = $urandom_range(99) < full_percent;
    request.fill_delay = $urandom_range(fill_delay_max);
    request.scrub = request.write && $urandom_range(99) < 2;
    request.when = WHEN_NOW;
    request.when_index = 0;
    return request;
  endfunction

  function automatic bit request_due(request_t request);
    case (request.when)
      WHEN_WRITE_GRANTED:
      return model.grant_valid && model.grant_queue == WriteQueue &&
          model.grant_index == request.when_index;
      WHEN_WRITE_PUSHED:
      return model.push_valid && model.grant_q_queue == WriteQueue &&
          model.grant_q_index == request.when_index;
      default: return 1'b1;
    endcase
  endfunction

  function automatic int write_match_index();
    for (int i = 0; i < WQ_DEPTH; i++) if (model.write_match[i]) return i;
    return -1;
  endfunction

  // ingress decision, following the ordering rules on the model's lookup
  // answer; returns 0 when the request must wait
  function automatic bit decide(request_t request);
    int match = write_match_index();
    if (model.match_granted) return 1'b0;
    if (!request.write) begin
      if (match >= 0 && model.match_full) begin
        forwarded++;
        return 1'b1;
      end
      if (!model.read_space) return 1'b0;
      in.insert_valid = 1'b1;
      in.insert = '0;
      in.insert.critical = request.critical;
      in.insert.addr = request.addr;
      in.insert.tag = tag_t'(next_tag);
      next_tag++;
      if (match >= 0) begin
        in.insert.link_valid = 1'b1;
        in.insert.link_idx = wbidx_t'(match);
        in.insert.dep_valid = model.match_dep_valid;
        in.insert.dep_idx = wbidx_t'(model.match_dep_index);
      end
      return 1'b1;
    end
    if (model.read_match != '0) return 1'b0;
    if (match >= 0 && !request.pinned && !request.scrub) begin
      in.fill_set_valid = 1'b1;
      in.fill_set_index = match;
      fill_waiting = 1'b1;
      fill_due = cycle + 1 + request.fill_delay;
      fill_index = match;
      fill_full = request.full;
      coalesced++;
      return 1'b1;
    end
    begin
      int line;
      if (request.scrub) begin
        if (!scrub_line_free) return 1'b0;
        line = ScrubLine;
        scrub_line_free = 1'b0;
      end else begin
        if (free_lines.size() == 0) return 1'b0;
        line = free_lines.pop_front();
      end
      in.insert_valid = 1'b1;
      in.insert = '0;
      in.insert.write = 1'b1;
      in.insert.critical = request.critical;
      in.insert.addr = request.addr;
      in.insert.tag = tag_t'(next_tag);
      in.insert.wr_line = wbidx_t'(line);
      in.insert.scrub = request.scrub;
      if (match >= 0) begin
        in.insert.dep_valid = 1'b1;
        in.insert.dep_idx   = wbidx_t'(match);
      end
      fill_waiting = 1'b1;
      fill_due = cycle + 1 + request.fill_delay;
      fill_index = line;
      fill_full = request.full;
      return 1'b1;
    end
  endfunction

  function automatic void compare_outputs();
    expect_equal("push_valid", push_valid, model.push_valid);
    if (model.push_valid) expect_equal("push", push, model.push);
    expect_equal("rd_match", rd_match, model.read_match);
    expect_equal("wr_match", wr_match, model.write_match);
    expect_equal("wr_dep_valid", wr_dep_valid, model.match_dep_valid);
    if (model.match_dep_valid) expect_equal("wr_dep_idx", wr_dep_idx, model.match_dep_index);
    expect_equal("wr_full", wr_full, model.match_full);
    expect_equal("wr_granted", wr_granted, model.match_granted);
    expect_equal("rd_space", rd_space, model.read_space);
    expect_equal("rd_free", rd_free, model.push_valid && model.grant_q_queue == ReadQueue);
    expect_equal("rq_count", rq_count, model.count[ReadQueue]);
    expect_equal("wq_count", wq_count, model.count[WriteQueue]);
    expect_equal("empty", empty, model.count[ReadQueue] == 0 && model.count[WriteQueue] == 0);
    expect_equal("pend_hit", pend_hit, model.pend_hit);
    expect_equal("pend_miss", pend_miss, model.pend_miss);
    if (model.match_count > 1) fail("more than one newest write matches a line");
  endfunction

  // bank stand-in checks on a push, independent of the model; the guard
  // looks at the bank queue as the push cycle starts
  function automatic void check_push();
    int b = int'(push.addr.bank);
    if (bank_count[b] >= BQ_DEPTH) fail($sformatf("push to full bank %0d", b));
    if (GUARD_EN && bank_count[b] > 0 &&
        !(tail_valid[b] && tail_row[b] == push.addr.row)) begin
      fail($sformatf("row miss admitted to non-empty bank %0d", b));
    end
    if (push.kind == TXN_WRITE || push.kind == TXN_RMW) begin
      release_due.push_back(cycle + 1 + $urandom_range(20));
      release_line.push_back(int'(push.wr_line));
    end
    push_log.push_back('{cycle: cycle, entry: push, wq_count: int'(wq_count)});
    pushed++;
  endfunction

  // A test resumes at the clock edge, so a setting it wrote at once would race
  // the design's flops. The driver applies it here instead, with the inputs.
  function automatic void apply_qos();
    if (!qos_pending) return;
    cfg.qos_en = qos_en_next;
    cfg.qos_run_max = 4'(qos_run_max_next);
    model.qos_en = qos_en_next;
    model.run_max = qos_run_max_next;
    qos_pending = 1'b0;
  endfunction

  // first half of a cycle, just after the rising edge: choose and drive inputs
  function automatic void begin_cycle();
    request_t request;
    bit       have_request;
    bit       taken;

    apply_qos();

    // bank engine inputs
    in = '{default: 0};
    for (int b = 0; b < NUM_BANKS; b++) begin
      in.bank_empty[b] = bank_count[b] == 0;
      in.bank_full[b]  = bank_count[b] == BQ_DEPTH;
      if (block_left[b] > 0) block_left[b]--;
      else if ($urandom_range(999) < block_percent) block_left[b] = $urandom_range(1, 12);
      in.bank_block[b] = block_left[b] > 0 || block_forced[b];
      in.tail_clear[b] = bank_count[b] == 0 &&
          ($urandom_range(99) < clear_percent || clear_forced[b]);
      clear_forced[b] = 0;
    end
    if (stop_left > 0) stop_left--;
    else if ($urandom_range(999) < stop_percent) stop_left = $urandom_range(1, 20);
    in.stop = stop_left > 0 || stop_forced;

    // write data done
    if (fill_waiting && cycle >= fill_due) begin
      in.fill_done_valid = 1'b1;
      in.fill_done_index = fill_index;
      in.fill_done_full = fill_full;
      fill_waiting = 1'b0;
    end

    // request
    in.lookup = line_addr_t'($urandom);
    in.lookup.row = row_t'($urandom_range(rows_per_bank - 1)) * row_stride;
    model.evaluate(in);
    have_request = 1'b0;
    if (held_valid) begin
      request = held;
      have_request = 1'b1;
    end else if (!fill_waiting) begin
      if (script.size() > 0) begin
        if (request_due(script[0])) begin
          request = script.pop_front();
          have_request = 1'b1;
        end
      end else if (random_requests && $urandom_range(99) < request_percent) begin
        request = random_request();
        have_request = 1'b1;
      end
    end
    // a write at the ingress decision holds the reads it matches
    if (have_request) begin
      in.lookup = request.addr;
      in.lookup_write = request.write;
      model.evaluate(in);
      taken = decide(request);
      held_valid = !taken;
      held = request;
      if (in.insert_valid) inserted++;
    end

    // drive
    lookup = in.lookup;
    lookup_write = in.lookup_write;
    ins_valid = in.insert_valid;
    ins = in.insert;
    fill_set_valid = in.fill_set_valid;
    fill_set_idx = wbidx_t'(in.fill_set_index);
    fill_done_valid = in.fill_done_valid;
    fill_done_idx = wbidx_t'(in.fill_done_index);
    fill_done_full = in.fill_done_full;
    bank_empty = in.bank_empty;
    bank_full = in.bank_full;
    tail_clear = in.tail_clear;
    bank_block = in.bank_block;
    stop = in.stop;
  endfunction

  function automatic void log_cycle();
    cycle_record_t record = '{cycle: cycle, wq_count: int'(wq_count), default: 0};
    for (int i = 0; i < Depth; i++) begin
      record.read_eligible |= model.eligible[ReadQueue][i];
      record.write_eligible |= model.eligible[WriteQueue][i];
    end
    cycle_log.push_back(record);
  endfunction

  // second half: check outputs and advance the model
  function automatic void end_cycle();
    compare_outputs();
    if (log_cycles) log_cycle();
    if (model.grant_q_valid && !model.push_valid) cancelled++;
    if (push_valid) check_push();
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_pop[b] = bank_count[b] > 0 && !bank_hold[b] && $urandom_range(99) < pop_percent;
    end
    model.step(in);
  endfunction

  // at the rising edge: the bank stand-in takes pushes and pops
  function automatic void after_edge();
    for (int b = 0; b < NUM_BANKS; b++) begin
      bit pushed_here = push_valid && int'(push.addr.bank) == b;
      bank_count[b] += int'(pushed_here) - int'(bank_pop[b]);
      if (pushed_here) begin
        tail_valid[b] = 1;
        tail_row[b]   = push.addr.row;
      end else if (in.tail_clear[b]) begin
        tail_valid[b] = 0;
      end
    end
    for (int k = release_due.size() - 1; k >= 0; k--) begin
      if (release_due[k] <= cycle) begin
        if (release_line[k] == ScrubLine) scrub_line_free = 1;
        else free_lines.push_back(release_line[k]);
        release_due.delete(k);
        release_line.delete(k);
      end
    end
    cycle++;
  endfunction

  // the only process that advances time for the tests
  initial begin : driver
    wait (started);
    forever begin
      if (reset_request > 0) begin
        rst_n = 1'b0;
        ins_valid = 1'b0;
        fill_set_valid = 1'b0;
        fill_done_valid = 1'b0;
        stop = 1'b0;
        tail_clear = '0;
        bank_block = '0;
        bank_empty = '1;
        bank_full = '0;
        lookup = '0;
        lookup_write = 1'b0;
        ins = '0;
        repeat (reset_request) @(posedge clk);
        #1;
        rst_n = 1'b1;
        reset_environment();
        reset_request = 0;
      end
      begin_cycle();
      #4;
      end_cycle();
      @(posedge clk);
      after_edge();
      ->cycle_done;
      #1;
    end
  end

  task automatic run(int cycles);
    repeat (cycles) @(cycle_done);
  endtask

  // the model's view of what is left, for a hang
  function automatic void dump_state();
    $display("mode %0d turn %0d owed %0d drain %0d urgent %0d/%0d age %0d/%0d held %0d fill %0d",
             model.write_mode, model.write_turn, model.read_owed, model.drain_count,
             model.urgent[0], model.urgent[1], model.age[0], model.age[1], held_valid,
             fill_waiting);
    for (int b = 0; b < NUM_BANKS; b++) begin
      $display("bank %0d: count %0d tail %0d/%0h streak %0d miss_waits %0d hit_ready %0d", b,
               bank_count[b], model.tail_valid[b], model.tail_row[b], model.streak[b],
               model.miss_waits[b], model.hit_ready[b]);
    end
    for (int q = 0; q < 2; q++) begin
      for (int i = 0; i < Depth; i++) begin
        entry_t e = model.queue[q][i];
        if (!e.valid) continue;
        $display("%s %0d: bank %0d row %0h col %0d hit %0d fill %0d dep %0d/%0d old %0d",
                 q == 0 ? "read" : "write", i, e.addr.bank, e.addr.row, e.addr.col, e.hit, e.fill,
                 e.dep_valid, e.dep_index, e.old);
        $display("  ready %0d eligible %0d", model.ready[q][i], model.eligible[q][i]);
      end
    end
  endfunction

  // stop new requests and let everything leave
  task automatic drain_all(int limit);
    random_requests = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_hold[b] = 0;
      block_forced[b] = 0;
    end
    block_percent = 0;
    stop_percent  = 0;
    stop_forced   = 0;
    for (int k = 0; k < limit; k++) begin
      if (script.size() == 0 && !held_valid && !fill_waiting && empty && !model.grant_q_valid)
        break;
      @(cycle_done);
    end
    checks++;
    if (!empty || script.size() != 0 || held_valid) begin
      fail($sformatf("queues not empty after %0d cycles (rq %0d, wq %0d)", limit, rq_count, wq_count
           ));
      dump_state();
    end
  endtask

  function automatic request_t make_request(bit write, int bank, int row, int col);
    request_t request;
    request.write = write;
    request.critical = 1'b0;
    request.scrub = 1'b0;
    request.fill_delay = 0;
    request.when_index = 0;
    request.addr = '{row: row_t'(row), bank: bank_t'(bank), col: lcol_t'(col)};
    request.pinned = 1'b1;
    request.full = 1'b1;
    request.when = WHEN_NOW;
    return request;
  endfunction

  function automatic int find_push(bit write, int bank, int row, int col, int after);
    foreach (push_log[k]) begin
      bit is_write = push_log[k].entry.kind != TXN_READ;
      if (push_log[k].cycle >= after && is_write == write &&
          int'(push_log[k].entry.addr.bank) == bank && int'(push_log[k].entry.addr.row) == row &&
          int'(push_log[k].entry.addr.col) == col) begin
        return push_log[k].cycle;
      end
    end
    return -1;
  endfunction

  function automatic void quiet_environment();
    random_requests = 0;
    critical_percent = 0;
    war_percent = 0;
    pop_percent = 100;
    clear_percent = 0;
    block_percent = 0;
    stop_percent = 0;
    fill_delay_max = 0;
    rows_per_bank = 1;
    row_stride = 16'h0101;
    banks_used = NUM_BANKS;
    rotate_banks = 0;
  endfunction

  `include "txq_tests.svh"

  // fresh counters, knobs and settings before each test
  task automatic prepare();
    cfg = CTRL_CFG_DEFAULT;
    set_config(int'(cfg.wq_high_mark), int'(cfg.wq_low_mark), int'(cfg.wq_age_max),
               int'(cfg.drain_max), int'(cfg.streak_max));
    set_qos(int'(cfg.qos_en), int'(cfg.qos_run_max));
    quiet_environment();
    push_log.delete();
    cycle_log.delete();
    log_cycles = 0;
    next_tag = 0;
    next_bank = 0;
    inserted = 0;
    pushed = 0;
    forwarded = 0;
    coalesced = 0;
    cancelled = 0;
    apply_reset(2);
  endtask

  task automatic run_named(string name);
    int errors_before = errors;
    prepare();
    run_test(name);
    $display("%s: %0d inserted, %0d pushed, %0d forwarded, %0d coalesced, %0d cancelled", name,
             inserted, pushed, forwarded, coalesced, cancelled);
    if (errors != errors_before) $display("%s: %0d errors", name, errors - errors_before);
  endtask

  initial begin
    int unsigned seed;
    string name;
    string names[$];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", name)) name = "all";
    void'($urandom(seed));
    model = new();
    model.guard = GUARD_EN;
    model.ecc = ECC_EN;
    model.sig_width = int'(dut.ROW_SIG_W);
    errors = 0;
    checks = 0;
    cycle = 0;
    test_name = "reset";
    quiet_environment();
    rst_n = 1'b0;
    reset_request = 3;
    started = 1'b1;
    wait (reset_request == 0);

    if (name == "all") begin
      if (GUARD_EN) begin
        names = '{
            "dr1",
            "dr5",
            "dr14",
            "streak",
            "streak_urgent",
            "cancel",
            "refused",
            "false_hit_empty",
            "full_empty",
            "drain_marks",
            "age",
            "drain_limit",
            "qos_pointers",
            "qos_run",
            "qos_hold",
            "qos_stream",
            "qos_random",
            "random"
        };
      end else begin
        names = '{
            "no_guard",
            "dr1",
            "cancel",
            "full_empty",
            "drain_marks",
            "age",
            "drain_limit",
            "qos_pointers",
            "qos_run",
            "qos_stream",
            "qos_random",
            "random"
        };
      end
      foreach (names[k]) begin
        test_name = names[k];
        run_named(names[k]);
      end
    end else begin
      test_name = name;
      run_named(name);
    end

    if (errors == 0 && checks > 0) begin
      $display("PASS: txq %s (guard %0d, ecc %0d, seed %0d), %0d checks", name, GUARD_EN, ECC_EN,
               seed, checks);
    end else begin
      $fatal(1, "FAIL: txq %s (guard %0d, ecc %0d, seed %0d), %0d errors in %0d checks", name,
             GUARD_EN, ECC_EN, seed, errors, checks);
    end
    $finish;
  end

endmodule
