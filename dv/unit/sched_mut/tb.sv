module tb;
  import lbn_pkg::*;

  // a command decided within this many cycles of a hold cycle is refused
  localparam int HoldReach = 2;
  localparam int RefreshGap = 250;
  localparam int ReportWait = 60;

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

  lbn_bank_engine dut (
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

  int unsigned seed;
  int errors;
  int checks;
  longint cycle;
  int refabs;
  int preas;
  int refpbs;
  int acts;
  logic [HoldReach-1:0] hold_history;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR tb, cycle %0d: %s", cycle, message);
  endtask

  // Hold stops commands in the cycle it rises and, like the other requests of
  // the maintenance unit, through its flop in the cycle after it falls. A
  // decision shows on the row bus at the next edge.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_history = '0;
    end else begin
      row_cmd_t rows[2];
      bit port_command;
      rows[0] = row_p0;
      rows[1] = row_p1;
      for (int slot = 0; slot < 2; slot++) begin
        checks++;
        port_command = rows[slot].op inside {ROW_NOP, ROW_MRW, ROW_PDE, ROW_PDX, ROW_SRE, ROW_SRX};
        if (|hold_history && !port_command) begin
          fail($sformatf("%s within %0d cycles of hold", rows[slot].op.name(), HoldReach));
        end
        case (rows[slot].op)
          ROW_REFAB: refabs++;
          ROW_PREA:  preas++;
          ROW_REFPB: refpbs++;
          ROW_ACT:   acts++;
          default:   ;
        endcase
      end
      checks++;
      if (refab_done != (row_p0.op == ROW_REFAB || row_p1.op == ROW_REFAB))
        fail("REFab report mismatch");
      hold_history = {hold_history[HoldReach-2:0], hold};
    end
    cycle++;
  end

  task automatic run(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_refab(input string what);
    int waited;
    waited = 0;
    while (!refab_done && waited < ReportWait) begin
      @(posedge clk);
      waited++;
    end
    if (!refab_done) fail($sformatf("no REFab after %s", what));
    @(negedge clk);
    refab_req = 1'b0;
  endtask

  // an all-bank refresh asked for during hold, with every bank closed
  task automatic refab_under_hold(input int lead, input int length);
    int refab_before;
    refab_before = refabs;
    @(negedge clk);
    hold = 1'b1;
    repeat (lead) @(negedge clk);
    refab_req = 1'b1;
    repeat (length) @(negedge clk);
    if (refabs != refab_before)
      fail($sformatf("REFab under hold (lead %0d, length %0d)", lead, length));
    hold = 1'b0;
    wait_refab($sformatf("a hold of %0d cycles", lead + length));
    run(4);
    if (refabs != refab_before + 1)
      fail($sformatf("%0d REFab for one request", refabs - refab_before));
    run(RefreshGap);
  endtask

  // the same with a bank left open, so that PREA comes first
  task automatic prea_under_hold(input int bank);
    bq_entry_t entry;
    int prea_before;
    entry = '0;
    entry.kind = TXN_READ;
    entry.addr.bank = bank_t'(bank);
    entry.addr.row = row_t'($urandom);
    entry.addr.col = lcol_t'($urandom);
    entry.tag = tag_t'($urandom);
    @(negedge clk);
    push_valid = 1'b1;
    push = entry;
    @(negedge clk);
    push_valid = 1'b0;
    run(int'(timing.t_rc) + 20);
    if (!bank_open[bank]) fail($sformatf("setup: bank %0d was not left open", bank));
    prea_before = preas;
    @(negedge clk);
    hold = 1'b1;
    refab_req = 1'b1;
    repeat (8) @(negedge clk);
    if (preas != prea_before) fail("PREA under hold");
    hold = 1'b0;
    wait_refab("PREA and a hold");
    if (preas != prea_before + 1) fail($sformatf("%0d PREA before REFab", preas - prea_before));
    run(RefreshGap);
  endtask

  // a per-bank refresh and an activate that wait for hold to fall
  task automatic bank_commands_under_hold(input int bank);
    bq_entry_t entry;
    int refpb_before;
    int act_before;
    refpb_before = refpbs;
    act_before   = acts;
    @(negedge clk);
    hold = 1'b1;
    ref_req[bank] = 1'b1;
    entry = '0;
    entry.kind = TXN_READ;
    entry.addr.bank = bank_t'((bank + 1) % NUM_BANKS);
    entry.addr.row = row_t'($urandom);
    push_valid = 1'b1;
    push = entry;
    @(negedge clk);
    push_valid = 1'b0;
    repeat (6) @(negedge clk);
    if (refpbs != refpb_before || acts != act_before) fail("REFpb or ACT under hold");
    hold = 1'b0;
    while (!refpb_done) @(posedge clk);
    @(negedge clk);
    ref_req[bank] = 1'b0;
    run(RefreshGap);
    if (refpbs != refpb_before + 1 || acts != act_before + 1)
      fail($sformatf("%0d REFpb, %0d ACT after hold", refpbs - refpb_before, acts - act_before));
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    cycle = 0;
    refabs = 0;
    preas = 0;
    refpbs = 0;
    acts = 0;
    timing = TIMING_DEFAULT;
    cfg = CTRL_CFG_DEFAULT;
    cfg.page_idle_close = 8'd255;
    tset_load = 1'b0;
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
    close_all = 1'b0;
    hold = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    run(20);

    for (int length = 1; length <= 4; length++) refab_under_hold(1, length);
    refab_under_hold(0, 1);
    refab_under_hold(3, 30);
    prea_under_hold(int'($urandom_range(0, NUM_BANKS - 1)));
    bank_commands_under_hold(int'($urandom_range(0, NUM_BANKS - 1)));

    if (refabs != 7) fail($sformatf("%0d REFab in all, expected 7", refabs));
    if (errors == 0) begin
      $display("PASS: sched_mut seed %0d, %0d checks in %0d cycles", seed, checks, cycle);
    end else begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $finish;
  end

  // cycle watchdog
  initial begin
    #40us;
    $fatal(1, "FAIL: watchdog at cycle %0d", cycle);
  end

endmodule
