module tb;
  import lbn_pkg::*;

  // the build without refresh management ignores RFM requests
`ifdef TB_NO_RFM
  localparam bit RfmEn = 1'b0;
`else
  localparam bit RfmEn = 1'b1;
`endif

  // cycles without a line start while lines are queued
  localparam int StallLimit = 20000;

  logic clk;
  logic rst_n;
  timing_t timing;
  ctrl_cfg_t cfg;
  logic tset_load;

  logic push_valid;
  bq_entry_t push;
  logic [NUM_BANKS-1:0] pend_hit;
  logic [NUM_BANKS-1:0] pend_miss;
  logic [NUM_BANKS-1:0] bank_empty;
  logic [NUM_BANKS-1:0] bank_full;
  logic [NUM_BANKS-1:0] tail_clear;
  logic [NUM_BANKS-1:0] bank_block;
  row_cmd_t row_p0;
  row_cmd_t row_p1;
  col_cmd_t col_p0;
  col_cmd_t col_p1;
  logic wr_start_valid;
  wbidx_t wr_start_line;
  logic wr_start_zero;
  logic rd_start_valid;
  rd_issue_t rd_start;
  logic rmw_done_valid;
  bank_t rmw_done_bank;
  logic rd_block;
  logic adm_valid;
  logic adm_ready;
  bq_entry_t adm;
  logic cmd_valid;
  logic cmd_ready;
  mnt_cmd_t cmd;
  logic [NUM_BANKS-1:0] ref_req;
  logic [NUM_BANKS-1:0] ref_urgent;
  logic [NUM_BANKS-1:0] rfm_req;
  logic refab_req;
  logic close_all;
  logic hold;
  logic refpb_done;
  bank_t refpb_bank;
  logic refab_done;
  logic rfm_done;
  bank_t rfm_bank;
  logic act_report;
  bank_t act_bank;
  logic engine_idle;
  logic [NUM_BANKS-1:0] bank_qempty;
  logic [NUM_BANKS-1:0] bank_open;
  logic crg_act;
  logic crg_rd_line;
  logic crg_wr_line;

  initial clk = 1'b0;
  always #1ns clk = ~clk;

  lbn_bank_engine #(
      .RFM_EN(RfmEn)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .grp_chn_timing       (timing),
      .grp_chn_cfg          (cfg),
      .grp_chn_tset_load    (tset_load),
      .txq_bke_push_valid   (push_valid),
      .txq_bke_push         (push),
      .txq_bke_pend_hit     (pend_hit),
      .txq_bke_pend_miss    (pend_miss),
      .bke_txq_bank_empty   (bank_empty),
      .bke_txq_bank_full    (bank_full),
      .bke_txq_tail_clear   (tail_clear),
      .bke_txq_bank_block   (bank_block),
      .dfi_row_cmd_p0       (row_p0),
      .dfi_row_cmd_p1       (row_p1),
      .dfi_col_cmd_p0       (col_p0),
      .dfi_col_cmd_p1       (col_p1),
      .bke_dp_wr_start_valid(wr_start_valid),
      .bke_dp_wr_start_line (wr_start_line),
      .bke_dp_wr_start_zero (wr_start_zero),
      .bke_dp_rd_start_valid(rd_start_valid),
      .bke_dp_rd_start      (rd_start),
      .dp_bke_rmw_done_valid(rmw_done_valid),
      .dp_bke_rmw_done_bank (rmw_done_bank),
      .dp_bke_rd_block      (rd_block),
      .mnt_bke_adm_valid    (adm_valid),
      .bke_mnt_adm_ready    (adm_ready),
      .mnt_bke_adm          (adm),
      .mnt_bke_cmd_valid    (cmd_valid),
      .bke_mnt_cmd_ready    (cmd_ready),
      .mnt_bke_cmd          (cmd),
      .mnt_bke_ref_req      (ref_req),
      .mnt_bke_ref_urgent   (ref_urgent),
      .mnt_bke_rfm_req      (rfm_req),
      .mnt_bke_refab_req    (refab_req),
      .mnt_bke_close_all    (close_all),
      .mnt_bke_hold         (hold),
      .bke_mnt_refpb_done   (refpb_done),
      .bke_mnt_refpb_bank   (refpb_bank),
      .bke_mnt_refab_done   (refab_done),
      .bke_mnt_rfm_done     (rfm_done),
      .bke_mnt_rfm_bank     (rfm_bank),
      .bke_mnt_act          (act_report),
      .bke_mnt_act_bank     (act_bank),
      .bke_mnt_idle         (engine_idle),
      .bke_mnt_bank_qempty  (bank_qempty),
      .bke_mnt_bank_open    (bank_open),
      .bke_crg_act          (crg_act),
      .bke_crg_rd_line      (crg_rd_line),
      .bke_crg_wr_line      (crg_wr_line)
  );

  dfi_timing_check u_check (
      .clk      (clk),
      .rst_n    (rst_n),
      .timing   (timing),
      .tset_load(tset_load),
      .row_p0   (row_p0),
      .row_p1   (row_p1),
      .col_p0   (col_p0),
      .col_p1   (col_p1)
  );

  // test controls
  int unsigned seed;
  bit traffic_en;
  bit adm_en;
  bit maint_en;
  bit rd_block_en;
  bit ap_hint_en;
  int push_percent;
  int write_percent;
  int rmw_percent;
  int rows_per_bank;
  int adm_percent;
  int ref_rate;
  int urgent_rate;
  int rfm_rate;
  int refab_rate;
  int hold_rate;
  int hold_left;
  int critical_percent;

  int errors;
  int pushes;
  int lines;
  int rmw_lines;
  int ap_lines;
  int bypass_acts;
  int p0_read_starts;
  int p1_read_starts;
  int write_lines;
  int read_lines;
  longint tb_cycle;

  bq_entry_t forced_q[$];
  mnt_cmd_t cmd_q[$];

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR tb, cycle %0d: %s", tb_cycle, message);
  endtask

  function automatic bq_entry_t new_entry(input int bank, input bit from_queues);
    bq_entry_t entry;
    int pick;
    entry = '0;
    entry.addr.bank = bank_t'(bank);
    entry.addr.row = ($urandom_range(0, 19) == 0) ? row_t'($urandom) :
        row_t'($urandom_range(0, rows_per_bank - 1));
    entry.addr.col = lcol_t'($urandom);
    entry.tag = tag_t'($urandom);
    entry.wr_line = wbidx_t'($urandom);
    entry.link_valid = 1'($urandom);
    entry.link_idx = wbidx_t'($urandom);
    pick = $urandom_range(0, 99);
    if (from_queues) begin
      if (pick < rmw_percent) entry.kind = TXN_RMW;
      else if (pick < rmw_percent + write_percent) entry.kind = TXN_WRITE;
      else entry.kind = TXN_READ;
    end else begin
      entry.kind = (pick < 50) ? TXN_SCRUB : TXN_FILL;
    end
    entry.critical = from_queues && $urandom_range(0, 99) < critical_percent;
    return entry;
  endfunction

  // stimulus
  bit grant_valid;
  bq_entry_t grant_entry;
  bit adm_fired;
  bit cmd_fired;
  logic [NUM_BANKS-1:0] refpb_seen;
  logic [NUM_BANKS-1:0] rfm_seen;
  bit refab_seen;
  int rmw_countdown[NUM_BANKS];
  int rd_block_left;

  task automatic idle_inputs();
    push_valid = 1'b0;
    push = '0;
    pend_hit = '0;
    pend_miss = '0;
    rmw_done_valid = 1'b0;
    rmw_done_bank = '0;
    rd_block = 1'b0;
    adm_valid = 1'b0;
    adm = '0;
    cmd_valid = 1'b0;
    cmd = '0;
    ref_req = '0;
    ref_urgent = '0;
    rfm_req = '0;
    refab_req = 1'b0;
    grant_valid = 1'b0;
    rd_block_left = 0;
    hold_left = 0;
    for (int bank = 0; bank < NUM_BANKS; bank++) rmw_countdown[bank] = -1;
  endtask

  // The transaction queues grant a bank only when it is not full, not
  // blocked and was not granted in the previous cycle, and push one cycle
  // after the grant.
  always @(negedge clk) begin
    if (rst_n) begin
      push_valid = grant_valid;
      push = grant_entry;
      grant_valid = 1'b0;
      if (forced_q.size() > 0 || (traffic_en && $urandom_range(0, 99) < push_percent)) begin
        int bank;
        bank = (forced_q.size() > 0) ? int'(forced_q[0].addr.bank) :
            $urandom_range(0, NUM_BANKS - 1);
        if (!bank_full[bank] && !bank_block[bank]
            && !(push_valid && push.addr.bank == bank_t'(bank))) begin
          grant_valid = 1'b1;
          grant_entry = (forced_q.size() > 0) ? forced_q.pop_front() : new_entry(bank, 1'b1);
          if (grant_entry.kind != TXN_READ) grant_entry.critical = 1'b0;
        end
      end

      pend_hit  = NUM_BANKS'($urandom) & NUM_BANKS'($urandom);
      pend_miss = ap_hint_en ? NUM_BANKS'($urandom) : '0;

      // admission port
      if (adm_fired) adm_valid = 1'b0;
      if (!adm_valid && adm_en && $urandom_range(0, 99) < adm_percent) begin
        adm_valid = 1'b1;
        adm = new_entry($urandom_range(0, NUM_BANKS - 1), 1'b0);
      end

      // maintenance requests, withdrawn in the cycle after their report
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (refpb_seen[bank]) begin
          ref_req[bank] = 1'b0;
          ref_urgent[bank] = 1'b0;
        end
        if (rfm_seen[bank] || (!RfmEn && $urandom_range(0, 99) == 0)) rfm_req[bank] = 1'b0;
        if (maint_en) begin
          if (!ref_req[bank] && $urandom_range(0, 9999) < ref_rate) ref_req[bank] = 1'b1;
          if (!ref_urgent[bank] && $urandom_range(0, 99999) < urgent_rate) ref_urgent[bank] = 1'b1;
          if (!rfm_req[bank] && $urandom_range(0, 99999) < rfm_rate) rfm_req[bank] = 1'b1;
        end
      end
      if (refab_seen) refab_req = 1'b0;

      // short hold windows while traffic runs
      if (hold_left > 0) begin
        hold_left--;
        if (hold_left == 0) hold = 1'b0;
      end else if (maint_en && !hold && $urandom_range(0, 99999) < hold_rate) begin
        hold = 1'b1;
        hold_left = $urandom_range(1, 40);
      end
      if (maint_en && !refab_req && $urandom_range(0, 99999) < refab_rate) refab_req = 1'b1;

      // merge completions of read-modify-write lines
      rmw_done_valid = 1'b0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (rmw_countdown[bank] > 0) rmw_countdown[bank]--;
        if (rmw_countdown[bank] == 0 && !rmw_done_valid) begin
          rmw_done_valid = 1'b1;
          rmw_done_bank = bank_t'(bank);
          rmw_countdown[bank] = -1;
        end
      end

      // read fault windows
      if (rd_block_left > 0) begin
        rd_block_left--;
        rd_block = rd_block_left > 0;
      end else if (rd_block_en && $urandom_range(0, 999) < 2) begin
        rd_block_left = $urandom_range(5, 30);
        rd_block = 1'b1;
      end

      // maintenance command port
      if (cmd_fired) void'(cmd_q.pop_front());
      cmd_valid = cmd_q.size() > 0;
      cmd = (cmd_q.size() > 0) ? cmd_q[0] : '0;
    end
  end

  // scoreboard
  bq_entry_t model_q[NUM_BANKS][$];
  bit rmw_read_issued[NUM_BANKS];
  bit rmw_done_sent[NUM_BANKS];
  bit sb_open[NUM_BANKS];
  row_t sb_row[NUM_BANKS];
  int line_left;
  longint last_act_cycle[NUM_BANKS];
  int last_act_slot[NUM_BANKS];
  longint push_cycle[NUM_BANKS];
  longint line_start_cycle[NUM_BANKS];
  int stall_cycles;
  bit open_before[NUM_BANKS];
  logic hold_before;
  logic rd_block_before;
  logic [NUM_BANKS-1:0] act_stop_before;
  logic [NUM_BANKS-1:0] block_before;
  longint first_rd_cycle[NUM_BANKS];
  int first_rd_slot[NUM_BANKS];

  function automatic bit is_read_phase(input int bank);
    txn_kind_e kind;
    kind = model_q[bank][0].kind;
    return kind == TXN_READ || kind == TXN_SCRUB || (kind == TXN_RMW && !rmw_read_issued[bank]);
  endfunction

  task automatic clear_model();
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      model_q[bank].delete();
      rmw_read_issued[bank] = 1'b0;
      rmw_done_sent[bank] = 1'b0;
      sb_open[bank] = 1'b0;
      last_act_cycle[bank] = -1;
      push_cycle[bank] = -1;
      line_start_cycle[bank] = -1;
      first_rd_cycle[bank] = -1;
    end
    line_left = 0;
  endtask

  // A read start carries the tag and link of a read and the write-buffer line
  // of an RMW, and fields a kind does not use are zero. Its start slot is the
  // slot of the first RD seen on the column bus.
  function automatic rd_issue_t expected_read_start(input bq_entry_t entry, input int slot);
    rd_issue_t start;
    start = '0;
    start.kind = entry.kind;
    start.start_p1 = slot == 1;
    start.addr = entry.addr;
    if (entry.kind == TXN_READ) begin
      start.tag = entry.tag;
      start.link_valid = entry.link_valid;
      start.link_idx = entry.link_idx;
    end
    if (entry.kind == TXN_RMW) start.wr_line = entry.wr_line;
    return start;
  endfunction

  task automatic observe_line(input col_cmd_t command, input int slot);
    int bank;
    bit write;
    bq_entry_t expected;
    bank  = int'(command.bank);
    write = command.op == COL_WR || command.op == COL_WRA;
    lines++;
    if (write) write_lines++;
    else read_lines++;
    if (model_q[bank].size() == 0) begin
      fail($sformatf("line on bank %0d with nothing queued", bank));
      return;
    end
    expected = model_q[bank][0];
    if (write == is_read_phase(bank)) begin
      fail($sformatf(
           "bank %0d line is %s, expected %s of %s",
           bank,
           write ? "WR" : "RD",
           is_read_phase(
               bank
           ) ? "RD" : "WR",
           expected.kind.name()
           ));
    end
    if (expected.kind == TXN_RMW && write && !rmw_done_sent[bank])
      fail("RMW write phase before its merge");
    if (command.col[3:2] != expected.addr.col)
      fail($sformatf("bank %0d line column mismatch", bank));
    if (!sb_open[bank] || sb_row[bank] != expected.addr.row) begin
      fail($sformatf(
           "bank %0d line for row %0h, open row %0h (open %0b)",
           bank,
           expected.addr.row,
           sb_row[bank],
           sb_open[bank]
           ));
    end
    if (first_rd_cycle[bank] < 0) begin
      first_rd_cycle[bank] = tb_cycle;
      first_rd_slot[bank]  = slot;
    end

    // datapath start in the same cycle
    if (!write) begin
      if (!rd_start_valid) fail("no read start with the first RD");
      else if (rd_start != expected_read_start(expected, slot)) begin
        fail($sformatf("read start payload mismatch on bank %0d", bank));
      end
      if (rd_start_valid && rd_start.start_p1) p1_read_starts++;
      if (rd_start_valid && !rd_start.start_p1) p0_read_starts++;
      if (wr_start_valid) fail("write start with a read line");
      if (!crg_rd_line || crg_wr_line) fail("line counter events wrong for a read line");
    end else begin
      if (!wr_start_valid) fail("no write start with the first WR");
      else if (wr_start_line != (expected.kind == TXN_FILL ? wbidx_t'(0) : expected.wr_line)
               || wr_start_zero != (expected.kind == TXN_FILL)) begin
        fail($sformatf("write start payload mismatch on bank %0d", bank));
      end
      if (rd_start_valid) fail("read start with a write line");
      if (!crg_wr_line || crg_rd_line) fail("line counter events wrong for a write line");
    end

    if (expected.kind == TXN_RMW && !rmw_read_issued[bank]) begin
      rmw_read_issued[bank] = 1'b1;
      rmw_countdown[bank]   = $urandom_range(4, 40);
    end else begin
      if (expected.kind == TXN_RMW) rmw_lines++;
      void'(model_q[bank].pop_front());
      rmw_read_issued[bank] = 1'b0;
      rmw_done_sent[bank]   = 1'b0;
    end
  endtask

  task automatic observe_row(input row_cmd_t command, input int slot);
    int bank;
    bank = int'(command.bank);
    case (command.op)
      ROW_ACT: begin
        sb_open[bank] = 1'b1;
        sb_row[bank] = command.row;
        last_act_cycle[bank] = tb_cycle;
        last_act_slot[bank] = slot;
        first_rd_cycle[bank] = -1;
      end
      ROW_PRE:  sb_open[bank] = 1'b0;
      ROW_PREA: for (int other = 0; other < NUM_BANKS; other++) sb_open[other] = 1'b0;
      default:  ;
    endcase
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_model();
      adm_fired = 1'b0;
      cmd_fired = 1'b0;
      refpb_seen = '0;
      rfm_seen = '0;
      refab_seen = 1'b0;
      hold_before = 1'b0;
      rd_block_before = 1'b0;
      act_stop_before = '0;
      block_before = '0;
    end else begin
      int acts;
      int refpbs;
      int rfms;
      int refabs;
      bit line_started;
      row_cmd_t rows[2];
      col_cmd_t cols[2];
      rows[0] = row_p0;
      rows[1] = row_p1;
      cols[0] = col_p0;
      cols[1] = col_p1;

      for (int bank = 0; bank < NUM_BANKS; bank++) open_before[bank] = sb_open[bank];

      // row bus
      acts = 0;
      refpbs = 0;
      rfms = 0;
      refabs = 0;
      refpb_seen = '0;
      rfm_seen = '0;
      refab_seen = 1'b0;
      for (int slot = 0; slot < 2; slot++) begin
        observe_row(rows[slot], slot);
        case (rows[slot].op)
          ROW_ACT: begin
            acts++;
            if (!act_report || act_bank != rows[slot].bank) fail("ACT not reported");
          end
          ROW_REFPB: begin
            refpbs++;
            refpb_seen[rows[slot].bank] = 1'b1;
            if (!refpb_done || refpb_bank != rows[slot].bank) fail("REFpb not reported");
          end
          ROW_RFMPB: begin
            rfms++;
            if (!RfmEn) fail("RFMpb in a build without refresh management");
            rfm_seen[rows[slot].bank] = 1'b1;
            if (!rfm_done || rfm_bank != rows[slot].bank) fail("RFMpb not reported");
          end
          ROW_REFAB: begin
            refabs++;
            refab_seen = 1'b1;
          end
          default: ;
        endcase
      end
      if (acts > 1) fail("two ACTs in one cycle");

      // hold, a read fault and refresh stops act in the cycle they rise
      for (int slot = 0; slot < 2; slot++) begin
        if (hold_before
            && !(rows[slot].op inside {ROW_NOP, ROW_MRW, ROW_PDE, ROW_PDX, ROW_SRE, ROW_SRX})) begin
          fail($sformatf("%s under hold", rows[slot].op.name()));
        end
        if (rows[slot].op == ROW_ACT && act_stop_before[rows[slot].bank]) begin
          fail($sformatf("ACT to bank %0d after its stop", rows[slot].bank));
        end
      end
      if (line_left == 0 && cols[0].op != COL_NOP && hold_before) fail("line started under hold");
      if (line_left <= 1 && cols[1].op != COL_NOP && cols[1].col[1:0] == 2'd0 && hold_before) begin
        fail("line started under hold");
      end
      for (int slot = 0; slot < 2; slot++) begin
        if (cols[slot].op == COL_RD && cols[slot].col[1:0] == 2'd0 && rd_block_before
            && line_left <= slot) begin
          fail("read line started during a read block");
        end
      end
      if ((acts == 0 && act_report) || crg_act != (acts > 0)) fail("ACT report without an ACT");
      if (refpbs == 0 && refpb_done) fail("REFpb report without a REFpb");
      if (rfms == 0 && rfm_done) fail("RFMpb report without an RFMpb");
      if (refab_done != (refabs > 0)) fail("REFab report mismatch");

      // column bus
      line_started = 1'b0;
      for (int slot = 0; slot < 2; slot++) begin
        if (cols[slot].op != COL_NOP) begin
          if (line_left == 0) begin
            line_started = 1'b1;
            line_start_cycle[cols[slot].bank] = tb_cycle;
            observe_line(cols[slot], slot);
            line_left = 4;
          end
          line_left--;
          if (cols[slot].op == COL_RDA || cols[slot].op == COL_WRA) begin
            sb_open[cols[slot].bank] = 1'b0;
            ap_lines++;
          end
        end
      end
      // A scheduler that starts no line while lines are queued ends the run
      // here, so a hang costs one watchdog rather than a drain timeout in
      // every later phase.
      if (line_started || model_empty()) begin
        stall_cycles = 0;
      end else if (++stall_cycles > StallLimit) begin
        $fatal(1, "FAIL: no line started in %0d cycles with lines queued, cycle %0d", StallLimit,
               tb_cycle);
      end

      if (!line_started && (rd_start_valid || wr_start_valid || crg_rd_line || crg_wr_line)) begin
        fail("datapath start without a line");
      end

      // tail clear: every close of a bank with an empty queue, in the cycle of
      // the row command, or one cycle after the first atom of an
      // auto-precharge line
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        bit closed_now;
        closed_now = 1'b0;
        for (int slot = 0; slot < 2; slot++) begin
          if (rows[slot].bank == bank_t'(bank)
              && rows[slot].op inside {ROW_PRE, ROW_REFPB, ROW_RFMPB}) begin
            closed_now = 1'b1;
          end
          if (rows[slot].op == ROW_REFAB || (rows[slot].op == ROW_PREA && open_before[bank]))
            closed_now = 1'b1;
        end
        if (closed_now && tail_clear[bank] != (model_q[bank].size() == 0)) begin
          fail($sformatf(
               "tail clear of bank %0d is %0b with %0d queued",
               bank,
               tail_clear[bank],
               model_q[bank].size()
               ));
        end
        if (!closed_now && tail_clear[bank] && line_start_cycle[bank] != tb_cycle - 1) begin
          fail($sformatf("tail clear of bank %0d without a close", bank));
        end
      end

      // bank queue status, which includes pushes up to the previous cycle
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        bit model_empty_bank;
        model_empty_bank = model_q[bank].size() == 0;
        if (bank_empty[bank] != model_empty_bank || bank_qempty[bank] != model_empty_bank
            || bank_full[bank] != (model_q[bank].size() == BQ_DEPTH)) begin
          fail($sformatf("bank %0d queue flags wrong, %0d entries", bank, model_q[bank].size()));
        end
        if (tail_clear[bank] && model_q[bank].size() != 0) fail("tail clear with a queued line");
        if (!sb_open[bank] && bank_open[bank])
          fail($sformatf("bank %0d reported open while closed", bank));
        if (bank_block[bank] != block_before[bank]) fail("bank block wrong");
      end
      if (engine_idle) begin
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          if (model_q[bank].size() != 0 || sb_open[bank]) fail("idle reported with work left");
        end
        if (line_left != 0) fail("idle reported with a line in flight");
      end

      // pushes of this cycle
      adm_fired = adm_valid && adm_ready;
      if (adm_fired) begin
        if (model_q[adm.addr.bank].size() != 0) fail("admission into a queue that was not empty");
        if (push_valid && push.addr.bank == adm.addr.bank)
          fail("admission in the cycle of a push to its bank");
        model_q[adm.addr.bank].push_back(adm);
        pushes++;
      end
      if (push_valid) begin
        model_q[push.addr.bank].push_back(push);
        push_cycle[push.addr.bank] = tb_cycle;
        pushes++;
        if (model_q[push.addr.bank].size() > BQ_DEPTH) fail("bank queue overflow");
      end
      if (rmw_done_valid) rmw_done_sent[rmw_done_bank] = 1'b1;
      hold_before = hold;
      rd_block_before = rd_block;
      act_stop_before = ref_urgent | (RfmEn ? rfm_req : '0) | {NUM_BANKS{refab_req || hold}};
      block_before = ref_urgent | (RfmEn ? rfm_req : '0) | {NUM_BANKS{refab_req}};
      cmd_fired = cmd_valid && cmd_ready;
    end
    tb_cycle++;
  end

  // phases
  task automatic run(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  function automatic bit model_empty();
    for (int bank = 0; bank < NUM_BANKS; bank++) if (model_q[bank].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  task automatic wait_until_idle(input string what);
    int waited;
    waited = 0;
    while (!(engine_idle && model_empty() && forced_q.size() == 0 && !grant_valid && !push_valid
             && !adm_valid && ref_req == '0 && ref_urgent == '0 && (rfm_req == '0 || !RfmEn)
             && !refab_req && cmd_q.size() == 0)) begin
      @(posedge clk);
      waited++;
      if (waited > 40000) begin
        fail($sformatf("no progress while draining (%s)", what));
        return;
      end
    end
  endtask

  task automatic quiesce(input string what);
    traffic_en = 1'b0;
    adm_en = 1'b0;
    maint_en = 1'b0;
    rd_block_en = 1'b0;
    @(negedge clk);
    close_all = 1'b1;
    wait_until_idle(what);
    run(4);
  endtask

  task automatic resume_traffic();
    @(negedge clk);
    close_all = 1'b0;
    hold = 1'b0;
    traffic_en = 1'b1;
    adm_en = 1'b1;
    maint_en = 1'b1;
    rd_block_en = 1'b1;
  endtask

  task automatic send_command(input row_op_e op, input row_t arg);
    mnt_cmd_t command;
    command = '0;
    command.op = op;
    command.arg = arg;
    cmd_q.push_back(command);
  endtask

  task automatic wait_commands();
    int waited;
    waited = 0;
    while (cmd_q.size() != 0 || cmd_valid) begin
      @(posedge clk);
      waited++;
      if (waited > 5000) begin
        fail("maintenance command never accepted");
        return;
      end
    end
  endtask

  task automatic load_timing(input timing_t next_set);
    @(negedge clk);
    timing = next_set;
    tset_load = 1'b1;
    @(negedge clk);
    tset_load = 1'b0;
  endtask

  function automatic timing_t random_timing();
    timing_t set;
    set = TIMING_DEFAULT;
    set.t_rcd_rd = 8'($urandom_range(4, 18));
    set.t_rcd_wr = 8'($urandom_range(2, 10));
    set.t_rtp = 8'($urandom_range(2, 8));
    // a read line fits in tRAS and tRC exceeds tRAS + tRP, so that both bind
    set.t_ras = set.t_rcd_rd + 8'd3 + set.t_rtp + 8'($urandom_range(0, 8));
    set.t_rp = 8'($urandom_range(4, 18));
    set.t_rc = set.t_ras + set.t_rp + 8'($urandom_range(1, 8));
    set.t_rrd = 8'($urandom_range(1, 4));
    set.t_faw = set.t_rrd * 8'd4 + 8'($urandom_range(1, 10));
    set.t_ccd = 8'd1;
    set.t_rl = 8'($urandom_range(8, 20));
    set.t_wl = 8'($urandom_range(3, int'(set.t_rl)));
    set.t_wtr = 8'($urandom_range(1, 6));
    set.t_wr = 8'($urandom_range(4, 20));
    set.t_rtrs = 8'($urandom_range(0, 3));
    set.t_rrefd = 8'($urandom_range(2, 10));
    set.t_mrd = 8'($urandom_range(2, 12));
    set.t_xp = 8'($urandom_range(2, 12));
    set.t_rfc_pb = 10'($urandom_range(20, 90));
    set.t_rfc_ab = 10'($urandom_range(30, 140));
    set.t_rfm_pb = 10'($urandom_range(20, 90));
    set.t_xs = 10'($urandom_range(20, 140));
    return set;
  endfunction

  function automatic timing_t larger_timing(input timing_t base);
    timing_t set;
    set = base;
    set.t_rcd_rd += 8'($urandom_range(1, 6));
    set.t_rcd_wr += 8'($urandom_range(1, 6));
    set.t_ras += 8'($urandom_range(1, 10));
    set.t_rp += 8'($urandom_range(3, 10));
    set.t_rc = set.t_ras + set.t_rp + 8'($urandom_range(1, 8));
    if (set.t_rc <= base.t_rc) set.t_rc = base.t_rc + 8'd1;
    set.t_rrd += 8'($urandom_range(1, 2));
    set.t_faw = set.t_rrd * 8'd4 + 8'($urandom_range(1, 10));
    if (set.t_faw <= base.t_faw) set.t_faw = base.t_faw + 8'd1;
    set.t_wtr += 8'($urandom_range(1, 3));
    set.t_rtp += 8'($urandom_range(1, 3));
    set.t_wr += 8'($urandom_range(1, 6));
    set.t_rrefd += 8'($urandom_range(1, 4));
    set.t_mrd += 8'($urandom_range(1, 4));
    set.t_xp += 8'($urandom_range(1, 4));
    set.t_rfc_pb += 10'($urandom_range(10, 40));
    set.t_rfc_ab += 10'($urandom_range(10, 40));
    set.t_rfm_pb += 10'($urandom_range(10, 40));
    set.t_xs += 10'($urandom_range(10, 40));
    return set;
  endfunction

  // unloaded read: pushed in cycle t, ACT in p0 of t + 1, first RD tRCD later
  task automatic unloaded_read(input int bank);
    bq_entry_t entry;
    longint expected_rd;
    longint rd_slot;
    entry = new_entry(bank, 1'b1);
    entry.kind = TXN_READ;
    forced_q.push_back(entry);
    run(60);
    if (last_act_cycle[bank] != push_cycle[bank] + 1 || last_act_slot[bank] != 0) begin
      fail($sformatf(
           "unloaded ACT in cycle %0d slot %0d, push in cycle %0d",
           last_act_cycle[bank],
           last_act_slot[bank],
           push_cycle[bank]
           ));
    end
    expected_rd = 2 * (push_cycle[bank] + 1) + longint'(timing.t_rcd_rd);
    rd_slot = 2 * first_rd_cycle[bank] + longint'(first_rd_slot[bank]);
    if (first_rd_cycle[bank] < 0 || rd_slot != expected_rd) begin
      fail($sformatf("unloaded first RD at slot %0d, expected %0d", rd_slot, expected_rd));
    end
  endtask

  // a timing-set load right after a PRE and a REFpb, with lines waiting for both banks
  task automatic dr11_case(input int pre_bank, input int ref_bank);
    bq_entry_t entry;
    timing_t next_set;
    bit pre_seen;
    bit ref_seen;
    int waited;
    @(negedge clk);
    close_all = 1'b0;
    ap_hint_en = 1'b0;
    entry = new_entry(pre_bank, 1'b1);
    entry.kind = TXN_READ;
    forced_q.push_back(entry);
    run(int'(timing.t_rc) + 60);
    if (!sb_open[pre_bank]) fail("dr11 setup: bank not left open");
    @(negedge clk);
    close_all = 1'b1;
    ref_req[ref_bank] = 1'b1;
    pre_seen = 1'b0;
    ref_seen = 1'b0;
    waited = 0;
    while (!(pre_seen && ref_seen) && waited < 1000) begin
      @(posedge clk);
      waited++;
      if (row_p0.op == ROW_PRE && row_p0.bank == bank_t'(pre_bank)) pre_seen = 1'b1;
      if (row_p1.op == ROW_PRE && row_p1.bank == bank_t'(pre_bank)) pre_seen = 1'b1;
      if (row_p0.op == ROW_REFPB && row_p0.bank == bank_t'(ref_bank)) ref_seen = 1'b1;
      if (row_p1.op == ROW_REFPB && row_p1.bank == bank_t'(ref_bank)) ref_seen = 1'b1;
    end
    if (!(pre_seen && ref_seen)) fail("dr11 setup: PRE and REFpb not seen");
    next_set = larger_timing(timing);
    @(negedge clk);
    close_all = 1'b0;
    timing = next_set;
    tset_load = 1'b1;
    entry = new_entry(pre_bank, 1'b1);
    entry.kind = TXN_READ;
    forced_q.push_back(entry);
    entry = new_entry(ref_bank, 1'b1);
    entry.kind = TXN_WRITE;
    forced_q.push_back(entry);
    @(negedge clk);
    tset_load  = 1'b0;
    ap_hint_en = 1'b1;
    run(400);
  endtask

  // maintenance port: MRW burst, power-down and self-refresh with lines waiting
  task automatic maintenance_case();
    quiesce("before mode-register writes");
    @(negedge clk);
    hold = 1'b1;
    for (int index = 0; index < 5; index++)
      send_command(ROW_MRW, row_t'({8'(index + 1), 8'(index)}));
    wait_commands();

    send_command(ROW_PDE, '0);
    wait_commands();
    for (int bank = 0; bank < NUM_BANKS; bank++) forced_q.push_back(new_entry(bank, 1'b1));
    run(60);
    send_command(ROW_PDX, '0);
    while (!(cmd_valid && cmd_ready)) @(posedge clk);
    @(negedge clk);
    hold = 1'b0;
    run(10);

    quiesce("before self-refresh");
    @(negedge clk);
    hold = 1'b1;
    send_command(ROW_SRE, '0);
    wait_commands();
    for (int bank = 0; bank < NUM_BANKS; bank++) forced_q.push_back(new_entry(bank, 1'b1));
    run(80);
    send_command(ROW_SRX, '0);
    while (!(cmd_valid && cmd_ready)) @(posedge clk);
    @(negedge clk);
    hold = 1'b0;
    run(10);

    // all-bank refresh with activates waiting behind it
    traffic_en = 1'b1;
    run(50);
    @(negedge clk);
    refab_req = 1'b1;
    while (!refab_done) @(posedge clk);
    run(200);
    traffic_en = 1'b0;

    // two urgent banks at once, then an RFM with lines waiting
    quiesce("before urgent refresh");
    for (int bank = 0; bank < NUM_BANKS; bank++) forced_q.push_back(new_entry(bank, 1'b1));
    @(negedge clk);
    close_all = 1'b0;
    ref_urgent[2] = 1'b1;
    ref_urgent[5] = 1'b1;
    rfm_req[6] = 1'b1;
    run(400);
  endtask

  // turnaround limits, the extremes more often than the rest
  function automatic logic [4:0] random_turn_max();
    int pick;
    pick = $urandom_range(0, 3);
    case (pick)
      0: return 5'd0;
      1: return 5'd1;
      2: return 5'd31;
      default: return 5'($urandom_range(0, 31));
    endcase
  endfunction

  // run limits, 0, 1 and 15 more often than the rest
  function automatic logic [3:0] random_run_max();
    int pick;
    pick = $urandom_range(0, 3);
    case (pick)
      0: return 4'd0;
      1: return 4'd1;
      2: return 4'd15;
      default: return 4'($urandom_range(0, 15));
    endcase
  endfunction

  task automatic random_classes();
    int pick;
    cfg.qos_en = $urandom_range(0, 3) != 0;
    cfg.qos_run_max = random_run_max();
    pick = $urandom_range(0, 4);
    case (pick)
      0: critical_percent = 0;
      1: critical_percent = 25;
      2: critical_percent = 50;
      3: critical_percent = 90;
      default: critical_percent = 100;
    endcase
  endtask

  // traffic with short windows of priority off and new run limits
  task automatic run_classes(input int cycles);
    int off_left;
    off_left = 0;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      if (off_left > 0) begin
        off_left--;
        if (off_left == 0) cfg.qos_en = 1'b1;
      end else if (cfg.qos_en && $urandom_range(0, 99) == 0) begin
        cfg.qos_en = 1'b0;
        off_left = $urandom_range(1, 4);
      end
      if ($urandom_range(0, 999) < 2) cfg.qos_run_max = random_run_max();
    end
    if (off_left > 0) cfg.qos_en = 1'b1;
  endtask

  task automatic random_phase(input int cycles, input string what);
    resume_traffic();
    cfg.turn_max = random_turn_max();
    random_classes();
    for (int part = 1; part <= 16; part++) begin
      run_classes(cycles / 16);
      if (part == 8) cfg.turn_max = random_turn_max();
      random_classes();
    end
    quiesce(what);
    cfg.turn_max = CTRL_CFG_DEFAULT.turn_max;
    cfg.qos_en = CTRL_CFG_DEFAULT.qos_en;
    cfg.qos_run_max = CTRL_CFG_DEFAULT.qos_run_max;
    critical_percent = 0;
  endtask

  function automatic bq_entry_t open_row_line(input int bank, input txn_kind_e kind,
                                              input bit critical, input row_t row);
    bq_entry_t entry;
    entry = new_entry(bank, 1'b1);
    entry.kind = kind;
    entry.critical = critical;
    entry.addr.row = row;
    return entry;
  endfunction

  task automatic dr50_fail(input string message);
    fail($sformatf("dr50: turn_max %0d, run_max %0d, %s", cfg.turn_max, cfg.qos_run_max, message));
  endtask

  // DR50. Ordinary reads to banks 4 to 7 keep the column bus busy
  // while an ordinary read O (bank 0), a write W (bank 1) and critical reads
  // C1 and C2 (banks 2 and 3) reach their heads in that order, so that all
  // four wait at open rows when the stream ends. Every line must start. C1
  // starts ahead of O, and so does C2 unless the run limit of 1 (RUN_MAX 0
  // or 1) or the turnaround count that C1 takes past W holds it. With a turnaround limit
  // of 1, C2 waits for W.
  task automatic dr50_case(input logic [4:0] turn_max, input logic [3:0] run_max);
    row_t open_row[NUM_BANKS];
    longint setup_end;
    bit all_started;
    @(negedge clk);
    close_all = 1'b0;
    ap_hint_en = 1'b0;
    cfg.page_idle_close = 8'd255;
    cfg.turn_max = turn_max;
    cfg.qos_en = 1'b1;
    cfg.qos_run_max = run_max;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      open_row[bank] = row_t'($urandom);
      forced_q.push_back(open_row_line(bank, TXN_READ, 1'b0, open_row[bank]));
    end
    run(150);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (!sb_open[bank] || model_q[bank].size() != 0) begin
        fail($sformatf("dr50 setup: bank %0d not open and idle", bank));
      end
    end

    @(negedge clk);
    setup_end = tb_cycle;
    for (int bank = 4; bank < NUM_BANKS; bank++) begin
      forced_q.push_back(open_row_line(bank, TXN_READ, 1'b0, open_row[bank]));
    end
    forced_q.push_back(open_row_line(0, TXN_READ, 1'b0, open_row[0]));
    forced_q.push_back(open_row_line(1, TXN_WRITE, 1'b0, open_row[1]));
    forced_q.push_back(open_row_line(2, TXN_READ, 1'b1, open_row[2]));
    forced_q.push_back(open_row_line(3, TXN_READ, 1'b1, open_row[3]));
    all_started = 1'b0;
    for (int waited = 0; waited < 400 && !all_started; waited++) begin
      @(posedge clk);
      all_started = forced_q.size() == 0 && model_empty();
    end
    $display("dr50: turn_max %0d, run_max %0d, lines of O, W, C1, C2 in cycles %0d %0d %0d %0d",
             turn_max, run_max, line_start_cycle[0] - setup_end, line_start_cycle[1] - setup_end,
             line_start_cycle[2] - setup_end, line_start_cycle[3] - setup_end);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (line_start_cycle[bank] <= setup_end) begin
        dr50_fail($sformatf("line of bank %0d never started", bank));
      end
    end
    if (all_started) begin
      if (line_start_cycle[2] > line_start_cycle[0]) dr50_fail("O started before C1");
      if (run_max <= 4'd1 || turn_max <= 5'd1) begin
        if (line_start_cycle[3] < line_start_cycle[0]) dr50_fail("C2 started before O");
      end else if (line_start_cycle[3] > line_start_cycle[0]) begin
        dr50_fail("O started before C2");
      end
      if (turn_max <= 5'd1 && line_start_cycle[3] < line_start_cycle[1]) begin
        dr50_fail("C2 started before W");
      end
    end
    @(negedge clk);
    ap_hint_en = 1'b1;
    quiesce("after dr50");
    cfg.page_idle_close = CTRL_CFG_DEFAULT.page_idle_close;
    cfg.turn_max = CTRL_CFG_DEFAULT.turn_max;
    cfg.qos_run_max = CTRL_CFG_DEFAULT.qos_run_max;
  endtask

  // Lines of one direction stream to banks 2 to 7 at the column-bus rate, so
  // a line of the other direction in bank 0 never meets its turnaround while
  // they last. Once bank 0 is open on its row, the streaming heads older than
  // its head (at most one a bank) and then at most turn_max lines (at least
  // one) may start before it. A younger line of its direction waits in bank
  // 1, which is already open. With a long tRCD it starts first, and it must
  // not restart the count of the lines passing bank 0.
  task automatic turnaround_case(input bit stream_write, input logic [4:0] turn_max,
                                 input bit long_rcd);
    bq_entry_t entry;
    timing_t saved_timing;
    timing_t slow_timing;
    row_t stream_row[NUM_BANKS];
    int stream_bank;
    int limit;
    int allowed;
    int stream_lines;
    int lines_at_open;
    int lines_passed;
    bit victim_pushed;
    bit victim_open;
    bit victim_started;
    string stream_name;
    string victim_name;
    stream_name  = stream_write ? "write" : "read";
    victim_name  = stream_write ? "read" : "write";
    saved_timing = timing;
    if (long_rcd) begin
      slow_timing = timing;
      slow_timing.t_rcd_rd = 8'd60;
      slow_timing.t_rcd_wr = 8'd60;
      slow_timing.t_ras = slow_timing.t_rcd_rd + 8'd3 + slow_timing.t_rtp;
      slow_timing.t_rc = slow_timing.t_ras + slow_timing.t_rp + 8'd1;
      load_timing(slow_timing);
      run(200);
    end
    @(negedge clk);
    close_all = 1'b0;
    ap_hint_en = 1'b0;
    cfg.page_idle_close = 8'd255;
    cfg.turn_max = turn_max;
    limit = (turn_max == 5'd0) ? 1 : int'(turn_max);
    allowed = NUM_BANKS - 2 + limit;
    for (int bank = 0; bank < NUM_BANKS; bank++) stream_row[bank] = row_t'($urandom);
    if (sb_open[0] || sb_open[1]) fail("turnaround setup: bank 0 or 1 open");

    // open bank 1 on the row of its later line
    entry = new_entry(1, 1'b1);
    entry.kind = stream_write ? TXN_READ : TXN_WRITE;
    entry.addr.row = stream_row[1];
    forced_q.push_back(entry);
    run(100);
    if (!sb_open[1] || model_q[1].size() != 0) fail("turnaround setup: bank 1 not open and idle");

    stream_bank = 2;
    victim_pushed = 1'b0;
    victim_open = 1'b0;
    victim_started = 1'b0;
    lines_at_open = 0;
    lines_passed = 0;
    for (int cycle = 0; cycle < 300 + 8 * limit && !victim_started; cycle++) begin
      @(negedge clk);
      stream_lines = stream_write ? write_lines : read_lines;
      if (victim_pushed && !victim_open && sb_open[0]) begin
        victim_open   = 1'b1;
        lines_at_open = stream_lines;
      end
      if (victim_open && first_rd_cycle[0] >= 0) begin
        victim_started = 1'b1;
        lines_passed   = stream_lines - lines_at_open;
      end
      if (forced_q.size() < 2) begin
        entry = new_entry(stream_bank, 1'b1);
        entry.kind = stream_write ? TXN_WRITE : TXN_READ;
        entry.addr.row = stream_row[stream_bank];
        forced_q.push_back(entry);
        stream_bank = (stream_bank == NUM_BANKS - 1) ? 2 : stream_bank + 1;
      end
      if (cycle == 100) begin
        entry = new_entry(0, 1'b1);
        entry.kind = stream_write ? TXN_READ : TXN_WRITE;
        forced_q.push_back(entry);
        entry = new_entry(1, 1'b1);
        entry.kind = stream_write ? TXN_READ : TXN_WRITE;
        entry.addr.row = stream_row[1];
        forced_q.push_back(entry);
        victim_pushed = 1'b1;
      end
    end
    $display("turnaround: %s stream, turn_max %0d, tRCD %0d/%0d, %0d lines passed the waiting %s",
             stream_name, turn_max, timing.t_rcd_rd, timing.t_rcd_wr, lines_passed, victim_name);
    if (!victim_started) begin
      fail($sformatf("turnaround: %s in bank 0 not started while the stream ran", victim_name));
    end else if (lines_passed > allowed) begin
      fail($sformatf("turnaround: %0d lines passed, at most %0d allowed", lines_passed, allowed));
    end
    @(negedge clk);
    ap_hint_en = 1'b1;
    quiesce("after turnaround");
    cfg.turn_max = CTRL_CFG_DEFAULT.turn_max;
    cfg.page_idle_close = CTRL_CFG_DEFAULT.page_idle_close;
    if (long_rcd) begin
      load_timing(saved_timing);
      run(200);
    end
  endtask

  // A lone line in a closed bank. The page must stay open for the idle time
  // after the line's first command, also when the line starts in p1 right at
  // the shorter tRCD.
  task automatic idle_close_case(input int bank, input txn_kind_e kind);
    bq_entry_t entry;
    longint closed_cycle;
    int idle;
    bit hint_before;
    bit close_before;
    idle = 40;
    @(negedge clk);
    hint_before = ap_hint_en;
    close_before = close_all;
    ap_hint_en = 1'b0;
    close_all = 1'b0;
    cfg.page_idle_close = 8'(idle);
    if (sb_open[bank]) fail("idle close: bank open before the line");
    first_rd_cycle[bank] = -1;
    entry = new_entry(bank, 1'b1);
    entry.kind = kind;
    forced_q.push_back(entry);
    closed_cycle = -1;
    for (int waited = 0; waited < 400 && closed_cycle < 0; waited++) begin
      @(posedge clk);
      if (first_rd_cycle[bank] >= 0 && !sb_open[bank]) closed_cycle = tb_cycle;
    end
    if (closed_cycle < 0 || first_rd_cycle[bank] < 0) begin
      fail("idle close: line or PRE not seen");
    end else if (closed_cycle - first_rd_cycle[bank] < longint'(idle)
                 || closed_cycle - first_rd_cycle[bank] > longint'(idle) + 2) begin
      fail($sformatf("idle close: PRE %0d cycles after the line, idle time %0d",
                     closed_cycle - first_rd_cycle[bank], idle));
    end
    @(negedge clk);
    cfg.page_idle_close = CTRL_CFG_DEFAULT.page_idle_close;
    ap_hint_en = hint_before;
    close_all = close_before;
    run(100);
  endtask

  // A random set whose write tRCD is the longer one, loaded while quiesced.
  // The read tRCD is odd, so a lone read starts in p1 at the earliest slot.
  task automatic longer_write_rcd_case();
    timing_t next_set;
    int binding_before;
    next_set = random_timing();
    if (!next_set.t_rcd_rd[0]) begin
      next_set.t_rcd_rd += 8'd1;
      next_set.t_ras += 8'd1;
      next_set.t_rc += 8'd1;
    end
    next_set.t_rcd_wr = next_set.t_rcd_rd + 8'($urandom_range(1, 6));
    load_timing(next_set);
    $display("longer write tRCD: tRCD %0d/%0d", timing.t_rcd_rd, timing.t_rcd_wr);
    run(200);
    unloaded_read(2);
    idle_close_case(5, TXN_READ);
    idle_close_case(1, TXN_WRITE);
    binding_before = u_check.binding[u_check.R_RCD_WR];
    random_phase(20000, "longer write tRCD");
    if (u_check.binding[u_check.R_RCD_WR] == binding_before) begin
      fail("tRCD(wr) never binding while it is the longer tRCD");
    end
  endtask

  // DRAM clock of the next row command with this op, and bank when bank >= 0
  task automatic wait_row_command(input row_op_e op, input int bank, input int limit,
                                  output longint at);
    row_cmd_t rows[2];
    at = -1;
    for (int waited = 0; waited < limit && at < 0; waited++) begin
      @(negedge clk);
      rows[0] = row_p0;
      rows[1] = row_p1;
      for (int slot = 1; slot >= 0; slot--) begin
        if (rows[slot].op == op && (bank < 0 || rows[slot].bank == bank_t'(bank))) begin
          at = 2 * tb_cycle + longint'(slot);
        end
      end
    end
  endtask

  function automatic longint refresh_length(input bit rfm);
    return rfm ? longint'(timing.t_rfm_pb) : longint'(timing.t_rfc_pb);
  endfunction

  // The other seven banks are open and idle when a refresh of the eighth goes
  // out and an all-bank refresh is requested at once. The PREA ahead of the
  // REFab is the first command to every bank after that refresh, so it goes
  // exactly at the end of tRFCpb or tRFMpb.
  task automatic refresh_prea_case(input int ref_bank, input bit rfm);
    row_op_e ref_op;
    string ref_name;
    longint ref_at;
    longint prea_at;
    longint refab_at;
    longint expected;
    int open_banks;
    ref_op   = rfm ? ROW_RFMPB : ROW_REFPB;
    ref_name = rfm ? "RFMpb" : "REFpb";
    @(negedge clk);
    close_all = 1'b0;
    ap_hint_en = 1'b0;
    cfg.page_idle_close = 8'd255;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (bank != ref_bank)
        forced_q.push_back(open_row_line(bank, TXN_READ, 1'b0, row_t'($urandom)));
    end
    open_banks = 0;
    for (int waited = 0; waited < 1000 && open_banks != NUM_BANKS - 1; waited++) begin
      @(negedge clk);
      open_banks = 0;
      for (int bank = 0; bank < NUM_BANKS; bank++) open_banks += int'(sb_open[bank]);
      if (forced_q.size() != 0 || !model_empty()) open_banks = 0;
    end

    if (rfm) rfm_req[ref_bank] = 1'b1;
    else ref_req[ref_bank] = 1'b1;
    wait_row_command(ref_op, ref_bank, 200, ref_at);
    refab_req  = 1'b1;
    open_banks = 0;
    for (int bank = 0; bank < NUM_BANKS; bank++) open_banks += int'(sb_open[bank]);
    wait_row_command(ROW_PREA, -1, 1000, prea_at);
    wait_row_command(ROW_REFAB, -1, 1000, refab_at);

    expected = ref_at + refresh_length(rfm);
    $display(
        "all-bank refresh after %s of bank %0d: PREA %0d and REFab %0d clocks after it, %s %0d",
        ref_name, ref_bank, prea_at - ref_at, refab_at - ref_at, rfm ? "tRFMpb" : "tRFCpb",
        refresh_length(rfm));
    if (ref_at < 0 || open_banks != NUM_BANKS - 1) begin
      fail($sformatf("refresh prea setup: %s not seen or %0d banks open", ref_name, open_banks));
    end else if (prea_at < 0 || refab_at < 0) begin
      fail("refresh prea: PREA or REFab not seen");
    end else begin
      if (prea_at != expected) begin
        fail($sformatf(
             "PREA at clock %0d, %s of bank %0d at %0d ends at %0d",
             prea_at,
             ref_name,
             ref_bank,
             ref_at,
             expected
             ));
      end
      if (refab_at < prea_at + longint'(timing.t_rp)) fail("REFab inside tRP of the PREA");
    end

    @(negedge clk);
    ap_hint_en = 1'b1;
    cfg.page_idle_close = CTRL_CFG_DEFAULT.page_idle_close;
    quiesce("after refresh prea");
  endtask

  // PDE or SRE sent right after a refresh of one bank, with every bank
  // closed. It goes exactly at the end of tRFCpb or tRFMpb.
  task automatic refresh_entry_case(input int ref_bank, input bit rfm, input row_op_e entry_op);
    row_op_e ref_op;
    longint  ref_at;
    longint  entry_at;
    longint  expected;
    ref_op = rfm ? ROW_RFMPB : ROW_REFPB;
    @(negedge clk);
    if (rfm) rfm_req[ref_bank] = 1'b1;
    else ref_req[ref_bank] = 1'b1;
    wait_row_command(ref_op, ref_bank, 200, ref_at);
    hold = 1'b1;
    send_command(entry_op, '0);
    wait_row_command(entry_op, -1, 1000, entry_at);

    expected = ref_at + refresh_length(rfm);
    $display("%s %0d clocks after %s of bank %0d, %s %0d", entry_op.name(), entry_at - ref_at,
             rfm ? "RFMpb" : "REFpb", ref_bank, rfm ? "tRFMpb" : "tRFCpb", refresh_length(rfm));
    if (ref_at < 0 || entry_at < 0) begin
      fail($sformatf("refresh entry: refresh or %s not seen", entry_op.name()));
    end else if (entry_at != expected) begin
      fail($sformatf(
           "%s at clock %0d, refresh of bank %0d at %0d ends at %0d",
           entry_op.name(),
           entry_at,
           ref_bank,
           ref_at,
           expected
           ));
    end

    send_command(entry_op == ROW_PDE ? ROW_PDX : ROW_SRX, '0);
    wait_commands();
    @(negedge clk);
    hold = 1'b0;
    run(10);
  endtask

  task automatic refresh_all_bank_cases();
    refresh_prea_case($urandom_range(0, NUM_BANKS - 1), 1'b0);
    if (RfmEn) refresh_prea_case($urandom_range(0, NUM_BANKS - 1), 1'b1);
    refresh_entry_case($urandom_range(0, NUM_BANKS - 1), 1'b0, ROW_PDE);
    refresh_entry_case($urandom_range(0, NUM_BANKS - 1), 1'b0, ROW_SRE);
    if (RfmEn) refresh_entry_case($urandom_range(0, NUM_BANKS - 1), 1'b1, ROW_SRE);
    quiesce("after refresh entry");
  endtask

  localparam logic [4:0] Dr50TurnMax[3] = '{5'd1, 5'd0, 5'd8};
  localparam logic [3:0] Dr50RunMax[4] = '{4'd4, 4'd15, 4'd1, 4'd0};

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    pushes = 0;
    lines = 0;
    rmw_lines = 0;
    ap_lines = 0;
    bypass_acts = 0;
    p0_read_starts = 0;
    p1_read_starts = 0;
    write_lines = 0;
    read_lines = 0;
    tb_cycle = 0;
    traffic_en = 1'b0;
    adm_en = 1'b0;
    maint_en = 1'b0;
    rd_block_en = 1'b0;
    ap_hint_en = 1'b1;
    push_percent = 45;
    write_percent = 30;
    rmw_percent = 15;
    rows_per_bank = 3;
    adm_percent = 3;
    ref_rate = 8;
    urgent_rate = 20;
    rfm_rate = 10;
    refab_rate = 30;
    hold_rate = 20;
    critical_percent = 0;
    timing = TIMING_DEFAULT;
    cfg = CTRL_CFG_DEFAULT;
    tset_load = 1'b0;
    close_all = 1'b0;
    hold = 1'b0;
    idle_inputs();
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // default timing
    run(50);
    unloaded_read(3);
    unloaded_read(6);
    random_phase(30000, "default timing");
    turnaround_case(1'b1, CTRL_CFG_DEFAULT.turn_max, 1'b0);
    turnaround_case(1'b0, CTRL_CFG_DEFAULT.turn_max, 1'b0);
    turnaround_case(1'b1, 5'd0, 1'b1);
    turnaround_case(1'b0, 5'd1, 1'b1);
    turnaround_case(1'b0, 5'd31, 1'b0);
    turnaround_case(1'($urandom), 5'($urandom_range(1, 30)), 1'($urandom));
    foreach (Dr50TurnMax[turn]) begin
      foreach (Dr50RunMax[run]) dr50_case(Dr50TurnMax[turn], Dr50RunMax[run]);
    end
    maintenance_case();
    quiesce("after maintenance");
    refresh_all_bank_cases();

    // a random legal set, loaded while quiesced
    load_timing(random_timing());
    $display("random set: tRC %0d tRAS %0d tRP %0d tRCD %0d/%0d RL %0d WL %0d tFAW %0d tRRD %0d",
             timing.t_rc, timing.t_ras, timing.t_rp, timing.t_rcd_rd, timing.t_rcd_wr, timing.t_rl,
             timing.t_wl, timing.t_faw, timing.t_rrd);
    run(200);
    unloaded_read(1);
    random_phase(30000, "random timing");
    maintenance_case();
    quiesce("after second maintenance");
    refresh_all_bank_cases();
    longer_write_rcd_case();

    // DR11, then traffic at the larger set
    cfg.page_idle_close = 8'd255;
    dr11_case(4, 0);
    quiesce("after dr11");
    dr11_case(7, 2);
    quiesce("after second dr11");
    cfg.page_idle_close = CTRL_CFG_DEFAULT.page_idle_close;
    random_phase(20000, "larger timing");

    // core reset in mid-traffic, a push in the first cycle after it
    resume_traffic();
    run(3000);
    @(negedge clk);
    rst_n = 1'b0;
    idle_inputs();
    forced_q.delete();
    cmd_q.delete();
    hold = 1'b0;
    close_all = 1'b0;
    run(3);
    if (adm_ready) fail("admission ready in reset");
    @(negedge clk);
    rst_n = 1'b1;
    forced_q.push_back(new_entry(0, 1'b1));
    run(3000);
    quiesce("after reset");

    if (!model_empty()) fail("lines left in the model");
    $display("pushes %0d, lines %0d, rmw lines %0d, auto-precharge lines %0d, commands %0d",
             pushes, lines, rmw_lines, ap_lines, u_check.commands);
    for (int rule = 0; rule < u_check.R_COUNT; rule++) begin
      $display("  %-16s binding %0d, at a restarted deadline %0d", u_check.rule_name(rule),
               u_check.binding[rule], u_check.dr11_binding[rule]);
      if (u_check.binding[rule] == 0 && (RfmEn || rule != u_check.R_RFM_PB)) begin
        fail($sformatf("%s never binding", u_check.rule_name(rule)));
      end
    end
    $display("intervals restarted by timing-set loads: %0d", u_check.dr11_restarts);
    if (u_check.dr11_restarts == 0) fail("no interval restarted by a timing-set load");
    $display("read starts in p0 %0d, in p1 %0d", p0_read_starts, p1_read_starts);
    if (p0_read_starts == 0 || p1_read_starts == 0) fail("read starts not seen in both slots");
    if (ap_lines == 0) fail("no auto-precharge");
    if (rmw_lines == 0) fail("no read-modify-write line");
    errors += u_check.errors;
    if (errors == 0) begin
      $display("PASS: seed %0d, %0d cycles", seed, tb_cycle);
    end else begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
