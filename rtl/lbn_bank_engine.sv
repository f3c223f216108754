module lbn_bank_engine
  import lbn_pkg::*;
#(
    parameter bit RFM_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input timing_t grp_chn_timing,
    input ctrl_cfg_t grp_chn_cfg,
    input logic grp_chn_tset_load,
    input logic txq_bke_push_valid,
    input bq_entry_t txq_bke_push,
    input logic [NUM_BANKS-1:0] txq_bke_pend_hit,
    input logic [NUM_BANKS-1:0] txq_bke_pend_miss,
    output logic [NUM_BANKS-1:0] bke_txq_bank_empty,
    output logic [NUM_BANKS-1:0] bke_txq_bank_full,
    output logic [NUM_BANKS-1:0] bke_txq_tail_clear,
    output logic [NUM_BANKS-1:0] bke_txq_bank_block,
    output row_cmd_t dfi_row_cmd_p0,
    output row_cmd_t dfi_row_cmd_p1,
    output col_cmd_t dfi_col_cmd_p0,
    output col_cmd_t dfi_col_cmd_p1,
    output logic bke_dp_wr_start_valid,
    output wbidx_t bke_dp_wr_start_line,
    output logic bke_dp_wr_start_zero,
    output logic bke_dp_rd_start_valid,
    output rd_issue_t bke_dp_rd_start,
    input logic dp_bke_rmw_done_valid,
    input bank_t dp_bke_rmw_done_bank,
    input logic dp_bke_rd_block,
    input logic mnt_bke_adm_valid,
    output logic bke_mnt_adm_ready,
    input bq_entry_t mnt_bke_adm,
    input logic mnt_bke_cmd_valid,
    output logic bke_mnt_cmd_ready,
    input mnt_cmd_t mnt_bke_cmd,
    input logic [NUM_BANKS-1:0] mnt_bke_ref_req,
    input logic [NUM_BANKS-1:0] mnt_bke_ref_urgent,
    input logic [NUM_BANKS-1:0] mnt_bke_rfm_req,
    input logic mnt_bke_refab_req,
    input logic mnt_bke_close_all,
    input logic mnt_bke_hold,
    output logic bke_mnt_refpb_done,
    output bank_t bke_mnt_refpb_bank,
    output logic bke_mnt_refab_done,
    output logic bke_mnt_rfm_done,
    output bank_t bke_mnt_rfm_bank,
    output logic bke_mnt_act,
    output bank_t bke_mnt_act_bank,
    output logic bke_mnt_idle,
    output logic [NUM_BANKS-1:0] bke_mnt_bank_qempty,
    output logic [NUM_BANKS-1:0] bke_mnt_bank_open,
    output logic bke_crg_act,
    output logic bke_crg_rd_line,
    output logic bke_crg_wr_line
);

  // Bank queue entry. The bank is implied by the queue. A read keeps its tag
  // and link in the info field. The other kinds need at most a write-buffer
  // line, so their kind is kept in spare info bits above it.
  localparam int unsigned InfoWidth = TAG_W + 1 + WB_IDX_W;

  typedef enum logic [1:0] {
    OTHER_WRITE = 2'd0,
    OTHER_RMW   = 2'd1,
    OTHER_SCRUB = 2'd2,
    OTHER_FILL  = 2'd3
  } other_kind_e;

  typedef struct packed {
    logic read;
    row_t row;
    lcol_t col;
    logic [InfoWidth-1:0] info;
    logic same_row;
    logic critical;
  } queue_entry_t;

  typedef logic [1:0] count_t;

  function automatic queue_entry_t to_queue(input bq_entry_t entry, input logic same_row);
    queue_entry_t result;
    result.read = entry.kind == TXN_READ;
    result.row = entry.addr.row;
    result.col = entry.addr.col;
    result.same_row = same_row;
    result.critical = entry.kind == TXN_READ && entry.critical;
    case (entry.kind)
      TXN_READ:  result.info = {entry.tag, entry.link_valid, entry.link_idx};
      TXN_WRITE: result.info = InfoWidth'({OTHER_WRITE, entry.wr_line});
      TXN_RMW:   result.info = InfoWidth'({OTHER_RMW, entry.wr_line});
      TXN_SCRUB: result.info = InfoWidth'({OTHER_SCRUB, wbidx_t'(0)});
      default:   result.info = InfoWidth'({OTHER_FILL, wbidx_t'(0)});
    endcase
    return result;
  endfunction

  function automatic txn_kind_e entry_kind(input logic read, input logic [1:0] other);
    if (read) return TXN_READ;
    case (other_kind_e'(other))
      OTHER_WRITE: return TXN_WRITE;
      OTHER_RMW: return TXN_RMW;
      OTHER_SCRUB: return TXN_SCRUB;
      default: return TXN_FILL;
    endcase
  endfunction

  function automatic bank_t encode(input logic [NUM_BANKS-1:0] onehot);
    bank_t index;
    index = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (onehot[bank]) index = index | bank_t'(bank);
    end
    return index;
  endfunction

  // state
  queue_entry_t [NUM_BANKS-1:0][BQ_DEPTH-1:0] queue_entry;
  logic [NUM_BANKS-1:0] queue_head_q;
  count_t [NUM_BANKS-1:0] queue_count_q;
  logic [NUM_BANKS-1:0] bank_open_q;
  logic [NUM_BANKS-1:0] head_hit_q;
  logic [NUM_BANKS-1:0] rmw_read_done_q;
  logic [NUM_BANKS-1:0] rmw_merge_done_q;
  logic engine_ready_q;

  // scheduler interface
  logic [NUM_BANKS-1:0] head_load;
  logic [NUM_BANKS-1:0] act_req;
  row_t [NUM_BANKS-1:0] act_row;
  logic push_act_req;
  logic [NUM_BANKS-1:0] pre_req;
  logic [NUM_BANKS-1:0] ref_req;
  logic [NUM_BANKS-1:0] ref_urgent;
  logic prea_req;
  logic refab_req;
  logic [NUM_BANKS-1:0] bank_open;
  logic [NUM_BANKS-1:0] col_req;
  logic [NUM_BANKS-1:0] col_write;
  logic [NUM_BANKS-1:0] col_critical;
  logic [NUM_BANKS-1:0] ap_policy;
  lcol_t [NUM_BANKS-1:0] col_lcol;

  logic [NUM_BANKS-1:0] act_grant;
  logic [NUM_BANKS-1:0] pre_grant;
  logic prea_grant;
  logic [NUM_BANKS-1:0] ref_grant;
  logic refab_grant;
  logic [NUM_BANKS-1:0] line_grant;
  logic line_slot;
  logic [NUM_BANKS-1:0] ap_grant;
  logic col_busy;

  // per-bank view
  queue_entry_t [NUM_BANKS-1:0] head;
  queue_entry_t [NUM_BANKS-1:0] second;
  txn_kind_e [NUM_BANKS-1:0] head_kind;
  logic [NUM_BANKS-1:0] has_head;
  logic [NUM_BANKS-1:0] has_second;
  logic [NUM_BANKS-1:0] head_hit;
  logic [NUM_BANKS-1:0] head_miss;
  logic [NUM_BANKS-1:0] read_phase;
  logic [NUM_BANKS-1:0] write_phase;
  logic [NUM_BANKS-1:0] idle_hold;
  logic [NUM_BANKS-1:0] idle_expired;
  logic [NUM_BANKS-1:0] rfm_request;
  logic [NUM_BANKS-1:0] act_block;
  logic [NUM_BANKS-1:0] push_hit;
  logic [NUM_BANKS-1:0] adm_hit;
  logic [NUM_BANKS-1:0] queue_write;
  logic [NUM_BANKS-1:0] queue_pop;
  count_t [NUM_BANKS-1:0] queue_count_next;
  queue_entry_t push_entry;
  queue_entry_t adm_entry;
  logic adm_fire;

  // Requests from the maintenance unit and the read-fault block are taken
  // into flops before they steer the picks and the block toward the queues.
  // Hold, the read-fault block and the activate stops also act directly on
  // the picks in the cycle they rise. The activate and row-command blocks get
  // flops of their own, because one hold flop feeding every bank's requests
  // was among the slowest starts of the scheduler paths.
  logic [NUM_BANKS-1:0] ref_req_q;
  logic [NUM_BANKS-1:0] ref_urgent_q;
  logic [NUM_BANKS-1:0] rfm_req_q;
  logic refab_req_q;
  logic close_all_q;
  logic hold_q;
  logic rd_block_q;
  logic [NUM_BANKS-1:0] act_block_q;
  logic row_block_q;
  logic [NUM_BANKS-1:0] act_stop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_req_q <= '0;
      ref_urgent_q <= '0;
      rfm_req_q <= '0;
      refab_req_q <= 1'b0;
      close_all_q <= 1'b0;
      hold_q <= 1'b0;
      rd_block_q <= 1'b0;
      act_block_q <= '0;
      row_block_q <= 1'b0;
    end else begin
      ref_req_q <= mnt_bke_ref_req;
      ref_urgent_q <= mnt_bke_ref_urgent;
      rfm_req_q <= RFM_EN ? mnt_bke_rfm_req : '0;
      refab_req_q <= mnt_bke_refab_req;
      close_all_q <= mnt_bke_close_all;
      hold_q <= mnt_bke_hold;
      rd_block_q <= dp_bke_rd_block;
      act_block_q <= act_stop;
      row_block_q <= mnt_bke_hold || mnt_bke_refab_req;
    end
  end

  assign rfm_request = rfm_req_q;
  assign act_stop = mnt_bke_ref_urgent | (RFM_EN ? mnt_bke_rfm_req : '0)
      | {NUM_BANKS{mnt_bke_refab_req || mnt_bke_hold}};

  // A pushed line is compared with one row of its bank: behind a head, the
  // head's row; into an empty queue, the row of the last line issued, which
  // is still in its slot and is the open row while the bank stays open. The
  // admission line has a comparator of its own, because the push valid
  // settles too late to select the inputs of a shared one.
  row_t [NUM_BANKS-1:0] reference_row;
  logic push_row_same;
  logic adm_row_same;
  logic push_same_row;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      reference_row[bank] = queue_entry[bank][queue_head_q[bank]^(queue_count_q[bank]=='0)].row;
    end
  end

  assign push_row_same = txq_bke_push.addr.row == reference_row[txq_bke_push.addr.bank];
  assign adm_row_same = mnt_bke_adm.addr.row == reference_row[mnt_bke_adm.addr.bank];
  assign push_same_row = txq_bke_push_valid ? push_row_same : adm_row_same;
  assign push_entry = to_queue(txq_bke_push, push_row_same);
  assign adm_entry = to_queue(mnt_bke_adm, 1'b0);

  // The admission port takes only an empty queue, because a grant by the
  // queues in the same cycle may still push the bank one cycle later.
  assign bke_mnt_adm_ready = engine_ready_q && queue_count_q[mnt_bke_adm.addr.bank] == '0
      && !txq_bke_push_valid;
  assign adm_fire = mnt_bke_adm_valid && bke_mnt_adm_ready;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      head[bank] = queue_entry[bank][queue_head_q[bank]];
      second[bank] = queue_entry[bank][!queue_head_q[bank]];
      has_head[bank] = queue_count_q[bank] != '0;
      has_second[bank] = queue_count_q[bank] == count_t'(BQ_DEPTH);
      bank_open[bank] = bank_open_q[bank];
      head_hit[bank] = bank_open[bank] && has_head[bank] && head_hit_q[bank];
      head_miss[bank] = bank_open[bank] && has_head[bank] && !head_hit_q[bank];
      push_hit[bank] = txq_bke_push_valid && txq_bke_push.addr.bank == bank_t'(bank);
      adm_hit[bank] = adm_fire && mnt_bke_adm.addr.bank == bank_t'(bank);

      // column phases, an RMW line reads, waits for the merge, then writes
      head_kind[bank] = entry_kind(head[bank].read, head[bank].info[WB_IDX_W+:2]);
      read_phase[bank] = head_kind[bank] == TXN_READ || head_kind[bank] == TXN_SCRUB
          || (head_kind[bank] == TXN_RMW && !rmw_read_done_q[bank]);
      write_phase[bank] = head_kind[bank] == TXN_WRITE || head_kind[bank] == TXN_FILL
          || (head_kind[bank] == TXN_RMW && rmw_merge_done_q[bank]);
      col_req[bank] = head_hit[bank] && !hold_q
          && ((read_phase[bank] && !rd_block_q) || write_phase[bank]);
      col_write[bank] = !read_phase[bank];
      col_critical[bank] = has_head[bank] && head[bank].critical;
      col_lcol[bank] = head[bank].col;
      // auto-precharge when nothing queued hits the row and a miss waits
      ap_policy[bank] = !head_hit[bank] && txq_bke_pend_miss[bank] && !txq_bke_pend_hit[bank];

      // row commands
      idle_hold[bank] = bank_open[bank] && has_head[bank];
      act_block[bank] = act_block_q[bank];
      act_req[bank] = !bank_open[bank] && has_head[bank] && !act_block[bank];
      act_row[bank] = head[bank].row;
      pre_req[bank] = bank_open[bank] && !row_block_q
          && (head_miss[bank] || (!has_head[bank]
          && (idle_expired[bank] || ref_req_q[bank] || ref_urgent_q[bank] || rfm_request[bank]
          || close_all_q)));
      ref_req[bank] = !bank_open[bank] && !row_block_q
          && (ref_urgent_q[bank] || rfm_request[bank] || (ref_req_q[bank] && !has_head[bank]));
      ref_urgent[bank] = ref_urgent_q[bank] || rfm_request[bank];
    end
  end

  // an idle bank's ACT comes straight from the pushed entry
  always_comb begin
    push_act_req = 1'b0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (push_hit[bank] && !bank_open[bank] && !has_head[bank] && !act_block[bank])
        push_act_req = 1'b1;
    end
  end

  // all-bank refresh: hits finish, then PREA, then REFab
  always_comb begin
    prea_req  = refab_req_q && !hold_q && |bank_open && !(|head_hit);
    refab_req = refab_req_q && !hold_q && !(|bank_open);
  end

  lbn_cmd_sched u_cmd_sched (
      .clk                  (clk),
      .rst_n                (rst_n),
      .grp_chn_timing       (grp_chn_timing),
      .grp_chn_tset_load    (grp_chn_tset_load),
      .eng_sch_head_load    (head_load),
      .eng_sch_act_req      (act_req),
      .eng_sch_act_row      (act_row),
      .eng_sch_push_act_req (push_act_req),
      .eng_sch_push_act_bank(txq_bke_push.addr.bank),
      .eng_sch_push_act_row (txq_bke_push.addr.row),
      .eng_sch_pre_req      (pre_req),
      .eng_sch_ref_req      (ref_req),
      .eng_sch_ref_rfm      (rfm_request),
      .eng_sch_ref_urgent   (ref_urgent),
      .eng_sch_prea_req     (prea_req),
      .eng_sch_refab_req    (refab_req),
      .eng_sch_open         (bank_open),
      .eng_sch_col_req      (col_req),
      .eng_sch_col_write    (col_write),
      .eng_sch_col_critical (col_critical),
      .eng_sch_ap_policy    (ap_policy),
      .eng_sch_col_lcol     (col_lcol),
      .eng_sch_idle_hold    (idle_hold),
      .eng_sch_idle_close   (grp_chn_cfg.page_idle_close),
      .eng_sch_turn_max     (grp_chn_cfg.turn_max),
      .eng_sch_qos_en       (grp_chn_cfg.qos_en),
      .eng_sch_qos_run_max  (grp_chn_cfg.qos_run_max),
      .eng_sch_hold         (mnt_bke_hold),
      .eng_sch_act_stop     (act_stop),
      .eng_sch_rd_block     (dp_bke_rd_block),
      .mnt_bke_cmd_valid    (mnt_bke_cmd_valid),
      .bke_mnt_cmd_ready    (bke_mnt_cmd_ready),
      .mnt_bke_cmd          (mnt_bke_cmd),
      .sch_eng_act          (act_grant),
      .sch_eng_pre          (pre_grant),
      .sch_eng_prea         (prea_grant),
      .sch_eng_ref          (ref_grant),
      .sch_eng_refab        (refab_grant),
      .sch_eng_line         (line_grant),
      .sch_eng_line_slot    (line_slot),
      .sch_eng_ap           (ap_grant),
      .sch_eng_col_busy     (col_busy),
      .sch_eng_idle_done    (idle_expired),
      .dfi_row_cmd_p0       (dfi_row_cmd_p0),
      .dfi_row_cmd_p1       (dfi_row_cmd_p1),
      .dfi_col_cmd_p0       (dfi_col_cmd_p0),
      .dfi_col_cmd_p1       (dfi_col_cmd_p1)
  );

  // bank queues
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      queue_write[bank] = push_hit[bank] || adm_hit[bank];
      queue_pop[bank] = line_grant[bank] && !(head_kind[bank] == TXN_RMW && !rmw_read_done_q[bank]);
      queue_count_next[bank] = queue_count_q[bank] + count_t'(queue_write[bank])
          - count_t'(queue_pop[bank]);
      head_load[bank] = (queue_write[bank] && (queue_count_q[bank] == 2'd0
          || (queue_count_q[bank] == 2'd1 && queue_pop[bank])))
          || (queue_pop[bank] && queue_count_q[bank] == 2'd2);
    end
  end

  // Each slot has its own clock gate, so the payload flops need no hold
  // multiplexer. The admission port never writes in the cycle of a push, so
  // one input serves every slot.
  queue_entry_t queue_input;

  assign queue_input = txq_bke_push_valid ? push_entry : adm_entry;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_queue
    for (genvar slot = 0; slot < BQ_DEPTH; slot++) begin : g_slot
      logic slot_write;
      logic slot_clk;

      assign slot_write = queue_write[bank]
          && (queue_head_q[bank] ^ queue_count_q[bank][0]) == 1'(slot);

      lbn_clock_gate u_slot_gate (
          .clk      (clk),
          .enable   (slot_write),
          .gated_clk(slot_clk)
      );

      queue_entry_t entry_q;

      always_ff @(posedge slot_clk) begin
        entry_q <= queue_input;
      end

      assign queue_entry[bank][slot] = entry_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_head_q  <= '0;
      queue_count_q <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (queue_pop[bank]) queue_head_q[bank] <= !queue_head_q[bank];
        queue_count_q[bank] <= queue_count_next[bank];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_ready_q <= 1'b0;
    end else begin
      engine_ready_q <= 1'b1;
    end
  end

  // A bank is open from its ACT until it is closed. Its rest after a close is
  // the timing engine's.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_open_q <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (act_grant[bank]) bank_open_q[bank] <= 1'b1;
        else if (pre_grant[bank] || prea_grant || ap_grant[bank]) bank_open_q[bank] <= 1'b0;
      end
    end
  end

  // The head hits the open row after its own ACT. A new head hits when it
  // shares the row of the line just issued, or, pushed into an empty queue,
  // the row of the last line issued.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_hit_q <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (act_grant[bank]) begin
          head_hit_q[bank] <= 1'b1;
        end else if (pre_grant[bank] || (prea_grant && bank_open[bank]) || ap_grant[bank]) begin
          head_hit_q[bank] <= 1'b0;
        end else if (queue_pop[bank]) begin
          head_hit_q[bank] <= has_second[bank] ? second[bank].same_row
              : push_hit[bank] && push_same_row;
        end else if (queue_write[bank] && !has_head[bank]) begin
          head_hit_q[bank] <= bank_open[bank] && push_same_row;
        end
      end
    end
  end

  // read-modify-write phases
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_read_done_q  <= '0;
      rmw_merge_done_q <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (queue_pop[bank]) begin
          rmw_read_done_q[bank]  <= 1'b0;
          rmw_merge_done_q[bank] <= 1'b0;
        end else begin
          if (line_grant[bank]) rmw_read_done_q[bank] <= 1'b1;
          if (dp_bke_rmw_done_valid && dp_bke_rmw_done_bank == bank_t'(bank)) begin
            rmw_merge_done_q[bank] <= 1'b1;
          end
        end
      end
    end
  end

  // datapath starts, in the cycle of the line's first column command
  logic line_any;
  logic line_read;
  bank_t line_bank;
  queue_entry_t line_entry;

  always_comb begin
    line_any   = |line_grant;
    line_bank  = encode(line_grant);
    line_entry = '0;
    line_read  = 1'b0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (line_grant[bank]) begin
        line_entry = line_entry | head[bank];
        line_read  = line_read | read_phase[bank];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bke_dp_rd_start_valid <= 1'b0;
      bke_dp_wr_start_valid <= 1'b0;
      bke_crg_rd_line <= 1'b0;
      bke_crg_wr_line <= 1'b0;
    end else begin
      bke_dp_rd_start_valid <= line_any && line_read;
      bke_dp_wr_start_valid <= line_any && !line_read;
      bke_crg_rd_line <= line_any && line_read;
      bke_crg_wr_line <= line_any && !line_read;
    end
  end

  // the payload is read only with its valid, so it loads every cycle
  txn_kind_e line_kind;

  assign line_kind = entry_kind(line_entry.read, line_entry.info[WB_IDX_W+:2]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bke_dp_rd_start <= '0;
      bke_dp_wr_start_line <= '0;
      bke_dp_wr_start_zero <= 1'b0;
    end else begin
      bke_dp_rd_start <= '0;
      bke_dp_rd_start.kind <= line_kind;
      bke_dp_rd_start.start_p1 <= line_slot;
      bke_dp_rd_start.addr <= '{row: line_entry.row, bank: line_bank, col: line_entry.col};
      if (line_entry.read) begin
        {bke_dp_rd_start.tag, bke_dp_rd_start.link_valid, bke_dp_rd_start.link_idx} <=
            line_entry.info;
      end else begin
        bke_dp_rd_start.wr_line <= wbidx_t'(line_entry.info);
      end
      bke_dp_wr_start_line <= wbidx_t'(line_entry.info);
      bke_dp_wr_start_zero <= line_kind == TXN_FILL;
    end
  end

  // reports, registered with the dfi command
  logic [NUM_BANKS-1:0] close_event;
  logic [NUM_BANKS-1:0] refpb_grant;
  logic [NUM_BANKS-1:0] rfm_grant;
  logic idle_next;

  always_comb begin
    idle_next = !col_busy && !(|bank_open) && !txq_bke_push_valid && !adm_fire;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      close_event[bank] = pre_grant[bank] || (prea_grant && bank_open[bank]) || ap_grant[bank]
          || ref_grant[bank] || refab_grant;
      idle_next = idle_next && queue_count_q[bank] == '0;
    end
    refpb_grant = ref_grant & ~rfm_request;
    rfm_grant   = ref_grant & rfm_request;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bke_txq_tail_clear <= '0;
      bke_mnt_refpb_done <= 1'b0;
      bke_mnt_refpb_bank <= '0;
      bke_mnt_rfm_done <= 1'b0;
      bke_mnt_rfm_bank <= '0;
      bke_mnt_refab_done <= 1'b0;
      bke_mnt_act <= 1'b0;
      bke_mnt_act_bank <= '0;
      bke_crg_act <= 1'b0;
      bke_mnt_idle <= 1'b0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        bke_txq_tail_clear[bank] <= close_event[bank] && queue_count_next[bank] == '0;
      end
      bke_mnt_refpb_done <= |refpb_grant;
      bke_mnt_refpb_bank <= encode(refpb_grant);
      bke_mnt_rfm_done <= |rfm_grant;
      bke_mnt_rfm_bank <= encode(rfm_grant);
      bke_mnt_refab_done <= refab_grant;
      bke_mnt_act <= |act_grant;
      bke_mnt_act_bank <= encode(act_grant);
      bke_crg_act <= |act_grant;
      bke_mnt_idle <= idle_next;
    end
  end

  // queue status
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bke_txq_bank_empty[bank]  = queue_count_q[bank] == '0;
      bke_txq_bank_full[bank]   = queue_count_q[bank] == count_t'(BQ_DEPTH);
      bke_mnt_bank_qempty[bank] = queue_count_q[bank] == '0;
    end
  end

  assign bke_mnt_bank_open  = bank_open;
  // The block toward the queues is taken from the request flops to keep it
  // off the queues' grant path. A line granted in the cycle a stop rises is
  // pushed and waits, because the stop itself reaches the ACT pick at once.
  assign bke_txq_bank_block = ref_urgent_q | rfm_req_q | {NUM_BANKS{refab_req_q}};

endmodule
