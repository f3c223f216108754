module lbn_txq_core #(
    parameter int unsigned RQ_DEPTH = lbn_pkg::RQ_DEPTH,
    parameter int unsigned WQ_DEPTH = lbn_pkg::WQ_DEPTH,
    parameter int unsigned NUM_BANKS = lbn_pkg::NUM_BANKS,
    parameter int unsigned ROW_W = lbn_pkg::ROW_W,
    parameter int unsigned COL_W = lbn_pkg::LCOL_W,
    parameter int unsigned SIG_W = 2,
    parameter int unsigned PAYLOAD_W = 12,
    parameter bit GUARD_EN = 1'b1,
    parameter bit PAYLOAD_MACRO = 1'b1,
    localparam int unsigned RqIndexWidth = RQ_DEPTH > 1 ? unsigned'($clog2(RQ_DEPTH)) : 1,
    localparam int unsigned WqIndexWidth = WQ_DEPTH > 1 ? unsigned'($clog2(WQ_DEPTH)) : 1,
    localparam int unsigned BankWidth = NUM_BANKS > 1 ? unsigned'($clog2(NUM_BANKS)) : 1,
    localparam int unsigned RqCountWidth = unsigned'($clog2(RQ_DEPTH + 1)),
    localparam int unsigned WqCountWidth = unsigned'($clog2(WQ_DEPTH + 1)),
    localparam int unsigned MarkWidth = 6,
    localparam int unsigned AgeWidth = 10,
    localparam int unsigned DrainWidth = 6,
    localparam int unsigned StreakWidth = 4,
    localparam int unsigned RunWidth = 4,
    localparam int unsigned SlotCount = RQ_DEPTH + WQ_DEPTH,
    localparam int unsigned SlotWidth = unsigned'($clog2(SlotCount))
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [  MarkWidth-1:0] cfg_wq_high_mark,
    input logic [  MarkWidth-1:0] cfg_wq_low_mark,
    input logic [   AgeWidth-1:0] cfg_wq_age_max,
    input logic [ DrainWidth-1:0] cfg_drain_max,
    input logic [StreakWidth-1:0] cfg_streak_max,
    input logic                   cfg_qos_en,
    input logic [   RunWidth-1:0] cfg_qos_run_max,

    input  logic [       ROW_W-1:0] ing_txq_lookup_row_s1,
    input  logic [   BankWidth-1:0] ing_txq_lookup_bank_s1,
    input  logic [       COL_W-1:0] ing_txq_lookup_col_s1,
    input  logic                    ing_txq_lookup_write_s1,
    output logic [    RQ_DEPTH-1:0] txq_ing_rd_match_s1,
    output logic [    WQ_DEPTH-1:0] txq_ing_wr_match_s1,
    output logic                    txq_ing_wr_dep_valid_s1,
    output logic [WqIndexWidth-1:0] txq_ing_wr_dep_idx_s1,
    output logic                    txq_ing_wr_full_s1,
    output logic                    txq_ing_wr_granted_s1,
    output logic                    txq_ing_rd_space,
    output logic                    txq_ing_rd_free,

    input logic                    ing_txq_ins_valid_s1,
    input logic                    ing_txq_ins_write_s1,
    input logic                    ing_txq_ins_critical_s1,
    input logic [       ROW_W-1:0] ing_txq_ins_row_s1,
    input logic [   BankWidth-1:0] ing_txq_ins_bank_s1,
    input logic [       COL_W-1:0] ing_txq_ins_col_s1,
    input logic [WqIndexWidth-1:0] ing_txq_ins_wr_line_s1,
    input logic                    ing_txq_ins_dep_valid_s1,
    input logic [WqIndexWidth-1:0] ing_txq_ins_dep_idx_s1,
    input logic [   PAYLOAD_W-1:0] ing_txq_ins_payload_s1,

    input logic                    ing_txq_fill_set_valid,
    input logic [WqIndexWidth-1:0] ing_txq_fill_set_idx,
    input logic                    ing_txq_fill_done_valid,
    input logic [WqIndexWidth-1:0] ing_txq_fill_done_idx,
    input logic                    ing_txq_fill_done_full,

    output logic                    txq_bke_push_valid,
    output logic                    txq_bke_push_write,
    output logic [       ROW_W-1:0] txq_bke_push_row,
    output logic [   BankWidth-1:0] txq_bke_push_bank,
    output logic [       COL_W-1:0] txq_bke_push_col,
    output logic [WqIndexWidth-1:0] txq_bke_push_wr_line,
    output logic                    txq_bke_push_full,
    output logic [   PAYLOAD_W-1:0] txq_bke_push_payload,
    output logic [   NUM_BANKS-1:0] txq_bke_pend_hit,
    output logic [   NUM_BANKS-1:0] txq_bke_pend_miss,

    input logic [NUM_BANKS-1:0] bke_txq_bank_empty,
    input logic [NUM_BANKS-1:0] bke_txq_bank_full,
    input logic [NUM_BANKS-1:0] bke_txq_tail_clear,
    input logic [NUM_BANKS-1:0] bke_txq_bank_block,
    input logic                 mnt_txq_stop,

    output logic [RqCountWidth-1:0] txq_crg_rq_count,
    output logic [WqCountWidth-1:0] txq_crg_wq_count,
    output logic                    txq_mnt_empty
);

  localparam logic [StreakWidth-1:0] StreakLast = '1;
  localparam logic [SlotWidth-1:0] WriteSlotBase = SlotWidth'(RQ_DEPTH);

  typedef struct packed {
    logic [ROW_W-1:0]     row;
    logic [COL_W-1:0]     col;
    logic [PAYLOAD_W-1:0] payload;
  } slot_t;

  // stage 2 grant register
  logic                     grant_valid_q;
  logic                     grant_write_q;
  logic  [    RQ_DEPTH-1:0] grant_read_onehot_q;
  logic  [    WQ_DEPTH-1:0] grant_write_onehot_q;
  logic  [WqIndexWidth-1:0] grant_write_index_q;
  logic  [   BankWidth-1:0] grant_bank;
  logic  [   NUM_BANKS-1:0] grant_bank_onehot_q;
  logic                     grant_hit_q;
  logic  [   NUM_BANKS-1:0] read_pick_bank;
  logic  [   NUM_BANKS-1:0] write_pick_bank;
  logic                     read_pick_hit;
  logic                     write_pick_hit;

  // stage 3 push
  logic                     fill_cancel;
  logic                     guard_cancel;
  logic                     push_try;
  logic                     push_go;
  logic                     read_try;
  logic                     write_try;
  logic                     push_tail_hit;
  logic  [   NUM_BANKS-1:0] tail_row_equal;
  logic                     push_bank_empty;
  logic                     tail_change;
  logic                     push_valid;
  logic                     read_push;
  logic                     write_push;
  logic  [       ROW_W-1:0] push_row;
  logic  [   BankWidth-1:0] push_bank;
  logic  [       COL_W-1:0] push_col;
  logic                     push_hit;
  logic  [   NUM_BANKS-1:0] push_bank_onehot;
  logic  [   NUM_BANKS-1:0] granted_bank;
  logic  [   NUM_BANKS-1:0] tail_clear;
  logic  [   NUM_BANKS-1:0] bank_empty_q;
  logic  [   NUM_BANKS-1:0] bank_full_q;
  logic  [   NUM_BANKS-1:0] bank_block_q;
  logic  [   NUM_BANKS-1:0] pushed_bank_q;
  logic  [   NUM_BANKS-1:0] admission_seen;
  logic  [   NUM_BANKS-1:0] tail_valid_now;

  // bank tail rows
  logic  [   NUM_BANKS-1:0] tail_valid_q;
  logic  [       ROW_W-1:0] tail_row_q                   [NUM_BANKS];
  logic                     insert_tail_valid;
  logic                     insert_tail_hit;
  logic                     insert_push_hit;
  logic                     insert_push_here;
  logic                     insert_hit;

  // insert
  logic                     read_insert;
  logic                     write_insert;
  logic                     insert_dep_valid;
  logic  [RqIndexWidth-1:0] read_free_index;

  // slot memory
  logic  [   SlotWidth-1:0] insert_slot;
  logic  [   SlotWidth-1:0] pick_slot;
  slot_t                    insert_data;
  slot_t                    push_data;

  // entry arrays
  logic  [    RQ_DEPTH-1:0] read_valid;
  logic  [    RQ_DEPTH-1:0] read_eligible;
  logic  [   NUM_BANKS-1:0] read_hit_ready;
  logic  [   NUM_BANKS-1:0] read_miss_ready;
  logic  [   NUM_BANKS-1:0] write_miss_ready;
  logic                     read_any_ready;
  logic                     read_urgent_unused;
  logic                     write_any_ready_unused;
  logic                     read_lookup_dep_valid_unused;
  logic  [WqIndexWidth-1:0] read_lookup_dep_index_unused;
  logic                     read_lookup_full_unused;
  logic                     read_lookup_granted_unused;
  logic  [    RQ_DEPTH-1:0] read_fill_pending_unused;
  logic                     read_selected_full_unused;
  logic  [    WQ_DEPTH-1:0] write_valid_unused;
  logic  [    WQ_DEPTH-1:0] write_eligible;
  logic  [    WQ_DEPTH-1:0] write_fill_pending;
  logic  [   NUM_BANKS-1:0] write_hit_ready;
  logic                     write_urgent;
  logic                     write_selected_full;

  // admission
  logic  [   NUM_BANKS-1:0] bank_filling;
  logic  [   NUM_BANKS-1:0] bank_room;
  logic  [   NUM_BANKS-1:0] bank_accepts;
  logic  [   NUM_BANKS-1:0] hit_admit;
  logic  [   NUM_BANKS-1:0] miss_admit;

  // read classes
  logic  [    RQ_DEPTH-1:0] read_critical_q;
  logic  [    RQ_DEPTH-1:0] read_hold;
  logic                     critical_waiting_q;
  logic  [    RQ_DEPTH-1:0] read_scan_critical;
  logic  [    RQ_DEPTH-1:0] critical_eligible;
  logic  [    RQ_DEPTH-1:0] ordinary_eligible;
  logic                     critical_found;
  logic  [    RQ_DEPTH-1:0] critical_pick_onehot;
  logic  [RqIndexWidth-1:0] critical_pick_index;
  logic                     ordinary_found;
  logic  [    RQ_DEPTH-1:0] ordinary_pick_onehot;
  logic  [RqIndexWidth-1:0] ordinary_pick_index;
  logic                     pick_critical;
  logic                     critical_grant;
  logic                     ordinary_grant;
  logic  [    RunWidth-1:0] run_count_q;
  logic  [    RunWidth-1:0] run_limit;
  logic                     run_reached;

  // scans and grant select
  logic                     read_found;
  logic  [    RQ_DEPTH-1:0] read_pick_onehot;
  logic  [RqIndexWidth-1:0] read_pick_index;
  logic                     write_found;
  logic  [    WQ_DEPTH-1:0] write_pick_onehot;
  logic  [WqIndexWidth-1:0] write_pick_index;
  logic                     choose_write;
  logic                     read_grant;
  logic                     write_grant;

  // drain mode
  logic                     write_mode_q;
  logic                     read_owed_q;
  logic  [  DrainWidth-1:0] drain_count_q;
  logic  [  DrainWidth-1:0] drain_next;
  logic                     drain_reached_q;
  logic                     drain_reached_next;
  logic                     drain_clear;
  logic                     drain_step;
  logic  [  DrainWidth-1:0] drain_count_step;
  logic                     drain_limit;
  logic                     write_turn;

  // counts
  logic  [RqCountWidth-1:0] read_count_q;
  logic  [WqCountWidth-1:0] write_count_q;

  // stage 3 push and row-hit guard
  assign push_row  = push_data.row;
  assign push_bank = grant_bank;
  assign push_col  = push_data.col;

  // The pushed row meets every tail row at once and the grant flops pick the
  // result. The binary bank reaches every entry and the bank engine, and its
  // buffer tree kept the tail-row select behind the macro output.
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_tail_compare
    assign tail_row_equal[bank] = tail_row_q[bank] == push_row;
  end

  assign push_tail_hit = |(granted_bank & tail_valid_now & tail_row_equal);
  assign push_bank_empty = |(granted_bank & bke_txq_bank_empty);
  assign fill_cancel = grant_write_q && |(grant_write_onehot_q & write_fill_pending);
  assign push_try = grant_valid_q && !fill_cancel;

  // A grant on a predicted hit that misses is cancelled even into an empty
  // bank queue, because pushed there it would open its row while true hits of
  // the tail row wait. The bit is taken at the grant, so a hit whose tail row
  // is dropped in the grant cycle is cancelled as well.
  assign push_go = !GUARD_EN || push_tail_hit || (push_bank_empty && !grant_hit_q);
  assign guard_cancel = grant_valid_q && !push_go;
  assign push_valid = push_try && push_go;
  assign read_try = push_try && !grant_write_q;
  assign write_try = push_try && grant_write_q;
  assign read_push = push_valid && !grant_write_q;
  assign write_push = push_valid && grant_write_q;
  assign push_hit = push_tail_hit;

  // Only a push that changes the tail row is broadcast. Repeating the tail
  // would set the bit of an entry cancelled on a false hit again, and it could
  // then lose every grant to a stream of true hits despite the streak limit.
  assign tail_change = push_valid && !push_tail_hit;

  assign granted_bank = grant_bank_onehot_q;
  assign push_bank_onehot = granted_bank & {NUM_BANKS{push_valid}};

  // A maintenance admission enters an empty bank queue without a push from
  // here. Its row is not known, so the tail row is dropped as on a close.
  assign admission_seen = bank_empty_q & ~bke_txq_bank_empty & ~pushed_bank_q;
  assign tail_valid_now = tail_valid_q & ~admission_seen;
  assign tail_clear = (bke_txq_tail_clear | admission_seen) & ~push_bank_onehot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_empty_q  <= '1;
      bank_full_q   <= '0;
      bank_block_q  <= '0;
      pushed_bank_q <= '0;
    end else begin
      bank_empty_q  <= bke_txq_bank_empty;
      bank_full_q   <= bke_txq_bank_full;
      bank_block_q  <= bke_txq_bank_block;
      pushed_bank_q <= push_bank_onehot;
    end
  end

  assign txq_bke_push_valid = push_valid;
  assign txq_bke_push_write = grant_write_q;
  assign txq_bke_push_row = push_row;
  assign txq_bke_push_bank = push_bank;
  assign txq_bke_push_col = push_col;
  assign txq_bke_push_wr_line = grant_write_index_q;
  assign txq_bke_push_full = write_selected_full;
  assign txq_ing_rd_free = read_push;

  // tail rows, a push wins over a clear
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_tail
    logic             tail_clk;
    logic [ROW_W-1:0] row_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tail_valid_q[bank] <= 1'b0;
      end else if (push_bank_onehot[bank] || tail_clear[bank]) begin
        tail_valid_q[bank] <= push_bank_onehot[bank];
      end
    end

    lbn_clock_gate u_tail_gate (
        .clk      (clk),
        .enable   (push_bank_onehot[bank]),
        .gated_clk(tail_clk)
    );

    always_ff @(posedge tail_clk) begin
      row_q <= push_row;
    end

    assign tail_row_q[bank] = row_q;
  end

  // Exact hit against the next tail row. The push settles late, so both
  // compares run in parallel and it only selects.
  assign insert_tail_valid = tail_valid_now[ing_txq_ins_bank_s1] &&
      !bke_txq_tail_clear[ing_txq_ins_bank_s1];
  assign insert_tail_hit = insert_tail_valid &&
      ing_txq_ins_row_s1 == tail_row_q[ing_txq_ins_bank_s1];
  assign insert_push_hit = ing_txq_ins_row_s1 == push_row;
  assign insert_push_here = grant_bank == ing_txq_ins_bank_s1 && push_valid;
  assign insert_hit = insert_push_here ? insert_push_hit : insert_tail_hit;

  assign read_insert = ing_txq_ins_valid_s1 && !ing_txq_ins_write_s1;
  assign write_insert = ing_txq_ins_valid_s1 && ing_txq_ins_write_s1;

  // a dependency on the write being pushed is already satisfied
  assign insert_dep_valid = ing_txq_ins_dep_valid_s1 &&
      !(write_push && ing_txq_ins_dep_idx_s1 == grant_write_index_q);

  // read entry allocation
  always_comb begin
    read_free_index = '0;
    for (int index = RQ_DEPTH - 1; index >= 0; index--) begin
      if (!read_valid[index]) read_free_index = RqIndexWidth'(index);
    end
  end

  assign txq_ing_rd_space = !(&read_valid);

  lbn_txq_entries #(
      .DEPTH    (RQ_DEPTH),
      .NUM_BANKS(NUM_BANKS),
      .ROW_W    (ROW_W),
      .COL_W    (COL_W),
      .SIG_W    (SIG_W),
      .DEP_W    (WqIndexWidth),
      .WRITE    (1'b0)
  ) u_read_entries (
      .clk               (clk),
      .rst_n             (rst_n),
      .age_max           (cfg_wq_age_max),
      .lookup_row        (ing_txq_lookup_row_s1),
      .lookup_bank       (ing_txq_lookup_bank_s1),
      .lookup_col        (ing_txq_lookup_col_s1),
      .lookup_match      (txq_ing_rd_match_s1),
      .lookup_dep_valid  (read_lookup_dep_valid_unused),
      .lookup_dep_index  (read_lookup_dep_index_unused),
      .lookup_full       (read_lookup_full_unused),
      .lookup_granted    (read_lookup_granted_unused),
      .insert_valid      (read_insert),
      .insert_index      (read_free_index),
      .insert_row        (ing_txq_ins_row_s1),
      .insert_bank       (ing_txq_ins_bank_s1),
      .insert_col        (ing_txq_ins_col_s1),
      .insert_hit        (insert_hit),
      .insert_dep_valid  (insert_dep_valid),
      .insert_dep_index  (ing_txq_ins_dep_idx_s1),
      .newest_clear_valid(1'b0),
      .newest_clear_index('0),
      .fill_set_valid    (1'b0),
      .fill_set_index    ('0),
      .fill_done_valid   (1'b0),
      .fill_done_index   ('0),
      .fill_done_full    (1'b0),
      .grant_q           (grant_read_onehot_q),
      .push_try          (read_try),
      .push_go           (push_go),
      .push_cancel_miss  (guard_cancel),
      .dep_clear_try     (write_try),
      .dep_clear_index   (grant_write_index_q),
      .broadcast_valid   (tail_change),
      .broadcast_bank    (push_bank),
      .broadcast_sig     (push_row[SIG_W-1:0]),
      .tail_clear        (tail_clear),
      .hit_admit         (hit_admit),
      .miss_admit        (miss_admit),
      .pick              (read_pick_onehot),
      .pick_bank         (read_pick_bank),
      .pick_hit          (read_pick_hit),
      .valid             (read_valid),
      .eligible          (read_eligible),
      .fill_pending      (read_fill_pending_unused),
      .hit_ready         (read_hit_ready),
      .miss_ready        (read_miss_ready),
      .any_ready         (read_any_ready),
      .urgent            (read_urgent_unused),
      .selected_full     (read_selected_full_unused)
  );

  lbn_txq_entries #(
      .DEPTH    (WQ_DEPTH),
      .NUM_BANKS(NUM_BANKS),
      .ROW_W    (ROW_W),
      .COL_W    (COL_W),
      .SIG_W    (SIG_W),
      .DEP_W    (WqIndexWidth),
      .WRITE    (1'b1)
  ) u_write_entries (
      .clk               (clk),
      .rst_n             (rst_n),
      .age_max           (cfg_wq_age_max),
      .lookup_row        (ing_txq_lookup_row_s1),
      .lookup_bank       (ing_txq_lookup_bank_s1),
      .lookup_col        (ing_txq_lookup_col_s1),
      .lookup_match      (txq_ing_wr_match_s1),
      .lookup_dep_valid  (txq_ing_wr_dep_valid_s1),
      .lookup_dep_index  (txq_ing_wr_dep_idx_s1),
      .lookup_full       (txq_ing_wr_full_s1),
      .lookup_granted    (txq_ing_wr_granted_s1),
      .insert_valid      (write_insert),
      .insert_index      (ing_txq_ins_wr_line_s1),
      .insert_row        (ing_txq_ins_row_s1),
      .insert_bank       (ing_txq_ins_bank_s1),
      .insert_col        (ing_txq_ins_col_s1),
      .insert_hit        (insert_hit),
      .insert_dep_valid  (insert_dep_valid),
      .insert_dep_index  (ing_txq_ins_dep_idx_s1),
      .newest_clear_valid(write_insert && ing_txq_ins_dep_valid_s1),
      .newest_clear_index(ing_txq_ins_dep_idx_s1),
      .fill_set_valid    (ing_txq_fill_set_valid),
      .fill_set_index    (ing_txq_fill_set_idx),
      .fill_done_valid   (ing_txq_fill_done_valid),
      .fill_done_index   (ing_txq_fill_done_idx),
      .fill_done_full    (ing_txq_fill_done_full),
      .grant_q           (grant_write_onehot_q),
      .push_try          (write_try),
      .push_go           (push_go),
      .push_cancel_miss  (guard_cancel),
      .dep_clear_try     (write_try),
      .dep_clear_index   (grant_write_index_q),
      .broadcast_valid   (tail_change),
      .broadcast_bank    (push_bank),
      .broadcast_sig     (push_row[SIG_W-1:0]),
      .tail_clear        (tail_clear),
      .hit_admit         (hit_admit),
      .miss_admit        (miss_admit),
      .pick              (write_pick_onehot),
      .pick_bank         (write_pick_bank),
      .pick_hit          (write_pick_hit),
      .valid             (write_valid_unused),
      .eligible          (write_eligible),
      .fill_pending      (write_fill_pending),
      .hit_ready         (write_hit_ready),
      .miss_ready        (write_miss_ready),
      .any_ready         (write_any_ready_unused),
      .urgent            (write_urgent),
      .selected_full     (write_selected_full)
  );

  // Page policy hints from both queues. The entry in the grant register is
  // still ready and counts, because a bank queue is refilled a cycle after
  // the late bank view lets its bank back in, and a hint without that entry
  // would close the row under the last hit of a run.
  assign txq_bke_pend_hit = read_hit_ready | write_hit_ready;
  assign txq_bke_pend_miss = read_miss_ready | write_miss_ready;

  // The scan admits from the bank state of the previous cycle, which keeps
  // the bank engine's flops off the scan. A push into a bank queue that was
  // not empty may have filled it, so that bank waits a cycle. A queue that
  // is seen empty and was not pushed can take a miss, and an admission that
  // this view misses is caught by the guard at the push.
  assign bank_filling = pushed_bank_q & ~bank_empty_q;
  assign bank_room = bank_empty_q & ~pushed_bank_q;
  assign bank_accepts = ~bank_full_q & ~bank_block_q & ~bank_filling & ~granted_bank;

  if (GUARD_EN) begin : g_guard
    logic [StreakWidth-1:0] streak_q       [NUM_BANKS];
    logic [  NUM_BANKS-1:0] miss_waiting;
    logic [  NUM_BANKS-1:0] hit_waiting;
    logic [  NUM_BANKS-1:0] miss_waiting_q;
    logic [  NUM_BANKS-1:0] hit_waiting_q;
    logic [  NUM_BANKS-1:0] streak_full;

    // the queue being served decides whether a hit masks misses; a miss that
    // is not ready cannot take the hits' place, so it does not stop them
    assign miss_waiting = write_turn ? write_miss_ready : read_miss_ready;
    assign hit_waiting  = write_turn ? write_hit_ready : read_hit_ready;

    // The summaries only steer which misses wait, so the scan takes them a
    // cycle old rather than after an OR over every entry.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        miss_waiting_q <= '0;
        hit_waiting_q  <= '0;
      end else begin
        miss_waiting_q <= miss_waiting;
        hit_waiting_q  <= hit_waiting;
      end
    end

    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
      logic [StreakWidth-1:0] streak_next;
      logic                   streak_reached_q;

      // cleared while no miss waits or when a miss goes, counts hits otherwise
      always_comb begin
        streak_next = streak_q[bank];
        if (!miss_waiting[bank] || (push_bank_onehot[bank] && !push_hit)) begin
          streak_next = '0;
        end else if (push_bank_onehot[bank] && streak_q[bank] != StreakLast) begin
          streak_next = streak_q[bank] + StreakWidth'(1);
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          streak_q[bank]   <= '0;
          streak_reached_q <= 1'b0;
        end else begin
          streak_q[bank]   <= streak_next;
          streak_reached_q <= streak_next >= cfg_streak_max;
        end
      end

      assign streak_full[bank] = miss_waiting_q[bank] && streak_reached_q;
    end

    assign hit_admit  = bank_accepts & ~streak_full;
    assign miss_admit = bank_accepts & bank_room & ~(hit_waiting_q & ~streak_full);
  end else begin : g_no_guard
    logic guard_unused;

    assign hit_admit = bank_accepts;
    assign miss_admit = bank_accepts;
    assign guard_unused = ^{
        bank_room,
        read_hit_ready,
        write_hit_ready,
        read_miss_ready,
        write_miss_ready,
        push_hit,
        cfg_streak_max
    };
  end

  // read class of every entry, written at the insert
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_critical_q <= '0;
    end else if (read_insert) begin
      read_critical_q[read_free_index] <= ing_txq_ins_critical_s1;
    end
  end

  // A write held at the ingress for reads in this queue stops every request
  // behind it, so those reads are scanned as critical until they are pushed.
  // The boost only applies while a critical read is queued, which leaves the
  // order untouched when no critical traffic is present.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      critical_waiting_q <= 1'b0;
    end else begin
      critical_waiting_q <= |(read_valid & read_critical_q) ||
          (read_insert && ing_txq_ins_critical_s1);
    end
  end

  assign read_hold = txq_ing_rd_match_s1 & {RQ_DEPTH{ing_txq_lookup_write_s1 && critical_waiting_q}};
  assign read_scan_critical = {RQ_DEPTH{cfg_qos_en}} & (read_critical_q | read_hold);
  assign critical_eligible = read_eligible & read_scan_critical;
  assign ordinary_eligible = read_eligible & ~read_scan_critical;

  // round-robin scans, one pointer per read class
  lbn_txq_scan #(
      .DEPTH(RQ_DEPTH)
  ) u_critical_scan (
      .clk        (clk),
      .rst_n      (rst_n),
      .eligible   (critical_eligible),
      .advance    (critical_grant),
      .found      (critical_found),
      .pick_onehot(critical_pick_onehot),
      .pick_index (critical_pick_index)
  );

  lbn_txq_scan #(
      .DEPTH(RQ_DEPTH)
  ) u_read_scan (
      .clk        (clk),
      .rst_n      (rst_n),
      .eligible   (ordinary_eligible),
      .advance    (ordinary_grant),
      .found      (ordinary_found),
      .pick_onehot(ordinary_pick_onehot),
      .pick_index (ordinary_pick_index)
  );

  // critical reads first, until the run limit owes an ordinary read a grant
  assign run_limit = cfg_qos_run_max == '0 ? RunWidth'(1) : cfg_qos_run_max;
  assign run_reached = run_count_q >= run_limit;
  assign pick_critical = critical_found && !(run_reached && ordinary_found);
  assign read_found = critical_found || ordinary_found;
  assign read_pick_onehot = pick_critical ? critical_pick_onehot : ordinary_pick_onehot;
  assign read_pick_index = pick_critical ? critical_pick_index : ordinary_pick_index;
  assign critical_grant = read_grant && pick_critical;
  assign ordinary_grant = read_grant && !pick_critical;

  // critical grants in a row that passed an eligible ordinary read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_count_q <= '0;
    end else if (!cfg_qos_en || ordinary_grant) begin
      run_count_q <= '0;
    end else if (critical_grant && ordinary_found && !run_reached) begin
      run_count_q <= run_count_q + RunWidth'(1);
    end
  end

  lbn_txq_scan #(
      .DEPTH(WQ_DEPTH)
  ) u_write_scan (
      .clk        (clk),
      .rst_n      (rst_n),
      .eligible   (write_eligible),
      .advance    (write_grant),
      .found      (write_found),
      .pick_onehot(write_pick_onehot),
      .pick_index (write_pick_index)
  );

  // one grant per cycle, from the queue the drain mode serves first. The
  // stop acts on the grant alone, which keeps it off the scan path.
  assign choose_write = write_turn ? write_found : !read_found;
  assign read_grant   = read_found && !choose_write && !mnt_txq_stop;
  assign write_grant  = write_found && choose_write && !mnt_txq_stop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_valid_q        <= 1'b0;
      grant_write_q        <= 1'b0;
      grant_read_onehot_q  <= '0;
      grant_write_onehot_q <= '0;
    end else begin
      grant_valid_q        <= read_grant || write_grant;
      grant_write_q        <= write_grant;
      grant_read_onehot_q  <= read_pick_onehot & {RQ_DEPTH{read_grant}};
      grant_write_onehot_q <= write_pick_onehot & {WQ_DEPTH{write_grant}};
    end
  end

  always_ff @(posedge clk) begin
    if (write_grant) grant_write_index_q <= write_pick_index;
  end

  // The granted bank is registered one-hot, so the bank mask of the next
  // scan starts from a flop rather than from the slot memory. A queue without
  // a pick shows no bank, which stands in for its grant.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_bank_onehot_q <= '0;
      grant_hit_q         <= 1'b0;
    end else begin
      grant_bank_onehot_q <= mnt_txq_stop ? '0 : choose_write ? write_pick_bank : read_pick_bank;
      grant_hit_q         <= choose_write ? write_pick_hit : read_pick_hit;
    end
  end

  always_comb begin
    grant_bank = '0;
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      if (grant_bank_onehot_q[bank]) grant_bank = grant_bank | BankWidth'(bank);
    end
  end

  // line and read payload of every entry, write entries above the reads
  // The slot of the scan pick is read in every cycle and used only after a
  // grant, which keeps the macro's read-clock gate off the scan path.
  assign insert_slot = ing_txq_ins_write_s1 ? WriteSlotBase + SlotWidth'(ing_txq_ins_wr_line_s1) :
      SlotWidth'(read_free_index);
  assign pick_slot = choose_write ? WriteSlotBase + SlotWidth'(write_pick_index) :
      SlotWidth'(read_pick_index);

  assign insert_data = '{
          row: ing_txq_ins_row_s1,
          col: ing_txq_ins_col_s1,
          payload: ing_txq_ins_payload_s1
      };

  lbn_ram_1r1w #(
      .DEPTH    (SlotCount),
      .WIDTH    ($bits(slot_t)),
      .USE_MACRO(PAYLOAD_MACRO)
  ) u_slot_memory (
      .clk          (clk),
      .write_enable (ing_txq_ins_valid_s1),
      .write_address(insert_slot),
      .write_data   (insert_data),
      .write_mask   ('1),
      .read_enable  (1'b1),
      .read_address (pick_slot),
      .read_data    (push_data)
  );

  assign txq_bke_push_payload = push_data.payload;

  // drain mode, with the limit compare registered from the next count
  assign drain_limit = drain_reached_q;
  assign write_turn = write_mode_q && !drain_limit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_mode_q <= 1'b0;
    end else if (write_mode_q) begin
      write_mode_q <= !(drain_limit || (32'(write_count_q) <= 32'(cfg_wq_low_mark) &&
          !write_urgent));
    end else begin
      write_mode_q <= !read_owed_q && (32'(write_count_q) >= 32'(cfg_wq_high_mark) || write_urgent);
    end
  end

  // The grant settles late, so the limit is compared for each possible next
  // count ahead of it. Clear and step are decoded from the scan results
  // rather than from the grants, which carry the load of the grant registers.
  assign drain_clear = !write_mode_q ||
      (read_found && !mnt_txq_stop && !(write_turn && write_found));
  assign drain_step = write_turn && write_found && !mnt_txq_stop && read_any_ready;
  assign drain_count_step = drain_count_q + DrainWidth'(1);

  always_comb begin
    drain_next = drain_count_q;
    drain_reached_next = drain_count_q >= cfg_drain_max;
    if (drain_clear) begin
      drain_next = '0;
      drain_reached_next = cfg_drain_max == '0;
    end else if (drain_step) begin
      drain_next = drain_count_step;
      drain_reached_next = drain_count_step >= cfg_drain_max;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_count_q   <= '0;
      drain_reached_q <= 1'b0;
    end else begin
      drain_count_q   <= drain_next;
      drain_reached_q <= drain_reached_next;
    end
  end

  // a drain cut short by its limit owes the reads a grant before the next one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_owed_q <= 1'b0;
    end else if (read_push || read_count_q == '0) begin
      read_owed_q <= 1'b0;
    end else if (write_mode_q && drain_limit) begin
      read_owed_q <= 1'b1;
    end
  end

  // occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_count_q <= '0;
    end else if (read_insert != read_push) begin
      read_count_q <= read_insert ? read_count_q + RqCountWidth'(1) :
          read_count_q - RqCountWidth'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_count_q <= '0;
    end else if (write_insert != write_push) begin
      write_count_q <= write_insert ? write_count_q + WqCountWidth'(1) :
          write_count_q - WqCountWidth'(1);
    end
  end

  assign txq_crg_rq_count = read_count_q;
  assign txq_crg_wq_count = write_count_q;
  assign txq_mnt_empty = read_count_q == '0 && write_count_q == '0;

endmodule
