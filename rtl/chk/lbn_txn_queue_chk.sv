module lbn_txn_queue_chk #(
    parameter int unsigned RQ_DEPTH = 32,
    parameter int unsigned WQ_DEPTH = 32,
    parameter int unsigned NUM_BANKS = 8,
    parameter int unsigned ROW_W = 16,
    parameter int unsigned SIG_W = 2,
    parameter bit GUARD_EN = 1'b1,
    localparam int unsigned RqIndexWidth = RQ_DEPTH > 1 ? unsigned'($clog2(RQ_DEPTH)) : 1,
    localparam int unsigned WqIndexWidth = WQ_DEPTH > 1 ? unsigned'($clog2(WQ_DEPTH)) : 1,
    localparam int unsigned BankWidth = NUM_BANKS > 1 ? unsigned'($clog2(NUM_BANKS)) : 1,
    localparam int unsigned RqCountWidth = unsigned'($clog2(RQ_DEPTH + 1)),
    localparam int unsigned WqCountWidth = unsigned'($clog2(WQ_DEPTH + 1)),
    localparam int unsigned RunWidth = 4
) (
    input logic clk,
    input logic rst_n,

    input logic                qos_en,
    input logic [RunWidth-1:0] qos_run_max,
    input logic [RunWidth-1:0] run_count,

    input logic                    read_insert,
    input logic [RqIndexWidth-1:0] read_insert_index,
    input logic [       ROW_W-1:0] insert_row,
    input logic                    insert_critical,
    input logic                    lookup_write,
    input logic [    RQ_DEPTH-1:0] read_match,
    input logic                    write_insert,
    input logic [WqIndexWidth-1:0] write_insert_index,
    input logic                    insert_dep_valid,
    input logic [WqIndexWidth-1:0] insert_dep_index,
    input logic                    fill_set_valid,
    input logic [WqIndexWidth-1:0] fill_set_index,
    input logic                    fill_done_valid,
    input logic [WqIndexWidth-1:0] fill_done_index,
    input logic                    rd_space,

    input logic [    RQ_DEPTH-1:0] read_valid,
    input logic [    WQ_DEPTH-1:0] write_valid,
    input logic [    RQ_DEPTH-1:0] read_eligible,
    input logic [    WQ_DEPTH-1:0] write_eligible,
    input logic [    RQ_DEPTH-1:0] read_hit,
    input logic [    WQ_DEPTH-1:0] write_hit,
    input logic [   BankWidth-1:0] read_bank     [RQ_DEPTH],
    input logic [   BankWidth-1:0] write_bank    [WQ_DEPTH],
    input logic [RqCountWidth-1:0] read_count,
    input logic [WqCountWidth-1:0] write_count,

    input logic [    RQ_DEPTH-1:0] read_ready,
    input logic [    WQ_DEPTH-1:0] write_ready,
    input logic [    RQ_DEPTH-1:0] read_waiting,
    input logic [    WQ_DEPTH-1:0] write_waiting,
    input logic [    RQ_DEPTH-1:0] read_old,
    input logic [    WQ_DEPTH-1:0] write_old,
    input logic                    read_urgent,
    input logic                    write_urgent,
    input logic [    RQ_DEPTH-1:0] read_pick_onehot,
    input logic [    WQ_DEPTH-1:0] write_pick_onehot,
    input logic                    read_grant,
    input logic                    write_grant,
    input logic [RqIndexWidth-1:0] read_pointer,
    input logic [RqIndexWidth-1:0] critical_pointer,
    input logic [WqIndexWidth-1:0] write_pointer,
    input logic [   NUM_BANKS-1:0] granted_bank,
    input logic [   NUM_BANKS-1:0] bank_empty,
    input logic [   NUM_BANKS-1:0] bank_full,
    input logic                    write_mode,

    input logic                 grant_valid_q,
    input logic                 push_valid,
    input logic                 push_write,
    input logic [ RQ_DEPTH-1:0] grant_read_onehot_q,
    input logic [ WQ_DEPTH-1:0] grant_write_onehot_q,
    input logic [BankWidth-1:0] push_bank,
    input logic [    ROW_W-1:0] push_row,
    input logic [NUM_BANKS-1:0] tail_clear
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic [ RQ_DEPTH-1:0] read_granted;
  logic [ WQ_DEPTH-1:0] write_granted;
  logic [ RQ_DEPTH-1:0] read_pushed;
  logic [ WQ_DEPTH-1:0] write_pushed;
  logic [ RQ_DEPTH-1:0] read_owned_q;
  logic [ WQ_DEPTH-1:0] write_owned_q;
  logic [NUM_BANKS-1:0] tail_valid_q;
  logic [    ROW_W-1:0] tail_row_q    [NUM_BANKS];

  assign read_granted  = read_pick_onehot & {RQ_DEPTH{read_grant}};
  assign write_granted = write_pick_onehot & {WQ_DEPTH{write_grant}};
  assign read_pushed   = grant_read_onehot_q & {RQ_DEPTH{push_valid && !push_write}};
  assign write_pushed  = grant_write_onehot_q & {WQ_DEPTH{push_valid && push_write}};

  // shadow occupancy: set by an insert, cleared by exactly one push
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_owned_q  <= '0;
      write_owned_q <= '0;
    end else begin
      read_owned_q <= (read_owned_q & ~read_pushed) | (RQ_DEPTH'(read_insert) << read_insert_index);
      write_owned_q <= (write_owned_q & ~write_pushed) |
          (WQ_DEPTH'(write_insert) << write_insert_index);
    end
  end

  // read classes
  localparam int unsigned RunCountWidth = RunWidth + 1;
  localparam logic [RqIndexWidth-1:0] LastReadIndex = RqIndexWidth'(RQ_DEPTH - 1);

  // lowest eligible entry above the last grant, else the lowest eligible entry
  function automatic logic [RQ_DEPTH-1:0] round_robin(logic [RQ_DEPTH-1:0] eligible,
                                                      logic [RqIndexWidth-1:0] last);
    logic [RQ_DEPTH-1:0] above;
    for (int index = 0; index < RQ_DEPTH; index++) begin
      above[index] = eligible[index] && RqIndexWidth'(index) > last;
    end
    if (above == '0) above = eligible;
    return above & -above;
  endfunction

  logic [     RQ_DEPTH-1:0] class_critical_q;
  logic                     critical_queued_q;
  logic [     RQ_DEPTH-1:0] read_holds;
  logic [     RQ_DEPTH-1:0] scanned_critical;
  logic [     RQ_DEPTH-1:0] critical_eligible;
  logic [     RQ_DEPTH-1:0] ordinary_eligible;
  logic [     RQ_DEPTH-1:0] critical_pick;
  logic [     RQ_DEPTH-1:0] ordinary_pick;
  logic [     RQ_DEPTH-1:0] single_scan_pick;
  logic [     RQ_DEPTH-1:0] expected_pick;
  logic                     critical_grant;
  logic                     ordinary_grant;
  logic                     granted_ordinary_class;
  logic                     granted_holds;
  logic [ RqIndexWidth-1:0] granted_index;
  logic [ RqIndexWidth-1:0] critical_last_q;
  logic [ RqIndexWidth-1:0] ordinary_last_q;
  logic [     RunWidth-1:0] run_limit;
  logic [RunCountWidth-1:0] run_q;
  logic                     run_reached;
  logic [     RunWidth-1:0] run_limit_top;
  logic [     RunWidth-1:0] run_limit_top_q;
  logic                     run_clear;
  logic                     run_step;

  // class of every read entry, taken at the insert
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_critical_q <= '0;
    end else if (read_insert) begin
      class_critical_q[read_insert_index] <= insert_critical;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      critical_queued_q <= 1'b0;
    end else begin
      critical_queued_q <= |(read_owned_q & class_critical_q) || (read_insert && insert_critical);
    end
  end

  assign read_holds = read_match & {RQ_DEPTH{lookup_write && critical_queued_q}};
  assign scanned_critical = {RQ_DEPTH{qos_en}} & (class_critical_q | read_holds);
  assign critical_eligible = read_eligible & scanned_critical;
  assign ordinary_eligible = read_eligible & ~scanned_critical;

  always_comb begin
    granted_index = '0;
    for (int unsigned index = 0; index < RQ_DEPTH; index++) begin
      if (read_granted[index]) granted_index = RqIndexWidth'(index);
    end
  end

  // The scan that made a grant is known from the granted entry, because the
  // two scans pick from disjoint sets.
  assign critical_grant = read_grant && |(read_granted & scanned_critical);
  assign ordinary_grant = read_grant && !critical_grant;
  assign granted_ordinary_class = |(read_granted & ~class_critical_q);
  assign granted_holds = |(read_granted & read_holds);

  // shadow pointers, each at the last entry its own scan granted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      critical_last_q <= LastReadIndex;
      ordinary_last_q <= LastReadIndex;
    end else begin
      if (critical_grant) critical_last_q <= granted_index;
      if (ordinary_grant) ordinary_last_q <= granted_index;
    end
  end

  // run of critical grants that passed an eligible ordinary read
  assign run_limit = qos_run_max == '0 ? RunWidth'(1) : qos_run_max;
  assign run_reached = run_q >= RunCountWidth'(run_limit);
  assign run_clear = !qos_en || ordinary_grant;
  assign run_step = critical_grant && |ordinary_eligible;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= '0;
    end else if (run_clear) begin
      run_q <= '0;
    end else if (run_step && run_q != '1) begin
      run_q <= run_q + RunCountWidth'(1);
    end
  end

  // A run may pass the current limit after the limit was lowered, so its
  // length is held against the largest limit since the run began.
  assign run_limit_top = run_q == '0 || run_limit > run_limit_top_q ? run_limit : run_limit_top_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_limit_top_q <= '0;
    end else if (run_clear || (run_q == '0 && !run_step)) begin
      run_limit_top_q <= '0;
    end else begin
      run_limit_top_q <= run_limit_top;
    end
  end

  // reference picks
  assign critical_pick = round_robin(critical_eligible, critical_last_q);
  assign ordinary_pick = round_robin(ordinary_eligible, ordinary_last_q);
  assign single_scan_pick = round_robin(read_eligible, ordinary_last_q);
  assign expected_pick = |critical_eligible && !(run_reached && |ordinary_eligible) ?
      critical_pick : ordinary_pick;

  no_ordinary_past_critical_a :
  assert property (read_grant && granted_ordinary_class && |critical_eligible |->
      !qos_en || run_reached || granted_holds);

  critical_run_limit_a :
  assert property (run_step |-> run_q < RunCountWidth'(run_limit_top));

  critical_pointer_stable_a :
  assert property (!critical_grant |=> $stable(critical_pointer));

  ordinary_pointer_stable_a :
  assert property (!ordinary_grant |=> $stable(read_pointer));

  critical_pointer_a :
  assert property (critical_pointer == critical_last_q);

  ordinary_pointer_a :
  assert property (read_pointer == ordinary_last_q);

  classless_pick_a :
  assert property (read_grant && (!qos_en || !critical_queued_q) |->
      read_pick_onehot == single_scan_pick);

  read_pick_a :
  assert property (read_grant |-> read_pick_onehot == expected_pick);

  run_count_off_a :
  assert property (!qos_en |=> run_count == '0);

  run_count_a :
  assert property (RunCountWidth'(run_count) == run_q);

  cov_critical_over_ordinary :
  cover property (run_step);

  cov_run_limit_forced :
  cover property (ordinary_grant && |critical_eligible);

  cov_hold_boost :
  cover property (critical_grant && granted_ordinary_class);

  cov_critical_pointer_wrap :
  cover property (critical_grant && granted_index <= critical_last_q);

  cov_ordinary_pointer_wrap :
  cover property (ordinary_grant && granted_index <= ordinary_last_q);

  // shadow rows of the entries
  logic [ROW_W-1:0] read_row [RQ_DEPTH];
  logic [ROW_W-1:0] write_row[WQ_DEPTH];

  always_ff @(posedge clk) begin
    if (read_insert) read_row[read_insert_index] <= insert_row;
    if (write_insert) write_row[write_insert_index] <= insert_row;
  end

  // Shadow tail rows. A bank queue that fills without a push from the queues
  // took a maintenance admission, whose row is not seen here.
  logic [NUM_BANKS-1:0] bank_empty_q;
  logic [NUM_BANKS-1:0] bank_pushed_q;
  logic [NUM_BANKS-1:0] bank_pushed;
  logic [NUM_BANKS-1:0] admitted;

  assign bank_pushed = NUM_BANKS'(push_valid) << push_bank;
  assign admitted = bank_empty_q & ~bank_empty & ~bank_pushed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_empty_q  <= '1;
      bank_pushed_q <= '0;
    end else begin
      bank_empty_q  <= bank_empty;
      bank_pushed_q <= bank_pushed;
    end
  end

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

  logic push_tail_hit;

  assign push_tail_hit = tail_valid_q[push_bank] && !admitted[push_bank] &&
      tail_row_q[push_bank] == push_row;

  // inputs the queue relies on
  read_insert_has_space_a :
  assert property (read_insert |-> rd_space);

  write_insert_free_entry_a :
  assert property (write_insert |-> !write_owned_q[write_insert_index]);

  insert_dep_names_write_a :
  assert property (insert_dep_valid |-> write_owned_q[insert_dep_index]);

  fill_set_names_write_a :
  assert property (fill_set_valid |-> write_owned_q[fill_set_index]);

  fill_done_names_write_a :
  assert property (fill_done_valid |-> write_owned_q[fill_done_index]);

  // nothing lost or duplicated
  read_valid_tracks_inserts_a :
  assert property (read_valid == read_owned_q);

  write_valid_tracks_inserts_a :
  assert property (write_valid == write_owned_q);

  read_push_once_a :
  assert property ((read_pushed & ~read_owned_q) == '0);

  write_push_once_a :
  assert property ((write_pushed & ~write_owned_q) == '0);

  read_count_a :
  assert property (32'(read_count) == $countones(read_valid));

  write_count_a :
  assert property (32'(write_count) == $countones(write_valid));

  // one grant per cycle, only of eligible entries
  one_grant_a :
  assert property ($onehot0({read_granted, write_granted}));

  read_grant_eligible_a :
  assert property ((read_granted & ~read_eligible) == '0);

  write_grant_eligible_a :
  assert property ((write_granted & ~write_eligible) == '0);

  // pointers move only on a grant of their queue
  read_pointer_a :
  assert property (!read_grant |=> $stable(read_pointer));

  write_pointer_a :
  assert property (!write_grant |=> $stable(write_pointer));

  // A hit bit is a prediction: never clear for a true hit, and never set
  // unless the signature matches the tail row.
  for (genvar entry = 0; entry < RQ_DEPTH; entry++) begin : g_read
    logic true_hit;
    logic signature_hit;

    assign true_hit = tail_valid_q[read_bank[entry]] &&
        read_row[entry] == tail_row_q[read_bank[entry]];
    assign signature_hit = tail_valid_q[read_bank[entry]] &&
        read_row[entry][SIG_W-1:0] == tail_row_q[read_bank[entry]][SIG_W-1:0];

    read_true_hit_predicted_a :
    assert property (read_valid[entry] && true_hit |-> read_hit[entry]);

    read_hit_signature_a :
    assert property (read_valid[entry] && read_hit[entry] |-> signature_hit);

    read_not_regranted_bank_a :
    assert property (read_granted[entry] |-> !granted_bank[read_bank[entry]]);

    // the scan sees the bank state a cycle late, and still never a full bank
    read_grant_not_full_a :
    assert property (read_granted[entry] |-> !bank_full[read_bank[entry]]);

    if (GUARD_EN) begin : g_guard
      read_miss_to_empty_a :
      assert property (read_granted[entry] && !read_hit[entry] |->
          bank_empty_q[read_bank[entry]] && !bank_pushed_q[read_bank[entry]]);
    end
  end

  for (genvar entry = 0; entry < WQ_DEPTH; entry++) begin : g_write
    logic true_hit;
    logic signature_hit;

    assign true_hit = tail_valid_q[write_bank[entry]] &&
        write_row[entry] == tail_row_q[write_bank[entry]];
    assign signature_hit = tail_valid_q[write_bank[entry]] &&
        write_row[entry][SIG_W-1:0] == tail_row_q[write_bank[entry]][SIG_W-1:0];

    write_true_hit_predicted_a :
    assert property (write_valid[entry] && true_hit |-> write_hit[entry]);

    write_hit_signature_a :
    assert property (write_valid[entry] && write_hit[entry] |-> signature_hit);

    write_not_regranted_bank_a :
    assert property (write_granted[entry] |-> !granted_bank[write_bank[entry]]);

    // the scan sees the bank state a cycle late, and still never a full bank
    write_grant_not_full_a :
    assert property (write_granted[entry] |-> !bank_full[write_bank[entry]]);

    if (GUARD_EN) begin : g_guard
      write_miss_to_empty_a :
      assert property (write_granted[entry] && !write_hit[entry] |->
          bank_empty_q[write_bank[entry]] && !bank_pushed_q[write_bank[entry]]);
    end
  end

  // the guard decides at the push, on the exact row
  logic granted_hit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) granted_hit_q <= 1'b0;
    else granted_hit_q <= |(read_granted & read_hit) || |(write_granted & write_hit);
  end

  push_not_full_a :
  assert property (push_valid |-> !bank_full[push_bank]);

  if (GUARD_EN) begin : g_guard_push
    miss_push_empty_a :
    assert property (push_valid && !push_tail_hit |-> bank_empty[push_bank]);

    // an empty bank queue included
    hit_push_true_a :
    assert property (push_valid && granted_hit_q |-> push_tail_hit);
  end

  // reachability
  logic read_pushed_hit;
  logic write_pushed_hit;

  assign read_pushed_hit  = |(grant_read_onehot_q & read_hit);
  assign write_pushed_hit = |(grant_write_onehot_q & write_hit);

  cov_read_queue_full :
  cover property (&read_valid);

  cov_read_queue_empty :
  cover property (read_valid == '0 && $past(read_valid != '0));

  cov_write_queue_full :
  cover property (&write_valid);

  cov_write_queue_empty :
  cover property (write_valid == '0 && $past(write_valid != '0));

  // registered entry readiness against the current entry state
  a_read_ready_current :
  assert property (read_ready == (read_waiting & (read_old | {RQ_DEPTH{!read_urgent}})));

  a_write_ready_current :
  assert property (write_ready == (write_waiting & (write_old | {WQ_DEPTH{!write_urgent}})));

  cov_drain_entry :
  cover property (!$past(write_mode) && write_mode);

  cov_drain_exit :
  cover property ($past(write_mode) && !write_mode);

  cov_push_cancelled :
  cover property (grant_valid_q && !push_valid);

  cov_guard_miss_empty :
  cover property (push_valid && !push_tail_hit && bank_empty[push_bank]);

  cov_signature_false_hit :
  cover property (grant_valid_q && (read_pushed_hit || write_pushed_hit) && !push_tail_hit);

  cov_false_hit_empty :
  cover property (grant_valid_q && granted_hit_q && !push_tail_hit && bank_empty[push_bank]);

endmodule

bind lbn_txq_core lbn_txn_queue_chk #(
    .RQ_DEPTH (RQ_DEPTH),
    .WQ_DEPTH (WQ_DEPTH),
    .NUM_BANKS(NUM_BANKS),
    .ROW_W    (ROW_W),
    .SIG_W    (SIG_W),
    .GUARD_EN (GUARD_EN)
) txq_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .qos_en              (cfg_qos_en),
    .qos_run_max         (cfg_qos_run_max),
    .run_count           (run_count_q),
    .read_insert         (read_insert),
    .read_insert_index   (read_free_index),
    .insert_row          (ing_txq_ins_row_s1),
    .insert_critical     (ing_txq_ins_critical_s1),
    .lookup_write        (ing_txq_lookup_write_s1),
    .read_match          (txq_ing_rd_match_s1),
    .write_insert        (write_insert),
    .write_insert_index  (ing_txq_ins_wr_line_s1),
    .insert_dep_valid    (insert_dep_valid),
    .insert_dep_index    (ing_txq_ins_dep_idx_s1),
    .fill_set_valid      (ing_txq_fill_set_valid),
    .fill_set_index      (ing_txq_fill_set_idx),
    .fill_done_valid     (ing_txq_fill_done_valid),
    .fill_done_index     (ing_txq_fill_done_idx),
    .rd_space            (txq_ing_rd_space),
    .read_valid          (read_valid),
    .write_valid         (write_valid_unused),
    .read_eligible       (read_eligible),
    .write_eligible      (write_eligible),
    .read_hit            (u_read_entries.hit_q),
    .write_hit           (u_write_entries.hit_q),
    .read_bank           (u_read_entries.bank_q),
    .write_bank          (u_write_entries.bank_q),
    .read_count          (read_count_q),
    .write_count         (write_count_q),
    .read_ready          (u_read_entries.ready_q),
    .write_ready         (u_write_entries.ready_q),
    .read_waiting        (u_read_entries.waiting),
    .write_waiting       (u_write_entries.waiting),
    .read_old            (u_read_entries.old_q),
    .write_old           (u_write_entries.old_q),
    .read_urgent         (u_read_entries.urgent),
    .write_urgent        (u_write_entries.urgent),
    .read_pick_onehot    (read_pick_onehot),
    .write_pick_onehot   (write_pick_onehot),
    .read_grant          (read_grant),
    .write_grant         (write_grant),
    .read_pointer        (u_read_scan.pointer_q),
    .critical_pointer    (u_critical_scan.pointer_q),
    .write_pointer       (u_write_scan.pointer_q),
    .granted_bank        (granted_bank),
    .bank_empty          (bke_txq_bank_empty),
    .bank_full           (bke_txq_bank_full),
    .write_mode          (write_mode_q),
    .grant_valid_q       (grant_valid_q),
    .push_valid          (push_valid),
    .push_write          (grant_write_q),
    .grant_read_onehot_q (grant_read_onehot_q),
    .grant_write_onehot_q(grant_write_onehot_q),
    .push_bank           (push_bank),
    .push_row            (push_row),
    .tail_clear          (bke_txq_tail_clear)
);
