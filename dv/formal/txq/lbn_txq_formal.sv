module lbn_txq_formal #(
    parameter int unsigned RQ_DEPTH = 4,
    parameter int unsigned WQ_DEPTH = 4,
    parameter int unsigned NUM_BANKS = 2,
    parameter int unsigned ROW_W = 2,
    parameter int unsigned COL_W = 1,
    parameter int unsigned SIG_W = 1,
    parameter int unsigned PAYLOAD_W = 2,
    parameter int unsigned BQ_DEPTH = 2,
    parameter bit GUARD_EN = 1'b1,
    parameter bit STABLE_CONFIG = 1'b0,
    localparam int unsigned RqIndexWidth = RQ_DEPTH > 1 ? unsigned'($clog2(RQ_DEPTH)) : 1,
    localparam int unsigned WqIndexWidth = WQ_DEPTH > 1 ? unsigned'($clog2(WQ_DEPTH)) : 1,
    localparam int unsigned BankWidth = NUM_BANKS > 1 ? unsigned'($clog2(NUM_BANKS)) : 1,
    localparam int unsigned RqCountWidth = unsigned'($clog2(RQ_DEPTH + 1)),
    localparam int unsigned WqCountWidth = unsigned'($clog2(WQ_DEPTH + 1)),
    localparam int unsigned BankCountWidth = unsigned'($clog2(BQ_DEPTH + 2))
) (
    input logic clk,
    input logic rst_n,

    input logic [5:0] cfg_wq_high_mark,
    input logic [5:0] cfg_wq_low_mark,
    input logic [9:0] cfg_wq_age_max,
    input logic [5:0] cfg_drain_max,
    input logic [3:0] cfg_streak_max,
    input logic       cfg_qos_en,
    input logic [3:0] cfg_qos_run_max,

    input logic [    ROW_W-1:0] ing_txq_lookup_row_s1,
    input logic [BankWidth-1:0] ing_txq_lookup_bank_s1,
    input logic [    COL_W-1:0] ing_txq_lookup_col_s1,
    input logic                 ing_txq_lookup_write_s1,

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

    input logic [NUM_BANKS-1:0] bke_queue_pop,
    input logic [NUM_BANKS-1:0] bke_admit,
    input logic [    ROW_W-1:0] bke_admit_row,
    input logic [NUM_BANKS-1:0] bke_txq_tail_clear,
    input logic [NUM_BANKS-1:0] bke_txq_bank_block,
    input logic                 mnt_txq_stop
);

  localparam int unsigned ReadPassWidth = unsigned'($clog2(RQ_DEPTH + 1));
  localparam int unsigned WritePassWidth = unsigned'($clog2(WQ_DEPTH + 1));
  localparam int unsigned WaitWidth = 2;
  localparam logic [WaitWidth-1:0] WaitBound = 2'd2;

  // The proof starts from this initial value, so the first cycle is in reset.
  // Later resets are left to the solver.
  logic started_q = 1'b0;
  logic dut_rst_n;

  always_ff @(posedge clk) started_q <= 1'b1;

  assign dut_rst_n = started_q && rst_n;

  // design under proof
  logic [    RQ_DEPTH-1:0] txq_ing_rd_match_s1;
  logic [    WQ_DEPTH-1:0] txq_ing_wr_match_s1;
  logic                    txq_ing_wr_dep_valid_s1;
  logic [WqIndexWidth-1:0] txq_ing_wr_dep_idx_s1;
  logic                    txq_ing_wr_full_s1;
  logic                    txq_ing_wr_granted_s1;
  logic                    txq_ing_rd_space;
  logic                    txq_ing_rd_free;
  logic                    txq_bke_push_valid;
  logic                    txq_bke_push_write;
  logic [       ROW_W-1:0] txq_bke_push_row;
  logic [   BankWidth-1:0] txq_bke_push_bank;
  logic [       COL_W-1:0] txq_bke_push_col;
  logic [WqIndexWidth-1:0] txq_bke_push_wr_line;
  logic                    txq_bke_push_full;
  logic [   PAYLOAD_W-1:0] txq_bke_push_payload;
  logic [   NUM_BANKS-1:0] txq_bke_pend_hit;
  logic [   NUM_BANKS-1:0] txq_bke_pend_miss;
  logic [   NUM_BANKS-1:0] bke_txq_bank_empty;
  logic [   NUM_BANKS-1:0] bke_txq_bank_full;
  logic [RqCountWidth-1:0] txq_crg_rq_count;
  logic [WqCountWidth-1:0] txq_crg_wq_count;
  logic                    txq_mnt_empty;

  lbn_txq_core #(
      .RQ_DEPTH     (RQ_DEPTH),
      .WQ_DEPTH     (WQ_DEPTH),
      .NUM_BANKS    (NUM_BANKS),
      .ROW_W        (ROW_W),
      .COL_W        (COL_W),
      .SIG_W        (SIG_W),
      .PAYLOAD_W    (PAYLOAD_W),
      .GUARD_EN     (GUARD_EN),
      .PAYLOAD_MACRO(1'b0)
  ) u_core (
      .clk                     (clk),
      .rst_n                   (dut_rst_n),
      .cfg_wq_high_mark        (cfg_wq_high_mark),
      .cfg_wq_low_mark         (cfg_wq_low_mark),
      .cfg_wq_age_max          (cfg_wq_age_max),
      .cfg_drain_max           (cfg_drain_max),
      .cfg_streak_max          (cfg_streak_max),
      .cfg_qos_en              (cfg_qos_en),
      .cfg_qos_run_max         (cfg_qos_run_max),
      .ing_txq_lookup_row_s1   (ing_txq_lookup_row_s1),
      .ing_txq_lookup_bank_s1  (ing_txq_lookup_bank_s1),
      .ing_txq_lookup_col_s1   (ing_txq_lookup_col_s1),
      .ing_txq_lookup_write_s1 (ing_txq_lookup_write_s1),
      .txq_ing_rd_match_s1     (txq_ing_rd_match_s1),
      .txq_ing_wr_match_s1     (txq_ing_wr_match_s1),
      .txq_ing_wr_dep_valid_s1 (txq_ing_wr_dep_valid_s1),
      .txq_ing_wr_dep_idx_s1   (txq_ing_wr_dep_idx_s1),
      .txq_ing_wr_full_s1      (txq_ing_wr_full_s1),
      .txq_ing_wr_granted_s1   (txq_ing_wr_granted_s1),
      .txq_ing_rd_space        (txq_ing_rd_space),
      .txq_ing_rd_free         (txq_ing_rd_free),
      .ing_txq_ins_valid_s1    (ing_txq_ins_valid_s1),
      .ing_txq_ins_write_s1    (ing_txq_ins_write_s1),
      .ing_txq_ins_critical_s1 (ing_txq_ins_critical_s1),
      .ing_txq_ins_row_s1      (ing_txq_ins_row_s1),
      .ing_txq_ins_bank_s1     (ing_txq_ins_bank_s1),
      .ing_txq_ins_col_s1      (ing_txq_ins_col_s1),
      .ing_txq_ins_wr_line_s1  (ing_txq_ins_wr_line_s1),
      .ing_txq_ins_dep_valid_s1(ing_txq_ins_dep_valid_s1),
      .ing_txq_ins_dep_idx_s1  (ing_txq_ins_dep_idx_s1),
      .ing_txq_ins_payload_s1  (ing_txq_ins_payload_s1),
      .ing_txq_fill_set_valid  (ing_txq_fill_set_valid),
      .ing_txq_fill_set_idx    (ing_txq_fill_set_idx),
      .ing_txq_fill_done_valid (ing_txq_fill_done_valid),
      .ing_txq_fill_done_idx   (ing_txq_fill_done_idx),
      .ing_txq_fill_done_full  (ing_txq_fill_done_full),
      .txq_bke_push_valid      (txq_bke_push_valid),
      .txq_bke_push_write      (txq_bke_push_write),
      .txq_bke_push_row        (txq_bke_push_row),
      .txq_bke_push_bank       (txq_bke_push_bank),
      .txq_bke_push_col        (txq_bke_push_col),
      .txq_bke_push_wr_line    (txq_bke_push_wr_line),
      .txq_bke_push_full       (txq_bke_push_full),
      .txq_bke_push_payload    (txq_bke_push_payload),
      .txq_bke_pend_hit        (txq_bke_pend_hit),
      .txq_bke_pend_miss       (txq_bke_pend_miss),
      .bke_txq_bank_empty      (bke_txq_bank_empty),
      .bke_txq_bank_full       (bke_txq_bank_full),
      .bke_txq_tail_clear      (bke_txq_tail_clear),
      .bke_txq_bank_block      (bke_txq_bank_block),
      .mnt_txq_stop            (mnt_txq_stop),
      .txq_crg_rq_count        (txq_crg_rq_count),
      .txq_crg_wq_count        (txq_crg_wq_count),
      .txq_mnt_empty           (txq_mnt_empty)
  );

  // internal state read by the properties
  logic [    RQ_DEPTH-1:0] read_valid;
  logic [    WQ_DEPTH-1:0] write_valid;
  logic [    RQ_DEPTH-1:0] read_eligible;
  logic [    WQ_DEPTH-1:0] write_eligible;
  logic [    RQ_DEPTH-1:0] read_hit;
  logic [    WQ_DEPTH-1:0] write_hit;
  logic [    RQ_DEPTH-1:0] read_dep_valid;
  logic [    WQ_DEPTH-1:0] write_dep_valid;
  logic [    WQ_DEPTH-1:0] write_fill_pending;
  logic [   BankWidth-1:0] read_entry_bank      [RQ_DEPTH];
  logic [   BankWidth-1:0] write_entry_bank     [WQ_DEPTH];
  logic [RqIndexWidth-1:0] read_insert_index;
  logic [    RQ_DEPTH-1:0] read_pick_onehot;
  logic [    WQ_DEPTH-1:0] write_pick_onehot;
  logic                    read_grant;
  logic                    write_grant;
  logic                    grant_valid_q;
  logic [    RQ_DEPTH-1:0] grant_read_onehot_q;
  logic [    WQ_DEPTH-1:0] grant_write_onehot_q;

  assign read_valid           = u_core.read_valid;
  assign write_valid          = u_core.write_valid_unused;
  assign read_eligible        = u_core.read_eligible;
  assign write_eligible       = u_core.write_eligible;
  assign read_hit             = u_core.u_read_entries.hit_q;
  assign write_hit            = u_core.u_write_entries.hit_q;
  assign read_dep_valid       = u_core.u_read_entries.dep_valid_q;
  assign write_dep_valid      = u_core.u_write_entries.dep_valid_q;
  assign write_fill_pending   = u_core.u_write_entries.fill_q;
  assign read_entry_bank      = u_core.u_read_entries.bank_q;
  assign write_entry_bank     = u_core.u_write_entries.bank_q;
  assign read_insert_index    = u_core.read_free_index;
  assign read_pick_onehot     = u_core.read_pick_onehot;
  assign write_pick_onehot    = u_core.write_pick_onehot;
  assign read_grant           = u_core.read_grant;
  assign write_grant          = u_core.write_grant;
  assign grant_valid_q        = u_core.grant_valid_q;
  assign grant_read_onehot_q  = u_core.grant_read_onehot_q;
  assign grant_write_onehot_q = u_core.grant_write_onehot_q;

  // insert, grant and push events
  logic                read_insert;
  logic                write_insert;
  logic [RQ_DEPTH-1:0] read_inserted;
  logic [WQ_DEPTH-1:0] write_inserted;
  logic [RQ_DEPTH-1:0] read_granted;
  logic [WQ_DEPTH-1:0] write_granted;
  logic [RQ_DEPTH-1:0] read_pushed;
  logic [WQ_DEPTH-1:0] write_pushed;
  logic [WQ_DEPTH-1:0] fill_set;
  logic [WQ_DEPTH-1:0] fill_done;

  assign read_insert = ing_txq_ins_valid_s1 && !ing_txq_ins_write_s1;
  assign write_insert = ing_txq_ins_valid_s1 && ing_txq_ins_write_s1;
  assign read_inserted = RQ_DEPTH'(read_insert) << read_insert_index;
  assign write_inserted = WQ_DEPTH'(write_insert) << ing_txq_ins_wr_line_s1;
  assign read_granted = read_pick_onehot & {RQ_DEPTH{read_grant}};
  assign write_granted = write_pick_onehot & {WQ_DEPTH{write_grant}};
  assign read_pushed = grant_read_onehot_q & {RQ_DEPTH{txq_bke_push_valid && !txq_bke_push_write}};
  assign write_pushed = grant_write_onehot_q & {WQ_DEPTH{txq_bke_push_valid && txq_bke_push_write}};
  assign fill_set = WQ_DEPTH'(ing_txq_fill_set_valid) << ing_txq_fill_set_idx;
  assign fill_done = WQ_DEPTH'(ing_txq_fill_done_valid) << ing_txq_fill_done_idx;

  // shadow entries, as the ingress sees them
  logic [    RQ_DEPTH-1:0] read_owned_q;
  logic [       ROW_W-1:0] read_row_q        [RQ_DEPTH];
  logic [   BankWidth-1:0] read_bank_q       [RQ_DEPTH];
  logic [       COL_W-1:0] read_col_q        [RQ_DEPTH];
  logic [   PAYLOAD_W-1:0] read_payload_q    [RQ_DEPTH];
  logic [    RQ_DEPTH-1:0] read_dep_open_q;
  logic [WqIndexWidth-1:0] read_dep_index_q  [RQ_DEPTH];

  logic [    WQ_DEPTH-1:0] write_owned_q;
  logic [       ROW_W-1:0] write_row_q       [WQ_DEPTH];
  logic [   BankWidth-1:0] write_bank_q      [WQ_DEPTH];
  logic [       COL_W-1:0] write_col_q       [WQ_DEPTH];
  logic [    WQ_DEPTH-1:0] write_full_q;
  logic [    WQ_DEPTH-1:0] write_newest_q;
  logic [    WQ_DEPTH-1:0] write_fill_open_q;
  logic [    WQ_DEPTH-1:0] write_dep_open_q;
  logic [WqIndexWidth-1:0] write_dep_index_q [WQ_DEPTH];

  logic                    insert_dep_open;

  // a dependency on the write pushed in the insert cycle is already met
  assign insert_dep_open = ing_txq_ins_dep_valid_s1 && !write_pushed[ing_txq_ins_dep_idx_s1];

  always_ff @(posedge clk or negedge dut_rst_n) begin
    if (!dut_rst_n) begin
      read_owned_q  <= '0;
      write_owned_q <= '0;
    end else begin
      read_owned_q  <= (read_owned_q & ~read_pushed) | read_inserted;
      write_owned_q <= (write_owned_q & ~write_pushed) | write_inserted;
    end
  end

  for (genvar entry = 0; entry < RQ_DEPTH; entry++) begin : g_read_shadow
    always_ff @(posedge clk) begin
      if (read_inserted[entry]) begin
        read_row_q[entry]       <= ing_txq_ins_row_s1;
        read_bank_q[entry]      <= ing_txq_ins_bank_s1;
        read_col_q[entry]       <= ing_txq_ins_col_s1;
        read_payload_q[entry]   <= ing_txq_ins_payload_s1;
        read_dep_index_q[entry] <= ing_txq_ins_dep_idx_s1;
      end
    end

    always_ff @(posedge clk or negedge dut_rst_n) begin
      if (!dut_rst_n) begin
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
        write_row_q[entry]       <= ing_txq_ins_row_s1;
        write_bank_q[entry]      <= ing_txq_ins_bank_s1;
        write_col_q[entry]       <= ing_txq_ins_col_s1;
        write_dep_index_q[entry] <= ing_txq_ins_dep_idx_s1;
      end
    end

    always_ff @(posedge clk or negedge dut_rst_n) begin
      if (!dut_rst_n) begin
        write_dep_open_q[entry]  <= 1'b0;
        write_newest_q[entry]    <= 1'b0;
        write_fill_open_q[entry] <= 1'b0;
        write_full_q[entry]      <= 1'b0;
      end else begin
        if (write_inserted[entry]) begin
          write_newest_q[entry] <= 1'b1;
        end else if (write_insert && ing_txq_ins_dep_valid_s1 &&
                     ing_txq_ins_dep_idx_s1 == WqIndexWidth'(entry)) begin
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
          write_full_q[entry] <= write_full_q[entry] || ing_txq_fill_done_full;
        end
      end
    end
  end

  // Bank engine stand-in with queue counts and tail rows. A maintenance
  // admission enters an empty bank queue in a cycle without a push and
  // becomes its tail.
  logic [BankCountWidth-1:0] bank_count_q  [NUM_BANKS];
  logic [     NUM_BANKS-1:0] bank_pushed;
  logic [     NUM_BANKS-1:0] tail_valid_q;
  logic [         ROW_W-1:0] tail_row_q    [NUM_BANKS];
  logic [     NUM_BANKS-1:0] queue_tail_valid_q;
  logic [         ROW_W-1:0] queue_tail_row_q    [NUM_BANKS];
  logic [     NUM_BANKS-1:0] admitted_q;
  logic                      push_tail_hit;

  // bank state that the scan sees, one cycle late
  logic [     NUM_BANKS-1:0] admitted_before_q;
  logic [     NUM_BANKS-1:0] bank_empty_q;
  logic [     NUM_BANKS-1:0] bank_block_q;
  logic [     NUM_BANKS-1:0] bank_pushed_q;

  always_ff @(posedge clk or negedge dut_rst_n) begin
    if (!dut_rst_n) begin
      admitted_q        <= '0;
      admitted_before_q <= '0;
      bank_empty_q      <= '1;
      bank_block_q      <= '0;
      bank_pushed_q     <= '0;
    end else begin
      admitted_q        <= bke_admit;
      admitted_before_q <= admitted_q;
      bank_empty_q      <= bke_txq_bank_empty;
      bank_block_q      <= bke_txq_bank_block;
      bank_pushed_q     <= bank_pushed;
    end
  end

  assign bank_pushed = NUM_BANKS'(txq_bke_push_valid) << txq_bke_push_bank;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    assign bke_txq_bank_empty[bank] = bank_count_q[bank] == '0;
    assign bke_txq_bank_full[bank]  = bank_count_q[bank] >= BankCountWidth'(BQ_DEPTH);

    always_ff @(posedge clk or negedge dut_rst_n) begin
      if (!dut_rst_n) begin
        bank_count_q[bank] <= '0;
      end else begin
        bank_count_q[bank] <= bank_count_q[bank] + BankCountWidth'(bank_pushed[bank]) +
            BankCountWidth'(bke_admit[bank]) - BankCountWidth'(bke_queue_pop[bank]);
      end
    end

    always_ff @(posedge clk or negedge dut_rst_n) begin
      if (!dut_rst_n) begin
        tail_valid_q[bank] <= 1'b0;
      end else if (bank_pushed[bank] || bke_admit[bank] || bke_txq_tail_clear[bank]) begin
        tail_valid_q[bank] <= bank_pushed[bank] || bke_admit[bank];
      end
    end

    always_ff @(posedge clk) begin
      if (bank_pushed[bank]) tail_row_q[bank] <= txq_bke_push_row;
      else if (bke_admit[bank]) tail_row_q[bank] <= bke_admit_row;
    end

    // The queues' own view, which drops the tail in the cycle after an
    // admission, when the queue count shows it.
    always_ff @(posedge clk or negedge dut_rst_n) begin
      if (!dut_rst_n) begin
        queue_tail_valid_q[bank] <= 1'b0;
      end else if (bank_pushed[bank] || admitted_q[bank] || bke_txq_tail_clear[bank]) begin
        queue_tail_valid_q[bank] <= bank_pushed[bank];
      end
    end

    always_ff @(posedge clk) begin
      if (bank_pushed[bank]) queue_tail_row_q[bank] <= txq_bke_push_row;
    end
  end

  assign push_tail_hit = tail_valid_q[txq_bke_push_bank] &&
      tail_row_q[txq_bke_push_bank] == txq_bke_push_row;

  // environment
  always_comb begin
    if (!dut_rst_n) begin
      assume (!ing_txq_ins_valid_s1);
      assume (!ing_txq_fill_set_valid);
      assume (!ing_txq_fill_done_valid);
    end else begin
      assume (!read_insert || txq_ing_rd_space);
      assume (!write_insert || !write_owned_q[ing_txq_ins_wr_line_s1]);
      assume (!ing_txq_ins_dep_valid_s1 || write_owned_q[ing_txq_ins_dep_idx_s1]);
      assume (!ing_txq_fill_set_valid ||
          (write_owned_q[ing_txq_fill_set_idx] && !write_pushed[ing_txq_fill_set_idx]));
      assume (!ing_txq_fill_done_valid || write_fill_open_q[ing_txq_fill_done_idx]);
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_environment
    always_comb begin
      assume (!bke_queue_pop[bank] || bank_count_q[bank] != '0);
      assume (!bke_txq_tail_clear[bank] || bank_count_q[bank] == '0);
      assume (!bke_admit[bank] || (bank_count_q[bank] == '0 && !txq_bke_push_valid));
      assume (!(bke_admit[bank] && (bke_queue_pop[bank] || bke_txq_tail_clear[bank])));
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

  // exactly once and unchanged
  always_comb begin
    if (dut_rst_n) begin
      read_valid_owned_a : assert (read_valid == read_owned_q);
      write_valid_owned_a : assert (write_valid == write_owned_q);
      read_insert_free_a : assert (!read_insert || !read_owned_q[read_insert_index]);
      read_push_owned_a : assert ((read_pushed & ~read_owned_q) == '0);
      write_push_owned_a : assert ((write_pushed & ~write_owned_q) == '0);
      read_count_a : assert (32'(txq_crg_rq_count) == $countones(read_owned_q));
      write_count_a : assert (32'(txq_crg_wq_count) == $countones(write_owned_q));
      rd_free_a : assert (txq_ing_rd_free == |read_pushed);
      fill_owned_a : assert ((write_fill_open_q & ~write_owned_q) == '0);
      if (txq_bke_push_valid && !txq_bke_push_write) begin
        read_push_row_a : assert (txq_bke_push_row == read_row_q[read_push_index]);
        read_push_bank_a : assert (txq_bke_push_bank == read_bank_q[read_push_index]);
        read_push_col_a : assert (txq_bke_push_col == read_col_q[read_push_index]);
        read_push_payload_a : assert (txq_bke_push_payload == read_payload_q[read_push_index]);
      end
      if (txq_bke_push_valid && txq_bke_push_write) begin
        write_push_row_a : assert (txq_bke_push_row == write_row_q[write_push_index]);
        write_push_bank_a : assert (txq_bke_push_bank == write_bank_q[write_push_index]);
        write_push_col_a : assert (txq_bke_push_col == write_col_q[write_push_index]);
        write_push_line_a : assert (txq_bke_push_wr_line == write_push_index);
        write_push_full_a : assert (txq_bke_push_full == write_full_q[write_push_index]);
      end
    end
  end

  // write lookup on the whole line, read lookup on bank, column and signature
  logic [RQ_DEPTH-1:0] read_match_expected;
  logic [WQ_DEPTH-1:0] write_match_expected;

  always_comb begin
    for (int entry = 0; entry < RQ_DEPTH; entry++) begin
      read_match_expected[entry] = read_owned_q[entry] &&
          read_row_q[entry][SIG_W-1:0] == ing_txq_lookup_row_s1[SIG_W-1:0] &&
          read_bank_q[entry] == ing_txq_lookup_bank_s1 &&
          read_col_q[entry] == ing_txq_lookup_col_s1;
    end
    for (int entry = 0; entry < WQ_DEPTH; entry++) begin
      write_match_expected[entry] = write_owned_q[entry] &&
          write_newest_q[entry] && write_row_q[entry] == ing_txq_lookup_row_s1 &&
          write_bank_q[entry] == ing_txq_lookup_bank_s1 &&
          write_col_q[entry] == ing_txq_lookup_col_s1;
    end
  end

  always_comb begin
    if (dut_rst_n) begin
      read_match_a : assert (txq_ing_rd_match_s1 == read_match_expected);
      write_match_a : assert (txq_ing_wr_match_s1 == write_match_expected);
      write_match_granted_a :
      assert (txq_ing_wr_granted_s1 == |(write_match_expected & grant_write_onehot_q));
    end
  end

  // order of dependencies and write data
  always_comb begin
    if (dut_rst_n) begin
      read_push_dep_a : assert ((read_pushed & read_dep_open_q) == '0);
      write_push_dep_a : assert ((write_pushed & write_dep_open_q) == '0);
      write_push_filled_a : assert ((write_pushed & write_fill_open_q) == '0);
      read_dep_exact_a : assert (((read_dep_valid ^ read_dep_open_q) & read_owned_q) == '0);
      write_dep_exact_a : assert (((write_dep_valid ^ write_dep_open_q) & write_owned_q) == '0);
      write_fill_exact_a :
      assert (((write_fill_pending ^ write_fill_open_q) & write_owned_q) == '0);
    end
  end

  // one grant per cycle
  logic [BankWidth-1:0] read_pick_bank;
  logic [BankWidth-1:0] write_pick_bank;
  logic [NUM_BANKS-1:0] granted_bank_q;

  assign read_pick_bank  = read_entry_bank[u_core.read_pick_index];
  assign write_pick_bank = write_entry_bank[u_core.write_pick_index];

  always_ff @(posedge clk or negedge dut_rst_n) begin
    if (!dut_rst_n) begin
      granted_bank_q <= '0;
    end else if (read_grant) begin
      granted_bank_q <= NUM_BANKS'(1) << read_pick_bank;
    end else if (write_grant) begin
      granted_bank_q <= NUM_BANKS'(1) << write_pick_bank;
    end else begin
      granted_bank_q <= '0;
    end
  end

  always_comb begin
    if (dut_rst_n) begin
      one_grant_a : assert ($countones({read_granted, write_granted}) <= 1);
      read_grant_eligible_a : assert ((read_granted & ~read_eligible) == '0);
      write_grant_eligible_a : assert ((write_granted & ~write_eligible) == '0);
      read_grant_not_pushing_a : assert ((read_granted & grant_read_onehot_q) == '0);
      write_grant_not_pushing_a : assert ((write_granted & grant_write_onehot_q) == '0);
      grant_register_a :
      assert ($countones(
          {grant_read_onehot_q, grant_write_onehot_q}
      ) <= 1 && grant_valid_q == |{grant_read_onehot_q, grant_write_onehot_q});
      stop_a : assert (!mnt_txq_stop || !(read_grant || write_grant));
      read_grant_bank_a :
      assert (!read_grant || !(bke_txq_bank_full[read_pick_bank] ||
          bank_block_q[read_pick_bank] || granted_bank_q[read_pick_bank]));
      write_grant_bank_a :
      assert (!write_grant || !(bke_txq_bank_full[write_pick_bank] ||
          bank_block_q[write_pick_bank] || granted_bank_q[write_pick_bank]));
      work_conserving_a :
      assert (mnt_txq_stop || !(|{read_eligible, write_eligible}) || read_grant || write_grant);
    end
  end

  // Hit bits are predictions: set for every true hit against the queues' own
  // tail, and set only where the signature matches it.
  for (genvar entry = 0; entry < RQ_DEPTH; entry++) begin : g_read_check
    logic [BankWidth-1:0] bank;
    logic                 true_hit;
    logic                 signature_hit;

    assign bank = read_bank_q[entry];
    assign true_hit = queue_tail_valid_q[bank] && queue_tail_row_q[bank] == read_row_q[entry];
    assign signature_hit = queue_tail_valid_q[bank] &&
        queue_tail_row_q[bank][SIG_W-1:0] == read_row_q[entry][SIG_W-1:0];

    always_comb begin
      if (dut_rst_n && read_valid[entry]) begin
        read_true_hit_a : assert (!true_hit || read_hit[entry]);
        read_signature_hit_a : assert (!read_hit[entry] || signature_hit);
        read_bank_a : assert (read_entry_bank[entry] == read_bank_q[entry]);
      end
      if (dut_rst_n && GUARD_EN && read_granted[entry] && !read_hit[entry]) begin
        read_miss_grant_empty_a :
        assert (bank_empty_q[read_bank_q[entry]] && !bank_pushed_q[read_bank_q[entry]]);
      end
    end
  end

  for (genvar entry = 0; entry < WQ_DEPTH; entry++) begin : g_write_check
    logic [BankWidth-1:0] bank;
    logic                 true_hit;
    logic                 signature_hit;

    assign bank = write_bank_q[entry];
    assign true_hit = queue_tail_valid_q[bank] && queue_tail_row_q[bank] == write_row_q[entry];
    assign signature_hit = queue_tail_valid_q[bank] &&
        queue_tail_row_q[bank][SIG_W-1:0] == write_row_q[entry][SIG_W-1:0];

    always_comb begin
      if (dut_rst_n && write_valid[entry]) begin
        write_true_hit_a : assert (!true_hit || write_hit[entry]);
        write_signature_hit_a : assert (!write_hit[entry] || signature_hit);
        write_bank_a : assert (write_entry_bank[entry] == write_bank_q[entry]);
      end
      if (dut_rst_n && GUARD_EN && write_granted[entry] && !write_hit[entry]) begin
        write_miss_grant_empty_a :
        assert (bank_empty_q[write_bank_q[entry]] && !bank_pushed_q[write_bank_q[entry]]);
      end
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_check
    always_comb begin
      if (dut_rst_n) bank_count_a : assert (bank_count_q[bank] <= BankCountWidth'(BQ_DEPTH));
    end
  end

  // The guard holds on the push against the true tail, admissions included.
  // A grant predicted as a miss is pushed unless a coalesce came first or an
  // admission reached the bank in the grant cycle or the one before it, so
  // an entry loses at most one grant to a false hit for each change of its
  // bank's tail row.
  logic granted_miss;
  logic granted_fill;
  logic grant_miss_q;

  always_ff @(posedge clk or negedge dut_rst_n) begin
    if (!dut_rst_n) grant_miss_q <= 1'b0;
    else grant_miss_q <= |(read_granted & ~read_hit) || |(write_granted & ~write_hit);
  end

  assign granted_miss = grant_miss_q;
  assign granted_fill = |(grant_write_onehot_q & write_fill_pending);

  always_comb begin
    if (dut_rst_n && GUARD_EN && txq_bke_push_valid && !push_tail_hit) begin
      miss_push_empty_a : assert (bank_count_q[txq_bke_push_bank] == '0);
    end
    if (dut_rst_n && GUARD_EN && grant_valid_q) begin
      hit_push_true_a : assert (!txq_bke_push_valid || granted_miss || push_tail_hit);
    end
    if (dut_rst_n && GUARD_EN && grant_valid_q && granted_miss && !granted_fill &&
        !admitted_q[txq_bke_push_bank] && !admitted_before_q[txq_bke_push_bank]) begin
      miss_grant_pushed_a : assert (txq_bke_push_valid);
    end
  end

  // writes granted in a row while a read is eligible
  logic [6:0] write_run_q;

  always_ff @(posedge clk or negedge dut_rst_n) begin
    if (!dut_rst_n) begin
      write_run_q <= '0;
    end else begin
      write_run_q <= write_grant && |read_eligible ? write_run_q + 7'(write_run_q != '1) : '0;
    end
  end

  // The run bound needs settings that hold still. It is proved by k-induction
  // on its own, with the drain counter invariants below as helpers.
  if (STABLE_CONFIG) begin : g_stable_config
    logic [36:0] config_q;
    logic [ 5:0] drain_count;
    logic        drain_reached;
    logic        write_mode;

    always_ff @(posedge clk) begin
      config_q <= {
        cfg_wq_high_mark,
        cfg_wq_low_mark,
        cfg_wq_age_max,
        cfg_drain_max,
        cfg_streak_max,
        cfg_qos_en,
        cfg_qos_run_max
      };
    end

    assign drain_count   = u_core.drain_count_q;
    assign drain_reached = u_core.drain_reached_q;
    assign write_mode    = u_core.write_mode_q;

    always_comb begin
      if (started_q) begin
        assume ({
          cfg_wq_high_mark,
          cfg_wq_low_mark,
          cfg_wq_age_max,
          cfg_drain_max,
          cfg_streak_max,
          cfg_qos_en,
          cfg_qos_run_max
        } == config_q);
      end
      if (dut_rst_n) begin
        write_run_a : assert (write_run_q <= 7'(cfg_drain_max));
        write_run_count_a : assert (write_run_q <= 7'(drain_count));
        drain_count_a : assert (drain_count <= cfg_drain_max);
        drain_turn_a : assert (!write_mode || drain_reached || drain_count < cfg_drain_max);
      end
    end

    write_run_c :
    cover property (@(posedge clk) dut_rst_n && cfg_drain_max > 6'd1 &&
        write_run_q == 7'(cfg_drain_max) && read_grant);
  end

  // scan passes and cycles spent eligible
  for (genvar entry = 0; entry < RQ_DEPTH; entry++) begin : g_read_progress
    logic [WaitWidth-1:0] wait_q;

    always_ff @(posedge clk or negedge dut_rst_n) begin
      if (!dut_rst_n) begin
        wait_q <= '0;
      end else begin
        wait_q <= read_eligible[entry] && !mnt_txq_stop && !read_granted[entry] ?
            wait_q + WaitWidth'(wait_q != '1) : '0;
      end
    end

    always_comb begin
      if (dut_rst_n && NUM_BANKS == 2) begin
        read_wait_a : assert (!read_eligible[entry] || mnt_txq_stop || wait_q < WaitBound);
      end
    end

    read_wait_c :
    cover property (@(posedge clk) dut_rst_n && read_granted[entry] && wait_q == WaitBound - 1'b1);
  end

  for (genvar entry = 0; entry < WQ_DEPTH; entry++) begin : g_write_progress
    logic [WritePassWidth-1:0] passes_q;
    logic [     WaitWidth-1:0] wait_q;

    always_ff @(posedge clk or negedge dut_rst_n) begin
      if (!dut_rst_n) begin
        passes_q <= '0;
      end else if (write_grant) begin
        passes_q <= write_granted[entry] || !write_eligible[entry] ? '0 :
            passes_q + WritePassWidth'(passes_q != WritePassWidth'(WQ_DEPTH));
      end
    end

    always_ff @(posedge clk or negedge dut_rst_n) begin
      if (!dut_rst_n) begin
        wait_q <= '0;
      end else begin
        wait_q <= write_eligible[entry] && !mnt_txq_stop && !write_granted[entry] ?
            wait_q + WaitWidth'(wait_q != '1) : '0;
      end
    end

    always_comb begin
      if (dut_rst_n) begin
        write_passes_a : assert (passes_q < WritePassWidth'(WQ_DEPTH));
        if (NUM_BANKS == 2) begin
          write_wait_a : assert (!write_eligible[entry] || mnt_txq_stop || wait_q < WaitBound);
        end
      end
    end

    write_passes_c :
    cover property (@(posedge clk) dut_rst_n && write_granted[entry] &&
        passes_q == WritePassWidth'(WQ_DEPTH - 1));
    write_wait_c :
    cover property (@(posedge clk) dut_rst_n && write_granted[entry] && wait_q == WaitBound - 1'b1);
  end

  // read classes, taken from the inserts and the lookup
  localparam int unsigned RunWidth = 4;
  localparam int unsigned ReadGrantWidth = 7;

  // The bank mask of the previous grant bounds the wait whichever class is
  // picked, so neither class nor the run limit lengthens it at two banks.
  localparam logic [WaitWidth-1:0] CriticalWaitBound = WaitBound;
  localparam logic [WaitWidth-1:0] OrdinaryWaitBound = WaitBound;

  // at most one ordinary grant comes before each of the RQ_DEPTH critical grants
  localparam int unsigned CriticalGrantBound = 2 * RQ_DEPTH;

  logic [RQ_DEPTH-1:0] read_critical_q;
  logic                critical_queued_q;
  logic [RQ_DEPTH-1:0] read_holding;
  logic [RQ_DEPTH-1:0] read_scan_critical;
  logic [RQ_DEPTH-1:0] scan_critical;
  logic [RQ_DEPTH-1:0] critical_eligible;
  logic [RQ_DEPTH-1:0] ordinary_eligible;
  logic                critical_grant;
  logic                ordinary_grant;
  logic [RunWidth-1:0] run_limit;
  logic [RunWidth-1:0] run_limit_q;
  logic                qos_en_q;
  logic                class_settings_changed;

  for (genvar entry = 0; entry < RQ_DEPTH; entry++) begin : g_read_class
    always_ff @(posedge clk) begin
      if (read_inserted[entry]) read_critical_q[entry] <= ing_txq_ins_critical_s1;
    end
  end

  always_ff @(posedge clk or negedge dut_rst_n) begin
    if (!dut_rst_n) begin
      critical_queued_q <= 1'b0;
    end else begin
      critical_queued_q <= |(read_owned_q & read_critical_q) ||
          (read_insert && ing_txq_ins_critical_s1);
    end
  end

  assign read_holding = read_match_expected &
      {RQ_DEPTH{ing_txq_lookup_write_s1 && critical_queued_q}};
  assign read_scan_critical = {RQ_DEPTH{cfg_qos_en}} & (read_critical_q | read_holding);

  // The progress counters take the class from the core, which keeps the row
  // shadow out of their cone. The class itself is checked here against the inserts.
  assign scan_critical = u_core.read_scan_critical;

  always_comb begin
    if (dut_rst_n) begin
      read_scan_class_a : assert (((read_scan_critical ^ scan_critical) & read_owned_q) == '0);
    end
  end

  assign critical_eligible = read_eligible & scan_critical;
  assign ordinary_eligible = read_eligible & ~scan_critical;
  assign critical_grant = |(read_granted & scan_critical);
  assign ordinary_grant = |(read_granted & ~scan_critical);

  assign run_limit = cfg_qos_run_max == '0 ? RunWidth'(1) : cfg_qos_run_max;

  always_ff @(posedge clk or negedge dut_rst_n) begin
    if (!dut_rst_n) begin
      run_limit_q <= '0;
      qos_en_q    <= 1'b0;
    end else begin
      run_limit_q <= run_limit;
      qos_en_q    <= cfg_qos_en;
    end
  end

  assign class_settings_changed = run_limit != run_limit_q || cfg_qos_en != qos_en_q;

  // Scan pointers, each moved by the grants of its own class to the granted
  // entry. The first scan after reset starts at entry 0, so both start at the
  // last entry.
  logic [RqIndexWidth-1:0] read_grant_index;
  logic [RqIndexWidth-1:0] critical_pointer_q;
  logic [RqIndexWidth-1:0] ordinary_pointer_q;
  logic                    critical_moved_q;
  logic                    ordinary_moved_q;

  always_comb begin
    read_grant_index = '0;
    for (int index = 0; index < RQ_DEPTH; index++) begin
      if (read_granted[index]) read_grant_index = RqIndexWidth'(index);
    end
  end

  always_ff @(posedge clk or negedge dut_rst_n) begin
    if (!dut_rst_n) begin
      critical_pointer_q <= RqIndexWidth'(RQ_DEPTH - 1);
      ordinary_pointer_q <= RqIndexWidth'(RQ_DEPTH - 1);
      critical_moved_q   <= 1'b0;
      ordinary_moved_q   <= 1'b0;
    end else begin
      if (critical_grant) critical_pointer_q <= read_grant_index;
      if (ordinary_grant) ordinary_pointer_q <= read_grant_index;
      critical_moved_q <= critical_moved_q || critical_grant;
      ordinary_moved_q <= ordinary_moved_q || ordinary_grant;
    end
  end

  // entries that a scan from the pointer meets before the given one
  function automatic logic [RqIndexWidth-1:0] scan_distance(logic [RqIndexWidth-1:0] pointer,
                                                            int unsigned entry);
    return RqIndexWidth'((entry + RQ_DEPTH - 1 - 32'(pointer)) % RQ_DEPTH);
  endfunction

  always_comb begin
    if (dut_rst_n) begin
      read_critical_pointer_a : assert (u_core.u_critical_scan.pointer_q == critical_pointer_q);
      read_ordinary_pointer_a : assert (u_core.u_read_scan.pointer_q == ordinary_pointer_q);
    end
  end

  // Scan passes per class, critical runs and cycles spent eligible. Fewer than
  // RQ_DEPTH ordinary grants pass an ordinary read, each after at most
  // run_limit critical grants, so it is granted within RQ_DEPTH (run_limit + 1)
  // read grants. Fewer than RQ_DEPTH critical grants pass a critical read, each
  // after at most one ordinary grant, which gives 2 RQ_DEPTH read grants.
  for (genvar entry = 0; entry < RQ_DEPTH; entry++) begin : g_class_progress
    logic [ ReadPassWidth-1:0] critical_passes_q;
    logic [ ReadPassWidth-1:0] ordinary_passes_q;
    logic [      RunWidth-1:0] run_q;
    logic                      ordinary_passed_q;
    logic [     WaitWidth-1:0] critical_wait_q;
    logic [     WaitWidth-1:0] ordinary_wait_q;
    logic                      run_passed;
    logic [  RqIndexWidth-1:0] critical_distance;
    logic [  RqIndexWidth-1:0] ordinary_distance;
    logic [ReadGrantWidth-1:0] critical_grants_q;
    logic [      RunWidth-1:0] limit_run_q;

    always_ff @(posedge clk or negedge dut_rst_n) begin
      if (!dut_rst_n) begin
        critical_passes_q <= '0;
      end else if (critical_grant) begin
        critical_passes_q <= read_granted[entry] || !critical_eligible[entry] ? '0 :
            critical_passes_q + ReadPassWidth'(critical_passes_q != ReadPassWidth'(RQ_DEPTH));
      end
    end

    always_ff @(posedge clk or negedge dut_rst_n) begin
      if (!dut_rst_n) begin
        ordinary_passes_q <= '0;
      end else if (ordinary_grant) begin
        ordinary_passes_q <= read_granted[entry] || !ordinary_eligible[entry] ? '0 :
            ordinary_passes_q + ReadPassWidth'(ordinary_passes_q != ReadPassWidth'(RQ_DEPTH));
      end
    end

    // Every pass moves the pointer of its class closer to this entry.
    assign critical_distance = scan_distance(critical_pointer_q, entry);
    assign ordinary_distance = scan_distance(ordinary_pointer_q, entry);

    // A cycle with PRIO_EN low ends the run, as it clears the run counter.
    assign run_passed = critical_grant && ordinary_eligible[entry];

    always_ff @(posedge clk or negedge dut_rst_n) begin
      if (!dut_rst_n) begin
        run_q <= '0;
      end else if (!cfg_qos_en || ordinary_grant || !read_owned_q[entry]) begin
        run_q <= '0;
      end else if (run_passed) begin
        run_q <= run_q + RunWidth'(run_q != '1);
      end
    end

    // the last read grant was ordinary and passed this read as critical
    always_ff @(posedge clk or negedge dut_rst_n) begin
      if (!dut_rst_n) begin
        ordinary_passed_q <= 1'b0;
      end else if (read_grant) begin
        ordinary_passed_q <= ordinary_grant && critical_eligible[entry];
      end
    end

    // read grants of either class that passed this read while it was eligible
    // in one class
    always_ff @(posedge clk or negedge dut_rst_n) begin
      if (!dut_rst_n) begin
        critical_grants_q <= '0;
      end else if (read_grant) begin
        critical_grants_q <= read_granted[entry] || !critical_eligible[entry] ? '0 :
            critical_grants_q + ReadGrantWidth'(critical_grants_q != '1);
      end
    end

    // the run under one setting of the run limit and PRIO_EN
    always_ff @(posedge clk or negedge dut_rst_n) begin
      if (!dut_rst_n) begin
        limit_run_q <= '0;
      end else if (class_settings_changed) begin
        limit_run_q <= '0;
      end else if (read_grant) begin
        limit_run_q <= ordinary_grant || !read_owned_q[entry] ? '0 :
            limit_run_q + RunWidth'(run_passed && limit_run_q != '1);
      end
    end

    always_ff @(posedge clk or negedge dut_rst_n) begin
      if (!dut_rst_n) begin
        critical_wait_q <= '0;
        ordinary_wait_q <= '0;
      end else begin
        critical_wait_q <= critical_eligible[entry] && !mnt_txq_stop && !read_granted[entry] ?
            critical_wait_q + WaitWidth'(critical_wait_q != '1) : '0;
        ordinary_wait_q <= ordinary_eligible[entry] && !mnt_txq_stop && !read_granted[entry] ?
            ordinary_wait_q + WaitWidth'(ordinary_wait_q != '1) : '0;
      end
    end

    always_comb begin
      if (dut_rst_n) begin
        read_critical_passes_a : assert (critical_passes_q < ReadPassWidth'(RQ_DEPTH));
        read_ordinary_passes_a : assert (ordinary_passes_q < ReadPassWidth'(RQ_DEPTH));
        read_critical_approach_a :
        assert (32'(critical_passes_q) + 32'(critical_distance) < RQ_DEPTH);
        read_ordinary_approach_a :
        assert (32'(ordinary_passes_q) + 32'(ordinary_distance) < RQ_DEPTH);
        read_run_a : assert (!run_passed || run_q < run_limit);
        read_ordinary_once_a :
        assert (!(read_grant && critical_eligible[entry] && ordinary_passed_q) || critical_grant);
        read_critical_grant_count_a :
        assert (32'(critical_grants_q) <= 2 * 32'(critical_passes_q) + 32'(ordinary_passed_q));
        read_critical_grants_a : assert (32'(critical_grants_q) < CriticalGrantBound);
        read_run_count_a : assert (limit_run_q <= u_core.run_count_q);
        if (!class_settings_changed) begin
          read_run_limit_a : assert (limit_run_q <= run_limit);
        end
        if (NUM_BANKS == 2) begin
          read_critical_wait_a :
          assert (!critical_eligible[entry] || mnt_txq_stop || critical_wait_q < CriticalWaitBound);
          read_ordinary_wait_a :
          assert (!ordinary_eligible[entry] || mnt_txq_stop || ordinary_wait_q < OrdinaryWaitBound);
        end
      end
    end

    read_critical_passes_c :
    cover property (@(posedge clk) dut_rst_n && critical_grant && read_granted[entry] &&
        critical_passes_q == ReadPassWidth'(RQ_DEPTH - 1));
    read_ordinary_passes_c :
    cover property (@(posedge clk) dut_rst_n && ordinary_grant && read_granted[entry] &&
        ordinary_passes_q == ReadPassWidth'(RQ_DEPTH - 1));
    read_critical_wait_c :
    cover property (@(posedge clk) dut_rst_n && read_granted[entry] && critical_eligible[entry] &&
        critical_wait_q == CriticalWaitBound - 1'b1);
    read_ordinary_wait_c :
    cover property (@(posedge clk) dut_rst_n && read_granted[entry] && ordinary_eligible[entry] &&
        ordinary_wait_q == OrdinaryWaitBound - 1'b1);
  end

  critical_over_ordinary_c :
  cover property (@(posedge clk) dut_rst_n && critical_grant && |ordinary_eligible);
  run_limit_reached_c :
  cover property (@(posedge clk) dut_rst_n && ordinary_grant && |critical_eligible &&
      run_limit > RunWidth'(1));
  read_run_c :
  cover property (@(posedge clk) dut_rst_n && run_limit > RunWidth'(1) &&
      g_class_progress[0].run_passed && g_class_progress[0].run_q == run_limit - 1'b1);
  hold_boost_c :
  cover property (@(posedge clk) dut_rst_n && critical_grant &&
      |(read_granted & read_holding & ~read_critical_q) && |ordinary_eligible);
  critical_wrap_c :
  cover property (@(posedge clk) dut_rst_n && critical_grant && critical_moved_q &&
      read_grant_index < critical_pointer_q);
  ordinary_wrap_c :
  cover property (@(posedge clk) dut_rst_n && ordinary_grant && ordinary_moved_q &&
      read_grant_index < ordinary_pointer_q);

  // reachability
  logic [RQ_DEPTH-1:0] read_dep_open_next;
  logic drain_limit;
  logic write_mode;
  logic write_urgent;

  always_comb begin
    for (int entry = 0; entry < RQ_DEPTH; entry++) begin
      read_dep_open_next[entry] = read_dep_open_q[entry] && !write_pushed[read_dep_index_q[entry]];
    end
  end

  assign drain_limit  = u_core.drain_limit;
  assign write_mode   = u_core.write_mode_q;
  assign write_urgent = u_core.write_urgent;

  read_full_c :
  cover property (@(posedge clk) dut_rst_n && &read_valid);
  write_full_c :
  cover property (@(posedge clk) dut_rst_n && &write_valid);
  read_push_c :
  cover property (@(posedge clk) dut_rst_n && |read_pushed);
  write_push_c :
  cover property (@(posedge clk) dut_rst_n && |write_pushed);
  cancel_c :
  cover property (@(posedge clk) dut_rst_n && grant_valid_q && !txq_bke_push_valid);
  guard_cancel_c :
  cover property (@(posedge clk) dut_rst_n && grant_valid_q && !granted_fill &&
      !txq_bke_push_valid);
  false_hit_c :
  cover property (@(posedge clk) dut_rst_n && grant_valid_q && !granted_miss && !push_tail_hit);
  admission_cancel_c :
  cover property (@(posedge clk) dut_rst_n && grant_valid_q && granted_miss &&
      admitted_q[txq_bke_push_bank] && !txq_bke_push_valid);
  miss_push_c :
  cover property (@(posedge clk) dut_rst_n && txq_bke_push_valid && !push_tail_hit);
  hit_push_busy_c :
  cover property (@(posedge clk) dut_rst_n && txq_bke_push_valid &&
      push_tail_hit && bank_count_q[txq_bke_push_bank] != '0);
  dep_insert_push_c :
  cover property (@(posedge clk) dut_rst_n && ing_txq_ins_valid_s1 &&
      ing_txq_ins_dep_valid_s1 && write_pushed[ing_txq_ins_dep_idx_s1]);
  dep_clear_c :
  cover property (@(posedge clk) dut_rst_n && read_dep_open_q[0] && !read_dep_open_next[0]);
  drain_limit_c :
  cover property (@(posedge clk) dut_rst_n && write_mode && drain_limit && read_grant);
  urgent_c :
  cover property (@(posedge clk) dut_rst_n && write_urgent && write_grant);

endmodule
