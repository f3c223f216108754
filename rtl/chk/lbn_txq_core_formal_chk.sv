module lbn_txq_core_formal_chk #(
    parameter int unsigned RQ_DEPTH = 32,
    parameter int unsigned WQ_DEPTH = 32,
    parameter int unsigned NUM_BANKS = 8,
    parameter int unsigned ROW_W = 16,
    parameter int unsigned COL_W = 2,
    parameter int unsigned SIG_W = 2,
    parameter int unsigned PAYLOAD_W = 12,
    parameter bit GUARD_EN = 1'b1,
    localparam int unsigned RqIndexWidth = RQ_DEPTH > 1 ? unsigned'($clog2(RQ_DEPTH)) : 1,
    localparam int unsigned WqIndexWidth = WQ_DEPTH > 1 ? unsigned'($clog2(WQ_DEPTH)) : 1,
    localparam int unsigned BankWidth = NUM_BANKS > 1 ? unsigned'($clog2(NUM_BANKS)) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic [5:0] cfg_drain_max,
    input logic cfg_qos_en,
    input logic [3:0] cfg_qos_run_max,

    input logic                    ins_valid,
    input logic                    ins_write,
    input logic                    ins_critical,
    input logic [       ROW_W-1:0] ins_row,
    input logic [   BankWidth-1:0] ins_bank,
    input logic [       COL_W-1:0] ins_col,
    input logic [WqIndexWidth-1:0] ins_wr_line,
    input logic                    ins_dep_valid,
    input logic [WqIndexWidth-1:0] ins_dep_index,
    input logic [   PAYLOAD_W-1:0] ins_payload,
    input logic [RqIndexWidth-1:0] read_insert_index,
    input logic [       ROW_W-1:0] lookup_row,
    input logic [   BankWidth-1:0] lookup_bank,
    input logic [       COL_W-1:0] lookup_col,
    input logic                    lookup_write,
    input logic [    RQ_DEPTH-1:0] read_match,
    input logic [    WQ_DEPTH-1:0] write_match,
    input logic                    write_match_granted,
    input logic                    fill_set_valid,
    input logic [WqIndexWidth-1:0] fill_set_index,
    input logic                    fill_done_valid,
    input logic [WqIndexWidth-1:0] fill_done_index,
    input logic                    fill_done_full,

    input logic [ RQ_DEPTH-1:0] read_valid,
    input logic [ WQ_DEPTH-1:0] write_valid,
    input logic [ RQ_DEPTH-1:0] read_eligible,
    input logic [ WQ_DEPTH-1:0] write_eligible,
    input logic [ RQ_DEPTH-1:0] read_dep_valid,
    input logic [ WQ_DEPTH-1:0] write_dep_valid,
    input logic [ WQ_DEPTH-1:0] write_fill_pending,
    input logic [ RQ_DEPTH-1:0] read_hit,
    input logic [ WQ_DEPTH-1:0] write_hit,
    input logic [ RQ_DEPTH-1:0] read_pick_onehot,
    input logic [ WQ_DEPTH-1:0] write_pick_onehot,
    input logic                 read_grant,
    input logic                 write_grant,
    input logic [BankWidth-1:0] read_pick_bank,
    input logic [BankWidth-1:0] write_pick_bank,
    input logic                 grant_valid_q,
    input logic [ RQ_DEPTH-1:0] grant_read_onehot_q,
    input logic [ WQ_DEPTH-1:0] grant_write_onehot_q,

    input logic                    push_valid,
    input logic                    push_write,
    input logic [       ROW_W-1:0] push_row,
    input logic [   BankWidth-1:0] push_bank,
    input logic [       COL_W-1:0] push_col,
    input logic [WqIndexWidth-1:0] push_wr_line,
    input logic                    push_full,
    input logic [   PAYLOAD_W-1:0] push_payload,
    input logic                    rd_free,

    input logic [NUM_BANKS-1:0] bank_empty,
    input logic [NUM_BANKS-1:0] bank_full,
    input logic [NUM_BANKS-1:0] bank_block,
    input logic [NUM_BANKS-1:0] tail_clear,
    input logic                 stop
);

  localparam int unsigned ReadPassWidth = unsigned'($clog2(RQ_DEPTH + 1));
  localparam int unsigned WritePassWidth = unsigned'($clog2(WQ_DEPTH + 1));
  localparam int unsigned WaitWidth = 16;
  localparam int unsigned TwoBankWaitBound = 2;
  localparam int unsigned RunMaxLimit = 15;
  localparam int unsigned ClassPassBound = RQ_DEPTH * (RunMaxLimit + 1);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // events
  logic [RQ_DEPTH-1:0] read_inserted;
  logic [WQ_DEPTH-1:0] write_inserted;
  logic [RQ_DEPTH-1:0] read_granted;
  logic [WQ_DEPTH-1:0] write_granted;
  logic [RQ_DEPTH-1:0] read_pushed;
  logic [WQ_DEPTH-1:0] write_pushed;
  logic [WQ_DEPTH-1:0] fill_set;
  logic [WQ_DEPTH-1:0] fill_done;
  logic                insert_dep_open;

  assign read_inserted = RQ_DEPTH'(ins_valid && !ins_write) << read_insert_index;
  assign write_inserted = WQ_DEPTH'(ins_valid && ins_write) << ins_wr_line;
  assign read_granted = read_pick_onehot & {RQ_DEPTH{read_grant}};
  assign write_granted = write_pick_onehot & {WQ_DEPTH{write_grant}};
  assign read_pushed = grant_read_onehot_q & {RQ_DEPTH{push_valid && !push_write}};
  assign write_pushed = grant_write_onehot_q & {WQ_DEPTH{push_valid && push_write}};
  assign fill_set = WQ_DEPTH'(fill_set_valid) << fill_set_index;
  assign fill_done = WQ_DEPTH'(fill_done_valid) << fill_done_index;
  assign insert_dep_open = ins_dep_valid && !write_pushed[ins_dep_index];

  // shadow entries
  logic [       ROW_W-1:0] read_row_q        [RQ_DEPTH];
  logic [   BankWidth-1:0] read_bank_q       [RQ_DEPTH];
  logic [       COL_W-1:0] read_col_q        [RQ_DEPTH];
  logic [   PAYLOAD_W-1:0] read_payload_q    [RQ_DEPTH];
  logic [    RQ_DEPTH-1:0] read_dep_open_q;
  logic [WqIndexWidth-1:0] read_dep_index_q  [RQ_DEPTH];
  logic [       ROW_W-1:0] write_row_q       [WQ_DEPTH];
  logic [   BankWidth-1:0] write_bank_q      [WQ_DEPTH];
  logic [       COL_W-1:0] write_col_q       [WQ_DEPTH];
  logic [    WQ_DEPTH-1:0] write_full_q;
  logic [    WQ_DEPTH-1:0] write_newest_q;
  logic [    WQ_DEPTH-1:0] write_fill_open_q;
  logic [    WQ_DEPTH-1:0] write_dep_open_q;
  logic [WqIndexWidth-1:0] write_dep_index_q [WQ_DEPTH];

  for (genvar entry = 0; entry < RQ_DEPTH; entry++) begin : g_read_shadow
    always_ff @(posedge clk) begin
      if (read_inserted[entry]) begin
        read_row_q[entry]       <= ins_row;
        read_bank_q[entry]      <= ins_bank;
        read_col_q[entry]       <= ins_col;
        read_payload_q[entry]   <= ins_payload;
        read_dep_index_q[entry] <= ins_dep_index;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_dep_open_q[entry] <= 1'b0;
      end else if (read_inserted[entry]) begin
        read_dep_open_q[entry] <= insert_dep_open;
      end else if (write_pushed[read_dep_index_q[entry]]) begin
        read_dep_open_q[entry] <= 1'b0;
      end
    end
  end

  for (genvar entry = 0; entry < WQ_DEPTH; entry++) begin : g_write_shadow
    always_ff @(posedge clk) begin
      if (write_inserted[entry]) begin
        write_row_q[entry]       <= ins_row;
        write_bank_q[entry]      <= ins_bank;
        write_col_q[entry]       <= ins_col;
        write_dep_index_q[entry] <= ins_dep_index;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_dep_open_q[entry]  <= 1'b0;
        write_newest_q[entry]    <= 1'b0;
        write_fill_open_q[entry] <= 1'b0;
        write_full_q[entry]      <= 1'b0;
      end else begin
        if (write_inserted[entry]) begin
          write_newest_q[entry] <= 1'b1;
        end else if (ins_valid && ins_write && ins_dep_valid &&
                     ins_dep_index == WqIndexWidth'(entry)) begin
          write_newest_q[entry] <= 1'b0;
        end

        if (write_inserted[entry]) begin
          write_dep_open_q[entry] <= insert_dep_open;
        end else if (write_pushed[write_dep_index_q[entry]]) begin
          write_dep_open_q[entry] <= 1'b0;
        end

        if (write_inserted[entry] || fill_set[entry]) begin
          write_fill_open_q[entry] <= 1'b1;
        end else if (fill_done[entry]) begin
          write_fill_open_q[entry] <= 1'b0;
        end

        if (write_inserted[entry]) begin
          write_full_q[entry] <= 1'b0;
        end else if (fill_done[entry]) begin
          write_full_q[entry] <= write_full_q[entry] || fill_done_full;
        end
      end
    end
  end

  // pushed entry
  logic [RqIndexWidth-1:0] read_push_index;
  logic [WqIndexWidth-1:0] write_push_index;

  always_comb begin
    read_push_index  = '0;
    write_push_index = '0;
    for (int index = 0; index < RQ_DEPTH; index++) begin
      if (grant_read_onehot_q[index]) read_push_index = RqIndexWidth'(index);
    end
    for (int index = 0; index < WQ_DEPTH; index++) begin
      if (grant_write_onehot_q[index]) write_push_index = WqIndexWidth'(index);
    end
  end

  // bank tail rows, and the bank state seen one cycle earlier
  logic [NUM_BANKS-1:0] tail_valid_q;
  logic [    ROW_W-1:0] tail_row_q    [NUM_BANKS];
  logic [NUM_BANKS-1:0] bank_pushed;
  logic [NUM_BANKS-1:0] bank_empty_q;
  logic [NUM_BANKS-1:0] bank_block_q;
  logic [NUM_BANKS-1:0] bank_pushed_q;
  logic [NUM_BANKS-1:0] admitted_q;
  logic                 push_tail_hit;

  assign bank_pushed = NUM_BANKS'(push_valid) << push_bank;

  logic [NUM_BANKS-1:0] admitted;

  // a bank queue that fills without a push took a maintenance admission
  assign admitted = bank_empty_q & ~bank_empty & ~bank_pushed_q;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_tail
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tail_valid_q[bank] <= 1'b0;
      end else if (bank_pushed[bank] || tail_clear[bank] || admitted[bank]) begin
        tail_valid_q[bank] <= bank_pushed[bank];
      end
    end

    always_ff @(posedge clk) begin
      if (bank_pushed[bank]) tail_row_q[bank] <= push_row;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_empty_q  <= '1;
      bank_block_q  <= '0;
      bank_pushed_q <= '0;
      admitted_q    <= '0;
    end else begin
      bank_empty_q  <= bank_empty;
      bank_block_q  <= bank_block;
      bank_pushed_q <= bank_pushed;
      admitted_q    <= admitted;
    end
  end

  assign push_tail_hit = tail_valid_q[push_bank] && !admitted[push_bank] &&
      tail_row_q[push_bank] == push_row;

  // a read takes a free entry and every push carries what was inserted
  read_insert_free_a :
  assert property (ins_valid && !ins_write |-> !read_valid[read_insert_index]);

  rd_free_a :
  assert property (rd_free == |read_pushed);

  read_push_fields_a :
  assert property (push_valid && !push_write |->
      push_row == read_row_q[read_push_index] && push_bank == read_bank_q[read_push_index] &&
      push_col == read_col_q[read_push_index] && push_payload == read_payload_q[read_push_index]);

  write_push_fields_a :
  assert property (push_valid && push_write |->
      push_row == write_row_q[write_push_index] && push_bank == write_bank_q[write_push_index] &&
      push_col == write_col_q[write_push_index] && push_wr_line == write_push_index &&
      push_full == write_full_q[write_push_index]);

  // write lookup on the whole line, read lookup on bank, column and signature
  logic [RQ_DEPTH-1:0] read_match_expected;
  logic [WQ_DEPTH-1:0] write_match_expected;

  always_comb begin
    for (int entry = 0; entry < RQ_DEPTH; entry++) begin
      read_match_expected[entry] = read_valid[entry] &&
          read_row_q[entry][SIG_W-1:0] == lookup_row[SIG_W-1:0] &&
          read_bank_q[entry] == lookup_bank && read_col_q[entry] == lookup_col;
    end
    for (int entry = 0; entry < WQ_DEPTH; entry++) begin
      write_match_expected[entry] = write_valid[entry] &&
          write_newest_q[entry] && write_row_q[entry] == lookup_row &&
          write_bank_q[entry] == lookup_bank && write_col_q[entry] == lookup_col;
    end
  end

  read_match_a :
  assert property (read_match == read_match_expected);

  write_match_a :
  assert property (write_match == write_match_expected);

  write_match_granted_a :
  assert property (write_match_granted == |(write_match_expected & grant_write_onehot_q));

  // no push ahead of the write it depends on or of its own write data
  read_push_dep_a :
  assert property ((read_pushed & read_dep_open_q) == '0);

  write_push_dep_a :
  assert property ((write_pushed & write_dep_open_q) == '0);

  write_push_filled_a :
  assert property ((write_pushed & write_fill_open_q) == '0);

  read_dep_exact_a :
  assert property (((read_dep_valid ^ read_dep_open_q) & read_valid) == '0);

  write_dep_exact_a :
  assert property (((write_dep_valid ^ write_dep_open_q) & write_valid) == '0);

  write_fill_exact_a :
  assert property (((write_fill_pending ^ write_fill_open_q) & write_valid) == '0);

  // grants
  read_grant_not_pushing_a :
  assert property ((read_granted & grant_read_onehot_q) == '0);

  write_grant_not_pushing_a :
  assert property ((write_granted & grant_write_onehot_q) == '0);

  grant_register_a :
  assert property ($onehot0(
      {grant_read_onehot_q, grant_write_onehot_q}
  ) && grant_valid_q == |{grant_read_onehot_q, grant_write_onehot_q});

  stop_a :
  assert property (stop |-> !read_grant && !write_grant);

  work_conserving_a :
  assert property (!stop && |{read_eligible, write_eligible} |-> read_grant || write_grant);

  // The block is taken a cycle late, and fullness is never missed.
  read_grant_bank_a :
  assert property (read_grant |-> !bank_full[read_pick_bank] && !bank_block_q[read_pick_bank]);

  write_grant_bank_a :
  assert property (write_grant |-> !bank_full[write_pick_bank] && !bank_block_q[write_pick_bank]);

  // A row miss goes only into an empty bank queue, decided at the push. A
  // grant predicted as a miss is pushed unless its write took a coalesce or a
  // maintenance admission reached the bank in the grant cycle or the one
  // before, which the scan cannot see yet. An entry therefore loses at most
  // one grant to a false hit for each change of its bank's tail row.
  if (GUARD_EN) begin : g_guard
    logic granted_miss_q;
    logic granted_fill;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) granted_miss_q <= 1'b0;
      else granted_miss_q <= |(read_granted & ~read_hit) || |(write_granted & ~write_hit);
    end

    assign granted_fill = |(grant_write_onehot_q & write_fill_pending);

    miss_push_empty_a :
    assert property (push_valid && !push_tail_hit |-> bank_empty[push_bank]);

    miss_grant_pushed_a :
    assert property (grant_valid_q && granted_miss_q && !granted_fill && !admitted[push_bank] &&
        !admitted_q[push_bank] |-> push_valid);
  end

  // read classes, as each read is scanned
  logic [RQ_DEPTH-1:0] class_critical_q;
  logic                critical_queued_q;
  logic [RQ_DEPTH-1:0] scanned_critical;
  logic [RQ_DEPTH-1:0] scanned_critical_q;
  logic [RQ_DEPTH-1:0] class_changed;
  logic                critical_scan_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_critical_q <= '0;
    end else if (ins_valid && !ins_write) begin
      class_critical_q[read_insert_index] <= ins_critical;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      critical_queued_q  <= 1'b0;
      scanned_critical_q <= '0;
    end else begin
      critical_queued_q <= |(read_valid & class_critical_q) ||
          (ins_valid && !ins_write && ins_critical);
      scanned_critical_q <= scanned_critical;
    end
  end

  assign scanned_critical = {RQ_DEPTH{cfg_qos_en}} &
      (class_critical_q | (read_match & {RQ_DEPTH{lookup_write && critical_queued_q}}));
  assign class_changed = scanned_critical ^ scanned_critical_q;
  assign critical_scan_grant = |(read_granted & scanned_critical);

  // Round-robin passes of the writes. The reads are counted per class below.
  for (genvar entry = 0; entry < WQ_DEPTH; entry++) begin : g_write_passes
    logic [WritePassWidth-1:0] passes_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        passes_q <= '0;
      end else if (write_grant) begin
        passes_q <= write_granted[entry] || !write_eligible[entry] ? '0 :
            passes_q + WritePassWidth'(passes_q != WritePassWidth'(WQ_DEPTH));
      end
    end

    write_passes_a :
    assert property (passes_q < WritePassWidth'(WQ_DEPTH));
  end

  // drain_max as in the previous cycle
  logic [          5:0] drain_max_q;
  logic                 drain_max_stable;
  logic [WaitWidth-1:0] read_wait_bound;
  logic [WaitWidth-1:0] class_wait_bound;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_max_q <= '0;
    end else begin
      drain_max_q <= cfg_drain_max;
    end
  end

  assign drain_max_stable = drain_max_q == cfg_drain_max;
  assign read_wait_bound  = WaitWidth'(RQ_DEPTH * (32'(cfg_drain_max) + 1));
  assign class_wait_bound = WaitWidth'(ClassPassBound * (32'(cfg_drain_max) + 1));

  // writes granted in a row while a read is eligible
  logic [6:0] write_run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_run_q <= '0;
    end else begin
      write_run_q <= write_grant && |read_eligible && drain_max_stable ?
          write_run_q + 7'(write_run_q != '1) : '0;
    end
  end

  write_run_a :
  assert property (drain_max_stable |-> write_run_q <= 7'(cfg_drain_max));

  // Cycles eligible without a grant. The bound without classes holds only
  // while no critical read has been queued since the wait began.
  for (genvar entry = 0; entry < RQ_DEPTH; entry++) begin : g_read_wait
    logic [WaitWidth-1:0] wait_q;
    logic                 critical_seen_q;
    logic                 waits_on;

    assign waits_on = read_eligible[entry] && !stop && !read_granted[entry] && drain_max_stable &&
        !class_changed[entry];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q          <= '0;
        critical_seen_q <= 1'b0;
      end else begin
        wait_q          <= waits_on ? wait_q + WaitWidth'(wait_q != '1) : '0;
        critical_seen_q <= waits_on && (critical_seen_q || critical_queued_q);
      end
    end

    read_wait_a :
    assert property (read_eligible[entry] && !stop && drain_max_stable |->
        wait_q < (critical_seen_q || critical_queued_q ? class_wait_bound : read_wait_bound));

    if (NUM_BANKS == 2) begin : g_two_banks
      read_wait_two_banks_a :
      assert property (read_eligible[entry] && !stop |-> wait_q < WaitWidth'(TwoBankWaitBound));
    end
  end

  if (NUM_BANKS == 2) begin : g_write_wait
    for (genvar entry = 0; entry < WQ_DEPTH; entry++) begin : g_entry
      logic [WaitWidth-1:0] wait_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wait_q <= '0;
        end else begin
          wait_q <= write_eligible[entry] && !stop && !write_granted[entry] ?
              wait_q + WaitWidth'(wait_q != '1) : '0;
        end
      end

      write_wait_two_banks_a :
      assert property (write_eligible[entry] && !stop |-> wait_q < WaitWidth'(TwoBankWaitBound));
    end
  end

  // Read classes, counted per read scan from the class view above. The
  // pointers and the run counter are taken from the bound core by name.
  if (1) begin : g_read_class
    localparam int unsigned RunWidth = 4;

    logic [    RQ_DEPTH-1:0] critical_eligible;
    logic [    RQ_DEPTH-1:0] ordinary_eligible;
    logic                    critical_grant;
    logic                    ordinary_grant;
    logic [    RunWidth-1:0] run_limit;
    logic [    RunWidth-1:0] run_limit_q;
    logic                    qos_en_q;
    logic                    class_settings_stable;
    logic                    settings_stable;
    logic [   WaitWidth-1:0] critical_wait_bound;
    logic [   WaitWidth-1:0] ordinary_wait_bound;
    logic [RqIndexWidth-1:0] read_grant_index;
    logic [RqIndexWidth-1:0] critical_pointer_q;
    logic [RqIndexWidth-1:0] ordinary_pointer_q;

    // entries that a scan from the pointer meets before the given one
    function automatic logic [RqIndexWidth-1:0] scan_distance(logic [RqIndexWidth-1:0] pointer,
                                                              int unsigned entry);
      return RqIndexWidth'((entry + RQ_DEPTH - 1 - 32'(pointer)) % RQ_DEPTH);
    endfunction

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        run_limit_q <= '0;
        qos_en_q    <= 1'b0;
      end else begin
        run_limit_q <= run_limit;
        qos_en_q    <= cfg_qos_en;
      end
    end

    read_scan_class_a :
    assert property (((scanned_critical ^ lbn_txq_core.read_scan_critical) & read_valid) == '0);

    assign critical_eligible = read_eligible & scanned_critical;
    assign ordinary_eligible = read_eligible & ~scanned_critical;
    assign critical_grant = critical_scan_grant;
    assign ordinary_grant = read_grant && !critical_scan_grant;
    assign run_limit = cfg_qos_run_max == '0 ? RunWidth'(1) : cfg_qos_run_max;

    // A cycle with PRIO_EN low clears the run counter, which lets a further
    // run pass, so the ordinary bounds count again after a change of either
    // class setting.
    assign class_settings_stable = run_limit == run_limit_q && cfg_qos_en == qos_en_q;
    assign settings_stable = drain_max_stable && class_settings_stable;

    always_comb begin
      read_grant_index = '0;
      for (int index = 0; index < RQ_DEPTH; index++) begin
        if (read_granted[index]) read_grant_index = RqIndexWidth'(index);
      end
    end

    // each pointer moves on the grants of its own class, to the granted entry
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        critical_pointer_q <= RqIndexWidth'(RQ_DEPTH - 1);
        ordinary_pointer_q <= RqIndexWidth'(RQ_DEPTH - 1);
      end else begin
        if (critical_grant) critical_pointer_q <= read_grant_index;
        if (ordinary_grant) ordinary_pointer_q <= read_grant_index;
      end
    end

    read_critical_pointer_a :
    assert property (lbn_txq_core.u_critical_scan.pointer_q == critical_pointer_q);

    read_ordinary_pointer_a :
    assert property (lbn_txq_core.u_read_scan.pointer_q == ordinary_pointer_q);

    // at most one ordinary grant before each of the RQ_DEPTH critical grants
    assign critical_wait_bound = WaitWidth'(2 * RQ_DEPTH * (32'(cfg_drain_max) + 1));

    // a run of run_limit critical grants before each of the RQ_DEPTH ordinary grants
    assign ordinary_wait_bound =
        WaitWidth'(RQ_DEPTH * (32'(run_limit) + 1) * (32'(cfg_drain_max) + 1));

    for (genvar entry = 0; entry < RQ_DEPTH; entry++) begin : g_entry
      logic [ReadPassWidth-1:0] critical_passes_q;
      logic [ReadPassWidth-1:0] ordinary_passes_q;
      logic [     RunWidth-1:0] run_q;
      logic                     run_passed;
      logic                     ordinary_passed_q;
      logic [ RqIndexWidth-1:0] critical_distance;
      logic [ RqIndexWidth-1:0] ordinary_distance;
      logic [    WaitWidth-1:0] critical_wait_q;
      logic [    WaitWidth-1:0] ordinary_wait_q;
      logic [    WaitWidth-1:0] critical_grants_q;
      logic [    WaitWidth-1:0] ordinary_grants_q;
      logic [     RunWidth-1:0] limit_run_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          critical_passes_q <= '0;
        end else if (critical_grant) begin
          critical_passes_q <= read_granted[entry] || !critical_eligible[entry] ? '0 :
              critical_passes_q + ReadPassWidth'(critical_passes_q != ReadPassWidth'(RQ_DEPTH));
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ordinary_passes_q <= '0;
        end else if (ordinary_grant) begin
          ordinary_passes_q <= read_granted[entry] || !ordinary_eligible[entry] ? '0 :
              ordinary_passes_q + ReadPassWidth'(ordinary_passes_q != ReadPassWidth'(RQ_DEPTH));
        end
      end

      assign critical_distance = scan_distance(critical_pointer_q, entry);
      assign ordinary_distance = scan_distance(ordinary_pointer_q, entry);
      assign run_passed = critical_grant && ordinary_eligible[entry];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          run_q <= '0;
        end else if (!cfg_qos_en || ordinary_grant || !read_valid[entry]) begin
          run_q <= '0;
        end else if (run_passed) begin
          run_q <= run_q + RunWidth'(run_q != '1);
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ordinary_passed_q <= 1'b0;
        end else if (read_grant) begin
          ordinary_passed_q <= ordinary_grant && critical_eligible[entry];
        end
      end

      // read grants of either class that passed this read while it was
      // eligible in one class
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          critical_grants_q <= '0;
        end else if (read_grant) begin
          critical_grants_q <= read_granted[entry] || !critical_eligible[entry] ? '0 :
              critical_grants_q + WaitWidth'(critical_grants_q != '1);
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ordinary_grants_q <= '0;
          limit_run_q       <= '0;
        end else if (!class_settings_stable) begin
          ordinary_grants_q <= '0;
          limit_run_q       <= '0;
        end else if (read_grant) begin
          ordinary_grants_q <= read_granted[entry] || !ordinary_eligible[entry] ? '0 :
              ordinary_grants_q + WaitWidth'(ordinary_grants_q != '1);
          limit_run_q <= ordinary_grant || !read_valid[entry] ? '0 :
              limit_run_q + RunWidth'(run_passed && limit_run_q != '1);
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          critical_wait_q <= '0;
          ordinary_wait_q <= '0;
        end else begin
          critical_wait_q <= critical_eligible[entry] && !stop && !read_granted[entry] &&
              settings_stable ? critical_wait_q + WaitWidth'(critical_wait_q != '1) : '0;
          ordinary_wait_q <= ordinary_eligible[entry] && !stop && !read_granted[entry] &&
              settings_stable ? ordinary_wait_q + WaitWidth'(ordinary_wait_q != '1) : '0;
        end
      end

      read_critical_passes_a :
      assert property (critical_passes_q < ReadPassWidth'(RQ_DEPTH));

      read_ordinary_passes_a :
      assert property (ordinary_passes_q < ReadPassWidth'(RQ_DEPTH));

      read_critical_approach_a :
      assert property (32'(critical_passes_q) + 32'(critical_distance) < RQ_DEPTH);

      read_ordinary_approach_a :
      assert property (32'(ordinary_passes_q) + 32'(ordinary_distance) < RQ_DEPTH);

      read_run_a :
      assert property (run_passed |-> run_q < run_limit);

      read_ordinary_once_a :
      assert property (read_grant && critical_eligible[entry] && ordinary_passed_q |->
          critical_grant);

      read_run_count_a :
      assert property (limit_run_q <= lbn_txq_core.run_count_q);

      read_run_limit_a :
      assert property (class_settings_stable |-> limit_run_q <= run_limit);

      read_critical_grant_count_a :
      assert property (32'(critical_grants_q) <=
          2 * 32'(critical_passes_q) + 32'(ordinary_passed_q));

      read_ordinary_grant_count_a :
      assert property (class_settings_stable |-> 32'(ordinary_grants_q) <=
          (32'(run_limit) + 1) * 32'(ordinary_passes_q) + 32'(limit_run_q));

      read_critical_grants_a :
      assert property (32'(critical_grants_q) < 2 * RQ_DEPTH);

      read_ordinary_grants_a :
      assert property (class_settings_stable |->
          32'(ordinary_grants_q) < RQ_DEPTH * (32'(run_limit) + 1));

      read_critical_wait_a :
      assert property (critical_eligible[entry] && !stop && settings_stable |->
          critical_wait_q < critical_wait_bound);

      read_ordinary_wait_a :
      assert property (ordinary_eligible[entry] && !stop && settings_stable |->
          ordinary_wait_q < ordinary_wait_bound);

    end
  end

endmodule

bind lbn_txq_core lbn_txq_core_formal_chk #(
    .RQ_DEPTH (RQ_DEPTH),
    .WQ_DEPTH (WQ_DEPTH),
    .NUM_BANKS(NUM_BANKS),
    .ROW_W    (ROW_W),
    .COL_W    (COL_W),
    .SIG_W    (SIG_W),
    .PAYLOAD_W(PAYLOAD_W),
    .GUARD_EN (GUARD_EN)
) txq_formal_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cfg_drain_max       (cfg_drain_max),
    .cfg_qos_en          (cfg_qos_en),
    .cfg_qos_run_max     (cfg_qos_run_max),
    .ins_valid           (ing_txq_ins_valid_s1),
    .ins_write           (ing_txq_ins_write_s1),
    .ins_critical        (ing_txq_ins_critical_s1),
    .ins_row             (ing_txq_ins_row_s1),
    .ins_bank            (ing_txq_ins_bank_s1),
    .ins_col             (ing_txq_ins_col_s1),
    .ins_wr_line         (ing_txq_ins_wr_line_s1),
    .ins_dep_valid       (ing_txq_ins_dep_valid_s1),
    .ins_dep_index       (ing_txq_ins_dep_idx_s1),
    .ins_payload         (ing_txq_ins_payload_s1),
    .read_insert_index   (read_free_index),
    .lookup_row          (ing_txq_lookup_row_s1),
    .lookup_bank         (ing_txq_lookup_bank_s1),
    .lookup_col          (ing_txq_lookup_col_s1),
    .lookup_write        (ing_txq_lookup_write_s1),
    .read_match          (txq_ing_rd_match_s1),
    .write_match         (txq_ing_wr_match_s1),
    .write_match_granted (txq_ing_wr_granted_s1),
    .fill_set_valid      (ing_txq_fill_set_valid),
    .fill_set_index      (ing_txq_fill_set_idx),
    .fill_done_valid     (ing_txq_fill_done_valid),
    .fill_done_index     (ing_txq_fill_done_idx),
    .fill_done_full      (ing_txq_fill_done_full),
    .read_valid          (read_valid),
    .write_valid         (write_valid_unused),
    .read_eligible       (read_eligible),
    .write_eligible      (write_eligible),
    .read_dep_valid      (u_read_entries.dep_valid_q),
    .write_dep_valid     (u_write_entries.dep_valid_q),
    .write_fill_pending  (write_fill_pending),
    .read_hit            (u_read_entries.hit_q),
    .write_hit           (u_write_entries.hit_q),
    .read_pick_onehot    (read_pick_onehot),
    .write_pick_onehot   (write_pick_onehot),
    .read_grant          (read_grant),
    .write_grant         (write_grant),
    .read_pick_bank      (u_read_entries.bank_q[read_pick_index]),
    .write_pick_bank     (u_write_entries.bank_q[write_pick_index]),
    .grant_valid_q       (grant_valid_q),
    .grant_read_onehot_q (grant_read_onehot_q),
    .grant_write_onehot_q(grant_write_onehot_q),
    .push_valid          (txq_bke_push_valid),
    .push_write          (txq_bke_push_write),
    .push_row            (txq_bke_push_row),
    .push_bank           (txq_bke_push_bank),
    .push_col            (txq_bke_push_col),
    .push_wr_line        (txq_bke_push_wr_line),
    .push_full           (txq_bke_push_full),
    .push_payload        (txq_bke_push_payload),
    .rd_free             (txq_ing_rd_free),
    .bank_empty          (bke_txq_bank_empty),
    .bank_full           (bke_txq_bank_full),
    .bank_block          (bke_txq_bank_block),
    .tail_clear          (bke_txq_tail_clear),
    .stop                (mnt_txq_stop)
);
