module tb;
  import lbn_pkg::*;
  import refresh_model_pkg::*;

`ifdef MAINT_NO_RFM
  localparam bit RfmBuilt = 1'b0;
`else
  localparam bit RfmBuilt = 1'b1;
`endif

  // dut ports
  logic clk;
  logic rst_n;
  timing_t timing;
  ctrl_cfg_t cfg;
  logic [16:0] fill_rows;
  logic tset_req;
  logic tset_ack;
  logic tset_load;
  logic rd_restart;
  pwr_state_e pwr_req;
  pwr_state_e pwr_state;
  logic dfi_reset_n;
  logic dfi_init_start;
  logic dfi_init_complete;
  logic phymstr_req;
  logic phymstr_ack;
  temp_rate_e temp_rate;
  logic up_init_busy;
  logic up_req_valid;
  logic ing_busy;
  logic mnt_ing_busy;
  logic txq_empty;
  logic [NUM_BANKS-1:0] pend_hit;
  logic [NUM_BANKS-1:0] pend_miss;
  logic txq_stop;
  logic scrub_valid;
  logic scrub_ready;
  line_addr_t scrub_addr;
  logic scrub_hold;
  logic dp_busy;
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
  logic act_done;
  bank_t act_bank;
  logic bke_idle;
  logic [NUM_BANKS-1:0] bank_qempty;
  logic [NUM_BANKS-1:0] bank_open;

  initial clk = 1'b0;
  always #1ns clk = ~clk;

  lbn_maint #(
      .ECC_EN(1'b1),
      .RFM_EN(RfmBuilt)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .grp_chn_timing     (timing),
      .grp_chn_cfg        (cfg),
      .grp_chn_fill_rows  (fill_rows),
      .grp_chn_tset_req   (tset_req),
      .grp_chn_tset_load  (tset_load),
      .grp_chn_tset_switch(1'b0),
      .grp_chn_clk_ready  (1'b1),
      .chn_grp_tset_ack   (tset_ack),
      .grp_chn_pwr_req    (pwr_req),
      .chn_grp_pwr_state  (pwr_state),
      .dfi_reset_n        (dfi_reset_n),
      .dfi_init_start     (dfi_init_start),
      .dfi_init_complete  (dfi_init_complete),
      .dfi_phymstr_req    (phymstr_req),
      .dfi_phymstr_ack    (phymstr_ack),
      .dfi_temp_rate      (temp_rate),
      .up_init_busy       (up_init_busy),
      .up_req_valid       (up_req_valid),
      .ing_mnt_busy       (ing_busy),
      .mnt_ing_busy       (mnt_ing_busy),
      .txq_mnt_empty      (txq_empty),
      .txq_bke_pend_hit   (pend_hit),
      .txq_bke_pend_miss  (pend_miss),
      .mnt_txq_stop       (txq_stop),
      .dp_mnt_scrub_valid (scrub_valid),
      .mnt_dp_scrub_ready (scrub_ready),
      .dp_mnt_scrub_addr  (scrub_addr),
      .mnt_dp_scrub_hold  (scrub_hold),
      .dp_mnt_busy        (dp_busy),
      .mnt_dp_rd_restart  (rd_restart),
      .mnt_bke_adm_valid  (adm_valid),
      .bke_mnt_adm_ready  (adm_ready),
      .mnt_bke_adm        (adm),
      .mnt_bke_cmd_valid  (cmd_valid),
      .bke_mnt_cmd_ready  (cmd_ready),
      .mnt_bke_cmd        (cmd),
      .mnt_bke_ref_req    (ref_req),
      .mnt_bke_ref_urgent (ref_urgent),
      .mnt_bke_rfm_req    (rfm_req),
      .mnt_bke_refab_req  (refab_req),
      .mnt_bke_close_all  (close_all),
      .mnt_bke_hold       (hold),
      .bke_mnt_refpb_done (refpb_done),
      .bke_mnt_refpb_bank (refpb_bank),
      .bke_mnt_refab_done (refab_done),
      .bke_mnt_rfm_done   (rfm_done),
      .bke_mnt_rfm_bank   (rfm_bank),
      .bke_mnt_act        (act_done),
      .bke_mnt_act_bank   (act_bank),
      .bke_mnt_idle       (bke_idle),
      .bke_mnt_bank_qempty(bank_qempty),
      .bke_mnt_bank_open  (bank_open)
  );

  // ------------------------------------------------------------------
  // bookkeeping

  int unsigned seed;
  string test_name;
  longint now;
  int errors;
  int init_complete_delay;

  function automatic void fail(input string what);
    errors++;
    if (errors <= 30) $display("ERROR at cycle %0d: %s", now, what);
  endfunction

  function automatic int pick(input int limit);
    return (limit <= 1) ? 0 : int'($urandom_range(limit - 1, 0));
  endfunction

  function automatic bit chance(input int per_mille);
    return int'($urandom_range(999, 0)) < per_mille;
  endfunction

  // device timing in controller cycles, rounded up
  longint c_rp;
  longint c_ras;
  longint c_rc;
  longint c_rcd;
  longint c_mrd;
  longint c_xp;
  longint c_xs;
  longint c_rfc_pb;
  longint c_rfc_ab;
  longint c_rfm_pb;
  longint c_rrefd;

  function automatic longint cycles_of(input longint tck);
    return (tck + 1) / 2;
  endfunction

  function automatic void timing_cycles();
    c_rp = cycles_of(longint'(timing.t_rp));
    c_ras = cycles_of(longint'(timing.t_ras));
    c_rc = cycles_of(longint'(timing.t_rc));
    c_rcd = cycles_of(longint'(timing.t_rcd_rd));
    c_mrd = cycles_of(longint'(timing.t_mrd));
    c_xp = cycles_of(longint'(timing.t_xp));
    c_xs = cycles_of(longint'(timing.t_xs));
    c_rfc_pb = cycles_of(longint'(timing.t_rfc_pb));
    c_rfc_ab = cycles_of(longint'(timing.t_rfc_ab));
    c_rfm_pb = cycles_of(longint'(timing.t_rfm_pb));
    c_rrefd = cycles_of(longint'(timing.t_rrefd));
  endfunction

  // ------------------------------------------------------------------
  // stand-in for the bank engine, the transaction queues and the datapath

  // traffic knobs
  int                      arrive_pm;
  int                      hit_pm;
  int                      bank_weight        [NUM_BANKS];
  int                      miss_only_bank;
  int                      scrub_period;
  bit                      keep_loaded;
  bit                      offer_request;
  bit                      txq_full_rows;

  // transaction queues, per bank: entries that hit the tail row and the others
  int                      txq_hit            [NUM_BANKS];
  int                      txq_miss           [NUM_BANKS];
  bit                      tail_valid         [NUM_BANKS];
  int                      tail_row           [NUM_BANKS];
  int                      next_row;
  int                      last_push_bank;
  int                      txq_pick;
  bit                      arrival_q;

  // bank queues and banks
  int                      q_count            [NUM_BANKS];
  int                      q_row              [NUM_BANKS] [2];
  bit                      q_fill             [NUM_BANKS] [2];
  bit                      is_open            [NUM_BANKS];
  int                      open_row           [NUM_BANKS];
  longint                  t_act              [NUM_BANKS];
  longint                  t_pre              [NUM_BANKS];
  longint                  busy_until         [NUM_BANKS];
  int                      idle_timer         [NUM_BANKS];
  longint                  col_free;
  longint                  refab_until;
  longint                  cmd_until;
  longint                  last_refpb;
  int                      last_refpb_bank;
  longint                  rd_busy_until;
  bit                      in_pd;
  bit                      in_sr;
  longint                  sre_cycle;
  bit                      refab_owed;
  bit                      engine_ready;

  // reports of this cycle's grants, shown to the dut in the next cycle
  bit                      grant_refpb;
  int                      grant_refpb_bank;
  bit                      grant_refab;
  bit                      grant_rfm;
  int                      grant_rfm_bank;
  bit                      grant_act;
  int                      grant_act_bank;
  bit                      grant_idle;
  bit                      grant_cmd;
  row_op_e                 grant_cmd_op;
  logic    [         15:0] grant_cmd_arg;

  // scrub stand-in
  int                      scrub_count;
  bit                      scrub_taken;

  // statistics
  int                      stat_refpb;
  int                      stat_refab;
  int                      stat_rfm;
  int                      stat_act;
  int                      stat_pd;
  int                      stat_sr;
  int                      stat_srx;
  int                      stat_train;
  int                      stat_tset;
  int                      stat_scrub;
  int                      stat_urgent_cycles;
  int                      stat_refab_two;
  bit      [NUM_BANKS-1:0] seen_urgent;
  bit      [NUM_BANKS-1:0] seen_pullin;
  int                      stat_pullin_floor;
  int                      stat_refpb_beyond;

  function automatic bit bank_blocked(input int bank);
    return ref_urgent[bank] || rfm_req[bank] || refab_req;
  endfunction

  // the bank the transaction queues grant this cycle, or -1
  function automatic int txq_choice();
    if (txq_stop) return -1;
    for (int step = 0; step < NUM_BANKS; step++) begin
      int bank = (last_push_bank + 1 + step) % NUM_BANKS;
      if (txq_hit[bank] + txq_miss[bank] == 0 || q_count[bank] >= 2 || bank_blocked(bank)) continue;
      if (bank == last_push_bank && step != NUM_BANKS - 1) continue;
      return bank;
    end
    return -1;
  endfunction

  function automatic bit head_hit(input int bank);
    return is_open[bank] && q_count[bank] > 0 && q_row[bank][0] == open_row[bank];
  endfunction

  function automatic bit all_closed();
    for (int bank = 0; bank < NUM_BANKS; bank++) if (is_open[bank]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit queues_empty();
    for (int bank = 0; bank < NUM_BANKS; bank++) if (q_count[bank] != 0) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int txq_total();
    int total = 0;
    for (int bank = 0; bank < NUM_BANKS; bank++) total += txq_hit[bank] + txq_miss[bank];
    return total;
  endfunction

  function automatic bit cmd_legal(input row_op_e op);
    case (op)
      ROW_PDX: return in_pd;
      ROW_SRX: return in_sr;
      default: return !in_pd && !in_sr;
    endcase
  endfunction

  // the dut sees the stand-in's state as registers, published after each rising edge
  function automatic void publish();
    txq_empty = txq_total() == 0;
    ing_busy  = arrival_q;
    dp_busy   = now < rd_busy_until;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      pend_hit[bank] = tail_valid[bank] && txq_hit[bank] > 0;
      pend_miss[bank] = txq_miss[bank] > 0 || (!tail_valid[bank] && txq_hit[bank] > 0);
      bank_qempty[bank] = q_count[bank] == 0;
      bank_open[bank] = is_open[bank];
    end
  endfunction

  // the command port and the admission port answer in the cycle of the request
  function automatic void answer();
    cmd_ready = engine_ready && cmd_valid && all_closed() && now >= cmd_until && now >= col_free
        && now >= refab_until && cmd_legal(cmd.op);
    adm_ready = engine_ready && !in_pd && !in_sr && q_count[adm.addr.bank] == 0
        && !(txq_pick >= 0 && txq_pick == int'(adm.addr.bank));
  endfunction

  function automatic void close_bank(input int bank);
    is_open[bank] = 1'b0;
    t_pre[bank]   = now;
    if (q_count[bank] == 0 && tail_valid[bank]) begin
      tail_valid[bank] = 1'b0;
      txq_miss[bank] += txq_hit[bank];
      txq_hit[bank] = 0;
    end
  endfunction

  function automatic void pop_head(input int bank);
    q_row[bank][0]  = q_row[bank][1];
    q_fill[bank][0] = q_fill[bank][1];
    q_count[bank]--;
  endfunction

  function automatic void push_line(input int bank, input int row, input bit fill);
    if (q_count[bank] >= 2) begin
      fail($sformatf("bank queue %0d overflow", bank));
      return;
    end
    q_row[bank][q_count[bank]]  = row;
    q_fill[bank][q_count[bank]] = fill;
    q_count[bank]++;
  endfunction

  function automatic bit ref_timing_ok(input int bank);
    return !is_open[bank] && now >= t_pre[bank] + c_rp && now >= busy_until[bank]
        && now >= refab_until && now >= cmd_until;
  endfunction

  // one cycle of the stand-in, decided from the dut outputs of this cycle
  function automatic void engine_step();
    bit row_used = 1'b0;
    bit pre_done = 1'b0;
    bit act_done_here = 1'b0;

    grant_refpb = 1'b0;
    grant_refab = 1'b0;
    grant_rfm   = 1'b0;
    grant_act   = 1'b0;
    grant_cmd   = 1'b0;

    // command port
    if (cmd_ready) begin
      grant_cmd = 1'b1;
      grant_cmd_op = cmd.op;
      grant_cmd_arg = cmd.arg;
      row_used = 1'b1;
      case (cmd.op)
        ROW_MRW: cmd_until = now + 1 + c_mrd;
        ROW_PDE: in_pd = 1'b1;
        ROW_PDX: begin
          in_pd = 1'b0;
          cmd_until = now + 1 + c_xp;
        end
        ROW_SRE: begin
          in_sr = 1'b1;
          sre_cycle = now;
        end
        ROW_SRX: begin
          in_sr = 1'b0;
          cmd_until = now + 1 + c_xs;
          refab_owed = 1'b1;
        end
        default: fail($sformatf("unexpected command %s on the maintenance port", cmd.op.name()));
      endcase
    end

    // all-bank refresh, hits finish first
    if (!row_used && refab_req && !hold && !in_pd && !in_sr && now >= cmd_until) begin
      bit hits = 1'b0;
      bit pre_ok = 1'b1;
      bit ref_ok = 1'b1;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (head_hit(bank) || now < col_free) hits = 1'b1;
        if (is_open[bank] && now < t_act[bank] + c_ras) pre_ok = 1'b0;
        if (!ref_timing_ok(bank)) ref_ok = 1'b0;
      end
      if (!all_closed()) begin
        if (!hits && pre_ok) begin
          for (int bank = 0; bank < NUM_BANKS; bank++) if (is_open[bank]) close_bank(bank);
          row_used = 1'b1;
        end
      end else if (ref_ok) begin
        grant_refab = 1'b1;
        refab_until = now + c_rfc_ab;
        row_used = 1'b1;
      end
    end

    // per-bank refresh and refresh management, urgent first
    if (!row_used && !hold && !refab_req && !in_pd && !in_sr) begin
      int chosen = -1;
      for (int pass = 0; pass < 2 && chosen < 0; pass++) begin
        for (int bank = 0; bank < NUM_BANKS && chosen < 0; bank++) begin
          bit urgent_here = ref_urgent[bank] || (RfmBuilt && rfm_req[bank]);
          bit wanted = (pass == 0) ? urgent_here : (ref_req[bank] && q_count[bank] == 0);
          bit spacing = (RfmBuilt && rfm_req[bank]) || last_refpb_bank == bank
              || now >= last_refpb + c_rrefd;
          if (wanted && spacing && ref_timing_ok(bank)) chosen = bank;
        end
      end
      if (chosen >= 0) begin
        row_used = 1'b1;
        if (RfmBuilt && rfm_req[chosen]) begin
          grant_rfm = 1'b1;
          grant_rfm_bank = chosen;
          busy_until[chosen] = now + c_rfm_pb;
        end else begin
          grant_refpb = 1'b1;
          grant_refpb_bank = chosen;
          busy_until[chosen] = now + c_rfc_pb;
          last_refpb = now;
          last_refpb_bank = chosen;
        end
      end
    end

    // precharge
    if (!hold && !in_pd && !in_sr) begin
      for (int bank = 0; bank < NUM_BANKS && !pre_done; bank++) begin
        bit reason;
        if (!is_open[bank] || now < t_act[bank] + c_ras || now < col_free) continue;
        if (refab_req) continue;
        reason = (q_count[bank] > 0 && q_row[bank][0] != open_row[bank])
            || (q_count[bank] == 0 && (idle_timer[bank] == 0 || ref_req[bank] || ref_urgent[bank]
            || (RfmBuilt && rfm_req[bank]) || close_all));
        if (reason) begin
          close_bank(bank);
          pre_done = 1'b1;
        end
      end
    end

    // activate, one a cycle, never to a blocked bank
    if (!hold && !in_pd && !in_sr && !refab_req && now >= cmd_until && now >= refab_until) begin
      for (int step = 0; step < NUM_BANKS && !act_done_here; step++) begin
        int bank = (int'(now) + step) % NUM_BANKS;
        if (is_open[bank] || q_count[bank] == 0 || bank_blocked(bank)) continue;
        if (now < t_pre[bank] + c_rp || now < t_act[bank] + c_rc) continue;
        if (now < busy_until[bank]) continue;
        is_open[bank] = 1'b1;
        open_row[bank] = q_row[bank][0];
        t_act[bank] = now;
        grant_act = 1'b1;
        grant_act_bank = bank;
        act_done_here = 1'b1;
      end
    end

    // one line on the column bus every two cycles
    if (!hold && now >= col_free) begin
      for (int step = 0; step < NUM_BANKS; step++) begin
        int bank = (int'(now) + step) % NUM_BANKS;
        if (!head_hit(bank) || now < t_act[bank] + c_rcd) continue;
        col_free = now + 2;
        if (!q_fill[bank][0]) rd_busy_until = now + 14;
        pop_head(bank);
        break;
      end
    end

    // page policy
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (!is_open[bank] || q_count[bank] != 0) idle_timer[bank] = int'(cfg.page_idle_close);
      else if (idle_timer[bank] > 0) idle_timer[bank]--;
    end

    // admissions through the maintenance port
    scrub_taken = 1'b0;
    if (adm_valid && adm_ready) begin
      if (adm.kind == TXN_SCRUB) begin
        stat_scrub++;
        scrub_taken = 1'b1;
      end
      push_line(int'(adm.addr.bank), int'(adm.addr.row), adm.kind == TXN_FILL);
    end

    // transaction queues to the bank queues, one grant a cycle
    if (txq_pick >= 0) begin
      int bank = txq_pick;
      int row;
      if (tail_valid[bank] && txq_hit[bank] > 0) begin
        txq_hit[bank]--;
        row = tail_row[bank];
      end else begin
        if (txq_miss[bank] > 0) txq_miss[bank]--;
        else txq_hit[bank]--;
        row = next_row;
        next_row++;
      end
      tail_valid[bank] = 1'b1;
      tail_row[bank]   = row;
      push_line(bank, row, 1'b0);
      last_push_bank = bank;
    end

    // a request enters the queues two cycles after its handshake
    if (arrival_q) begin
      int total = 0;
      int draw;
      for (int bank = 0; bank < NUM_BANKS; bank++) total += bank_weight[bank];
      draw = pick(total);
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (draw < bank_weight[bank]) begin
          if (bank == miss_only_bank || !chance(hit_pm)) txq_miss[bank]++;
          else txq_hit[bank]++;
          break;
        end
        draw -= bank_weight[bank];
      end
    end

    // a bank kept loaded always has a row hit waiting
    if (keep_loaded) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (txq_hit[bank] + txq_miss[bank] < 2) txq_hit[bank]++;
      end
    end

    arrival_q  = up_req_valid && !mnt_ing_busy;
    grant_idle = queues_empty() && all_closed() && now + 1 >= col_free;
  endfunction

  // registered answers of the stand-in and new requests, after a rising edge
  function automatic void apply_edge();
    refpb_done = grant_refpb;
    refpb_bank = bank_t'(grant_refpb_bank);
    refab_done = grant_refab;
    rfm_done   = grant_rfm;
    rfm_bank   = bank_t'(grant_rfm_bank);
    act_done   = grant_act;
    act_bank   = bank_t'(grant_act_bank);
    bke_idle   = grant_idle;

    if (scrub_valid && scrub_taken) scrub_valid = 1'b0;
    if (scrub_period > 0 && !scrub_valid && !scrub_hold) begin
      scrub_count++;
      if (scrub_count >= scrub_period) begin
        scrub_valid = 1'b1;
        scrub_count = 0;
        scrub_addr = '{
            row: row_t'(pick(1000)),
            bank: bank_t'(pick(NUM_BANKS)),
            col: lcol_t'(pick(4))
        };
      end
    end

    up_req_valid = offer_request || (arrive_pm > 0 && txq_total() < 60 && chance(arrive_pm));
    offer_request = 1'b0;
    // the PHY locks whether or not it has seen dfi_init_start fall
    if (!dfi_init_complete) begin
      if (init_complete_delay > 0) init_complete_delay--;
      else dfi_init_complete = 1'b1;
    end
    engine_ready = 1'b1;
    timing_cycles();
    publish();
  endfunction

  // ------------------------------------------------------------------
  // independent models and checks

  refresh_model ref_model;
  rfm_model act_model;
  bit model_on;
  bit model_start;
  bit sr_frozen;
  int rate_now;
  int rate_last;
  int prev_debt[NUM_BANKS];
  int prev_rfm_count[NUM_BANKS];
  // the requests are registered, so they follow the state and inputs of the cycle before
  int req_debt[NUM_BANKS];
  int req_rfm_count[NUM_BANKS];
  bit req_model_on;
  ctrl_cfg_t req_cfg;
  bit req_bank_free[NUM_BANKS];
  bit req_pull_ok[NUM_BANKS];
  bit prev_quiet;
  bit [2:0] pay_clear_past;
  bit prev_ack_train;
  bit prev_ack_tset;
  bit prev_phymstr_req;
  bit prev_tset_req;
  bit tset_loaded;
  bit work_before;
  bit pde_shown;
  bit deadline_reported[NUM_BANKS];
  int checked_deadlines;

  // initialization
  longint init_complete_cycle;
  longint reset_release_cycle;
  int mrw_seen;
  int fill_seen;
  int fill_expected;
  bit fill_mark[int];
  bit init_done_seen;
  bank_t last_fill_bank;
  bit prev_reset_n;

  function automatic bit [NUM_BANKS-1:0] onehot(input bit valid, input bank_t bank);
    bit [NUM_BANKS-1:0] result = '0;
    if (valid) result[bank] = 1'b1;
    return result;
  endfunction

  // port rules of initialization, seen at the dut outputs of this cycle
  function automatic void check_init_outputs();
    if (dfi_init_complete && init_complete_cycle < 0) init_complete_cycle = now;
    if (dfi_init_start && dfi_reset_n) fail("device reset released while the PHY initializes");
    if (dfi_reset_n && !prev_reset_n) begin
      reset_release_cycle = now;
      if (init_complete_cycle < 0) fail("device reset released before dfi_init_complete");
      else if (now - init_complete_cycle < 450) begin
        fail($sformatf("reset low %0d cycles after dfi_init_complete", now - init_complete_cycle));
      end
    end
    if (!dfi_reset_n && prev_reset_n) fail("device reset asserted outside a core reset");
    prev_reset_n = dfi_reset_n;

    if (mrw_seen < 5 && !hold) fail("commands allowed before the mode-register writes");
    if (mrw_seen == 5 && up_init_busy && hold) fail("commands held during the fill");
    if (adm_valid && adm.kind == TXN_FILL && !up_init_busy) fail("fill after initialization");
    if (up_init_busy != mnt_ing_busy) fail("up_init_busy and mnt_ing_busy differ");
    if (up_init_busy && init_done_seen) fail("up_init_busy rose after initialization");
    if (up_init_busy && (phymstr_ack || tset_ack || pwr_state != PWR_ACTIVE || !txq_stop)) begin
      fail("handshake or power state during initialization");
    end
    if (!up_init_busy && !init_done_seen) begin
      init_done_seen = 1'b1;
      if (mrw_seen != 5) fail("initialization ended without five MRWs");
      if (fill_seen != fill_expected)
        fail($sformatf("fill wrote %0d lines, expected %0d", fill_seen, fill_expected));
    end
  endfunction

  // mode-register writes and fill lines taken this cycle
  function automatic void check_init_grants();
    logic [7:0] expected_addr [5];
    logic [7:0] expected_value[5];
    expected_addr  = '{MR_RL, MR_WL, MR_WR, MR_DATA, MR_REF};
    expected_value = '{timing.t_rl, timing.t_wl, timing.t_wr, 8'h02, 8'h00};

    if (grant_cmd && grant_cmd_op == ROW_MRW) begin
      if (mrw_seen == 0) begin
        if (reset_release_cycle < 0 || now + 1 - reset_release_cycle < 900) begin
          fail($sformatf("first MRW %0d cycles after reset release", now + 1 - reset_release_cycle
               ));
        end
      end
      if (mrw_seen >= 5) begin
        fail("MRW after initialization");
      end else if (grant_cmd_arg[15:8] != expected_addr[mrw_seen] || grant_cmd_arg[7:0] != expected_value[mrw_seen]) begin
        fail($sformatf(
             "MRW %0d wrote %02h=%02h, expected %02h=%02h",
             mrw_seen,
             grant_cmd_arg[15:8],
             grant_cmd_arg[7:0],
             expected_addr[mrw_seen],
             expected_value[mrw_seen]
             ));
      end
      mrw_seen++;
      if (mrw_seen == 5) begin
        model_start   = 1'b1;
        fill_expected = 32 * ((fill_rows > 17'h10000) ? 65536 : int'(fill_rows));
      end
    end

    if (adm_valid && adm_ready && adm.kind == TXN_FILL) begin
      int key = int'({adm.addr.row, adm.addr.bank, adm.addr.col});
      if (mrw_seen < 5) fail("fill before the mode-register writes");
      if (fill_mark.exists(key)) fail($sformatf("line %0h filled twice", key));
      if (32'(adm.addr.row) >= 32'(fill_rows))
        fail($sformatf("fill of row %0d outside the fill", adm.addr.row));
      if (fill_seen > 0 && adm.addr.bank == last_fill_bank)
        fail("fill lines back to back in one bank");
      last_fill_bank = adm.addr.bank;
      fill_mark[key] = 1'b1;
      fill_seen++;
    end
  endfunction

  // quiesce, power and scrub rules, at the dut outputs of this cycle
  function automatic void check_mode_outputs();
    bit train_rise = phymstr_ack && !prev_ack_train;
    bit tset_rise = tset_ack && !prev_ack_tset;

    if (train_rise || tset_rise) begin
      if (!prev_quiet) fail("acknowledge before the channel was idle");
      // A training acknowledge rises three cycles after the quiet point, and a tick may fall
      // between the two, so the debt is checked at the quiet point.
      if (train_rise && !pay_clear_past[2]) fail("acknowledge with refresh debt unpaid");
      if (tset_rise && !pay_clear_past[0]) fail("acknowledge with refresh debt unpaid");
    end
    if (phymstr_ack && !prev_phymstr_req) fail("dfi_phymstr_ack without a request");
    if (tset_ack && !prev_tset_req) fail("chn_grp_tset_ack without a request");
    // a channel waiting for the timing-set load keeps refreshing, and holds from the load on
    if (phymstr_ack && !(hold && txq_stop)) fail("commands allowed during an acknowledged window");
    if (tset_ack && !txq_stop) fail("grants allowed during a timing-set acknowledge");
    if (tset_ack && tset_loaded && !hold) fail("commands allowed after the timing-set load");
    if (tset_ack && !tset_loaded && hold)
      fail("refresh held while waiting for the timing-set load");
    if (rd_restart != (phymstr_ack || tset_ack)) fail("read restart differs from the acknowledges");
    if (tset_load) tset_loaded = 1'b1;
    else if (!tset_ack) tset_loaded = 1'b0;
    if (train_rise) stat_train++;
    if (tset_rise) stat_tset++;
    prev_ack_train = phymstr_ack;
    prev_ack_tset = tset_ack;
    prev_phymstr_req = phymstr_req;
    prev_tset_req = tset_req;

    if (adm_valid && adm.kind == TXN_SCRUB && (scrub_hold || txq_stop || up_init_busy)) begin
      fail("scrub admitted outside normal operation");
    end
    if (scrub_hold && !(txq_stop || up_init_busy)) fail("scrub held in normal operation");
    if (in_pd && scrub_hold) fail("scrub interval held in power-down");
    if (in_sr && !scrub_hold) fail("scrub interval running in self-refresh");

    if (cmd_valid && !up_init_busy) begin
      if (cmd.op == ROW_PDX && !in_pd) fail("PDX requested outside power-down");
      if (cmd.op == ROW_SRX && !in_sr) fail("SRX requested outside self-refresh");
      if ((cmd.op == ROW_PDE || cmd.op == ROW_SRE) && (in_pd || in_sr))
        fail("entry requested in a low-power state");
      if (cmd.op == ROW_MRW) fail("MRW after initialization");
    end
    if (in_pd && pwr_state != PWR_POWER_DOWN) fail("power-down not reported");
    if (in_sr && pwr_state != PWR_SELF_REF) fail("self-refresh not reported");
    if (!in_pd && !in_sr && pwr_state != PWR_ACTIVE)
      fail($sformatf("%s reported while active", pwr_state.name()));
    if ((in_pd || in_sr) && !hold) fail("commands allowed in a low-power state");
  endfunction

  function automatic void check_mode_grants();
    if (refab_owed && grant_act) fail("ACT after SRX before the REFab");
    if (grant_refab) refab_owed = 1'b0;
    // power-down is decided only with no work in sight
    if (grant_cmd && grant_cmd_op == ROW_PDE) stat_pd++;
    if (cmd_valid && cmd.op == ROW_PDE && !pde_shown && work_before)
      fail("power-down entry with work queued");
    pde_shown   = cmd_valid && cmd.op == ROW_PDE && !cmd_ready;
    work_before = !txq_empty || ing_busy || up_req_valid || !(&bank_qempty);
    if (grant_cmd && grant_cmd_op == ROW_SRE) stat_sr++;
    if (grant_cmd && grant_cmd_op == ROW_SRX) stat_srx++;
    if (grant_cmd && grant_cmd_op == ROW_SRX && now - sre_cycle < cycles_of(
            longint'(timing.t_xs) + 1
        )) begin
      fail($sformatf("SRX %0d cycles after SRE", now - sre_cycle));
    end
  endfunction

  // registered refresh outputs against the model state and inputs of the cycle before
  function automatic void check_refresh_outputs();
    int urgent_model = 0;
    bit pb = req_cfg.ref_pb_en;
    bit chan_idle = !txq_stop && txq_empty && !ing_busy && !up_req_valid && !dp_busy;
    bit checked = req_model_on;
    for (int bank = 0; bank < NUM_BANKS && checked; bank++) begin
      bit at_limit = req_cfg.ref_en && pb && req_debt[bank] >= int'(req_cfg.ref_postpone_max);
      bit rfm_near = RfmBuilt && req_cfg.rfm_en && req_cfg.rfm_ref_decrement != 0
          && req_rfm_count[bank] >= int'(req_cfg.rfm_ref_decrement);
      bit expect_urgent = at_limit || (req_cfg.ref_en && pb && rfm_near && req_debt[bank] > -int'(req_cfg.ref_pullin_max));
      bit bank_free = req_bank_free[bank];
      bit pull_ok = req_pull_ok[bank];
      if (at_limit) urgent_model++;
      if (expect_urgent && !ref_urgent[bank]) begin
        fail($sformatf("bank %0d not urgent at debt %0d", bank, req_debt[bank]));
      end
      if (ref_urgent[bank]) begin
        stat_urgent_cycles++;
        seen_urgent[bank] = 1'b1;
      end
      if (ref_urgent[bank] && !expect_urgent)
        fail($sformatf("bank %0d urgent at debt %0d", bank, req_debt[bank]));
      if (req_cfg.ref_en && pb && req_debt[bank] > 0 && bank_free && !ref_req[bank]) begin
        fail($sformatf("idle bank %0d owes %0d refreshes without a request", bank, req_debt[bank]));
      end
      if (req_cfg.ref_en && pb && pull_ok && req_debt[bank] > -int'(req_cfg.ref_pullin_max) && !ref_req[bank]) begin
        fail($sformatf("idle channel does not pull in bank %0d at debt %0d", bank, req_debt[bank]));
      end
      if (ref_req[bank] && req_debt[bank] <= 0 && !pull_ok) begin
        fail($sformatf("bank %0d asked to refresh at debt %0d", bank, req_debt[bank]));
      end
      if (ref_req[bank] && req_debt[bank] <= -int'(req_cfg.ref_pullin_max))
        fail("pull-in past the limit");
      if (RfmBuilt) begin
        bit expect_rfm = req_cfg.rfm_en && req_cfg.rfm_threshold != 0 && req_rfm_count[bank] >= int'(req_cfg.rfm_threshold);
        if (rfm_req[bank] != expect_rfm) begin
          fail($sformatf(
               "bank %0d rfm request %0b at count %0d", bank, rfm_req[bank], req_rfm_count[bank]));
        end
      end
    end
    if (!RfmBuilt && rfm_req != '0) fail("refresh management without RFM built in");
    if (urgent_model >= 2 && !refab_req) fail("two urgent banks without an all-bank refresh");
    if (urgent_model >= 2 && refab_req) stat_refab_two++;

    // what the requests of the next cycle are registered from
    req_model_on = model_on;
    req_cfg = cfg;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      req_debt[bank] = prev_debt[bank];
      req_rfm_count[bank] = prev_rfm_count[bank];
      req_bank_free[bank] = bank_qempty[bank] && !pend_hit[bank] && !pend_miss[bank];
      req_pull_ok[bank] = chan_idle && req_bank_free[bank] && !bank_open[bank];
    end
  endfunction

  // advance the models by this cycle's reports
  function automatic void update_models();
    bit [NUM_BANKS-1:0] refreshed = onehot(refpb_done, refpb_bank) | (refab_done ? '1 : '0);
    bit [NUM_BANKS-1:0] acts = onehot(act_done, act_bank);
    bit [NUM_BANKS-1:0] rfms = onehot(rfm_done, rfm_bank);
    bit running = model_on && cfg.ref_en && !sr_frozen;

    if (grant_cmd && grant_cmd_op == ROW_SRE) sr_frozen = 1'b1;
    if (grant_cmd && grant_cmd_op == ROW_SRX) sr_frozen = 1'b0;
    if (model_on) begin
      if (refpb_done && ref_model.debt[refpb_bank] <= -int'(cfg.ref_pullin_max))
        stat_refpb_beyond++;
      ref_model.pullin = int'(cfg.ref_pullin_max);
      ref_model.cycle(rate_last, rate_now, running, refreshed);
      act_model.cycle(acts, refreshed, rfms, int'(cfg.rfm_ref_decrement), int'(cfg.rfm_threshold));
      // the device limit holds with RFM on at thresholds the device allows
      if (RfmBuilt && cfg.rfm_en && cfg.rfm_threshold != 0 && cfg.rfm_threshold <= 96
          && cfg.rfm_ref_decrement <= 80) begin
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          if (acts[bank] && act_model.device[bank] > 192) begin
            fail($sformatf(
                 "bank %0d device activation count %0d over the limit", bank, act_model.device[bank]
                 ));
          end
        end
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (!ref_model.tick_ok(bank) || !ref_model.device_ok(bank)) begin
          if (!deadline_reported[bank]) begin
            fail($sformatf(
                 "bank %0d missed its deadline: %0d refreshes, %0d ticks, %0.2f due",
                 bank,
                 ref_model.refs[bank],
                 ref_model.ticks[bank],
                 ref_model.device_due
                 ));
          end
          deadline_reported[bank] = 1'b1;
        end
        checked_deadlines++;
        if (ref_model.debt[bank] <= -int'(cfg.ref_pullin_max)) seen_pullin[bank] = 1'b1;
        prev_debt[bank] = ref_model.debt[bank];
        prev_rfm_count[bank] = act_model.count[bank];
      end
    end
    if (!model_on) ref_model.wait_start(rate_last);
    if (model_start) begin
      model_on = 1'b1;
      model_start = 1'b0;
    end
    rate_last = rate_now;

    if (grant_refpb) stat_refpb++;
    if (grant_refab) stat_refab++;
    if (grant_rfm) stat_rfm++;
    if (grant_act) stat_act++;
  endfunction

  // ------------------------------------------------------------------
  // Each cycle is decided at the falling edge from the dut's outputs, and the
  // stand-in's answers reach the dut just after the next rising edge.


  bit sim_on;

  always @(negedge clk) begin
    if (sim_on) begin
      decide();
      #10ps;
      if (scrub_taken != (scrub_valid && scrub_ready))
        fail("mnt_dp_scrub_ready does not follow the admission");
    end
  end


  always @(posedge clk) begin
    #100ps;
    if (sim_on) begin
      now++;
      apply_edge();
    end
  end

  function automatic void decide();
    bit quiet_now = bke_idle && !dp_busy;
    bit pay_clear_now = 1'b1;

    check_init_outputs();
    check_mode_outputs();
    check_refresh_outputs();
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (cfg.ref_en && prev_debt[bank] > 0) pay_clear_now = 1'b0;
    end
    txq_pick = txq_choice();
    answer();
    engine_step();
    check_init_grants();
    check_mode_grants();
    update_models();
    prev_quiet = quiet_now;
    pay_clear_past = {pay_clear_past[1:0], pay_clear_now};
  endfunction

  // tests change inputs just after the stand-in's own updates
  task automatic step();
    @(posedge clk);
    #200ps;
  endtask

  task automatic run(input int cycles);
    repeat (cycles) @(posedge clk);
    #200ps;
  endtask

  task automatic wait_until_init(input int limit);
    longint start = now;
    while (up_init_busy && now - start < longint'(limit)) step();
    if (up_init_busy) fail("initialization did not end");
  endtask

  // ------------------------------------------------------------------
  // settings and reset

  function automatic void clear_engine();
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      txq_hit[bank] = 0;
      txq_miss[bank] = 0;
      tail_valid[bank] = 1'b0;
      tail_row[bank] = 0;
      q_count[bank] = 0;
      is_open[bank] = 1'b0;
      open_row[bank] = 0;
      t_act[bank] = -1000;
      t_pre[bank] = -1000;
      busy_until[bank] = 0;
      idle_timer[bank] = 0;
      prev_debt[bank] = 0;
      prev_rfm_count[bank] = 0;
      req_debt[bank] = 0;
      req_rfm_count[bank] = 0;
      req_bank_free[bank] = 1'b0;
      req_pull_ok[bank] = 1'b0;
      deadline_reported[bank] = 1'b0;
    end
    next_row = 1;
    last_push_bank = 0;
    arrival_q = 1'b0;
    col_free = 0;
    refab_until = 0;
    cmd_until = 0;
    last_refpb = -1000;
    last_refpb_bank = 0;
    rd_busy_until = 0;
    in_pd = 1'b0;
    in_sr = 1'b0;
    sre_cycle = 0;
    refab_owed = 1'b0;
    engine_ready = 1'b0;
    grant_refpb = 1'b0;
    grant_refpb_bank = 0;
    grant_refab = 1'b0;
    grant_rfm = 1'b0;
    grant_rfm_bank = 0;
    grant_act = 1'b0;
    grant_act_bank = 0;
    grant_idle = 1'b0;
    grant_cmd = 1'b0;
    grant_cmd_op = ROW_NOP;
    grant_cmd_arg = '0;
    scrub_count = 0;
    scrub_valid = 1'b0;
    scrub_addr = '0;
    up_req_valid = 1'b0;
    offer_request = 1'b0;
    refpb_done = 1'b0;
    refpb_bank = '0;
    refab_done = 1'b0;
    rfm_done = 1'b0;
    rfm_bank = '0;
    act_done = 1'b0;
    act_bank = '0;
    bke_idle = 1'b0;
    cmd_ready = 1'b0;
    adm_ready = 1'b0;
    scrub_taken = 1'b0;
    txq_pick = -1;
    timing_cycles();
    publish();
  endfunction

  function automatic void traffic(input int new_arrive_pm, input int new_hit_pm);
    keep_loaded = 1'b0;
    arrive_pm = new_arrive_pm;
    hit_pm = new_hit_pm;
    for (int bank = 0; bank < NUM_BANKS; bank++) bank_weight[bank] = 1;
  endfunction

  function automatic void set_rate(input int rate);
    rate_now  = rate;
    temp_rate = temp_rate_e'(rate);
  endfunction

  function automatic void set_refi(input int refi_pb, input int refi, input bit pb_en);
    timing.t_refi_pb = 12'(refi_pb);
    timing.t_refi = 12'(refi);
    cfg.ref_pb_en = pb_en;
    ref_model.set_interval(longint'(refi_pb), longint'(refi), pb_en);
  endfunction

  // a core reset, then initialization with a small fill
  task automatic reset_and_init(input int rows);
    @(negedge clk);
    sim_on = 1'b0;
    rst_n  = 1'b0;
    clear_engine();
    fill_rows = 17'(rows);
    tset_req = 1'b0;
    tset_load = 1'b0;
    tset_loaded = 1'b0;
    pwr_req = PWR_ACTIVE;
    phymstr_req = 1'b0;
    dfi_init_complete = 1'b0;
    init_complete_delay = 5 + pick(40);
    model_on = 1'b0;
    req_model_on = 1'b0;
    model_start = 1'b0;
    sr_frozen = 1'b0;
    ref_model.reset(longint'(timing.t_refi_pb), longint'(timing.t_refi), cfg.ref_pb_en,
                    int'(cfg.ref_postpone_max), int'(cfg.ref_pullin_max));
    act_model.clear();
    init_complete_cycle = -1;
    reset_release_cycle = -1;
    mrw_seen = 0;
    fill_seen = 0;
    fill_expected = 0;
    fill_mark.delete();
    init_done_seen = 1'b0;
    prev_reset_n = 1'b0;
    prev_quiet = 1'b0;
    pay_clear_past = '0;
    prev_ack_train = 1'b0;
    prev_ack_tset = 1'b0;
    repeat (3) @(negedge clk);
    if (dfi_reset_n || !up_init_busy || !hold || phymstr_ack || tset_ack) fail("outputs not reset");
    rst_n = 1'b1;
    @(posedge clk);
    #200ps;
    sim_on = 1'b1;
    wait_until_init(200000);
  endtask

  // ------------------------------------------------------------------
  // scenarios

  // every rate held for a while under random bank loads, then random switching
  task automatic rates_case();
    for (int rate = 0; rate < 4; rate++) begin
      set_rate(rate);
      reset_and_init(1);
      for (int phase = 0; phase < 12; phase++) begin
        traffic(pick(3) == 0 ? 0 : 50 + pick(900), pick(1000));
        for (int bank = 0; bank < NUM_BANKS; bank++) bank_weight[bank] = pick(5);
        bank_weight[pick(NUM_BANKS)] = 1;
        run(3000 + pick(6000));
      end
    end
    for (int phase = 0; phase < 60; phase++) begin
      set_rate(pick(4));
      traffic(pick(1000), pick(1000));
      run(50 + pick(3000));
    end
  endtask

  // busy banks with row hits always waiting reach the postpone limit
  task automatic urgent_case(input int rate, input int cycles);
    cfg.ref_early_debt = 4'd15;
    cfg.rfm_en = 1'b0;
    set_rate(rate);
    reset_and_init(1);
    traffic(1000, 1000);
    keep_loaded = 1'b1;
    seen_urgent = '0;
    run(cycles);
    if (seen_urgent != '1) fail($sformatf("only banks %b reached the postpone limit", seen_urgent));
    if (ref_model.worst_debt != int'(cfg.ref_postpone_max)) begin
      fail($sformatf("worst debt %0d, expected the postpone limit", ref_model.worst_debt));
    end
    cfg.ref_early_debt = CTRL_CFG_DEFAULT.ref_early_debt;
    cfg.rfm_en = CTRL_CFG_DEFAULT.rfm_en;
  endtask

  // an idle channel pulls every bank in to the limit
  task automatic pullin_case();
    cfg.pd_en = 1'b0;
    set_rate(1);
    reset_and_init(0);
    traffic(0, 0);
    seen_pullin = '0;
    run(20000);
    if (seen_pullin != '1)
      fail($sformatf("only banks %b were pulled in to the limit", seen_pullin));
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (ref_model.debt[bank] > -int'(cfg.ref_pullin_max) + 1)
        fail($sformatf("bank %0d at debt %0d when idle", bank, ref_model.debt[bank]));
    end
    cfg.pd_en = CTRL_CFG_DEFAULT.pd_en;
  endtask

  // A limit lowered on an idle channel stops pull-in until the debt has
  // risen above it, and a raised one lets the channel pull in again.
  task automatic pullin_lower_case(input int low);
    int beyond_before;
    cfg.pd_en = 1'b0;
    set_rate(1);
    reset_and_init(0);
    traffic(0, 0);
    run(20000);
    if (seen_pullin != '1) fail("not every bank was pulled in before the limit was lowered");
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (ref_model.debt[bank] >= -low)
        fail(
            $sformatf(
            "bank %0d at debt %0d when the limit is lowered to %0d", bank, ref_model.debt[bank], low
            ));
    end

    // a refresh requested under the old limit can still be granted in the next cycle
    cfg.ref_pullin_max = 4'(low);
    run(2);
    beyond_before = stat_refpb_beyond;
    run((int'(CTRL_CFG_DEFAULT.ref_pullin_max) - low + 2) * 8 * int'(timing.t_refi_pb) / 2);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (ref_model.debt[bank] < -low || ref_model.debt[bank] > -low + 1)
        fail(
            $sformatf(
            "bank %0d at debt %0d, %0d after the limit was lowered", bank, ref_model.debt[bank], low
            ));
    end

    traffic(400, 500);
    run(20000);
    traffic(0, 0);
    run(4 * 8 * int'(timing.t_refi_pb) / 2);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (ref_model.debt[bank] < -low || ref_model.debt[bank] > -low + 1)
        fail($sformatf(
             "bank %0d at debt %0d after traffic, limit %0d", bank, ref_model.debt[bank], low));
    end
    if (stat_refpb_beyond != beyond_before)
      fail($sformatf("%0d REFpb at or below the lowered limit", stat_refpb_beyond - beyond_before));

    $display("pullin_lower: limit 8 to %0d, %0d REFpb at or below it", low,
             stat_refpb_beyond - beyond_before);

    cfg.ref_pullin_max = CTRL_CFG_DEFAULT.ref_pullin_max;
    seen_pullin = '0;
    run(20000);
    if (seen_pullin != '1) fail("not every bank was pulled in after the limit was raised");
    cfg.pd_en = CTRL_CFG_DEFAULT.pd_en;
  endtask

  // a window longer than the stated bound, but short of the deadline, leaves
  // several banks urgent at once when it ends
  task automatic two_urgent_case();
    int count_before;
    int window = (4 * int'(cfg.ref_postpone_max) - 1) * 2 * (int'(timing.t_refi_pb) / 4) / 2;
    cfg.ref_early_debt = 4'd15;
    cfg.rfm_en = 1'b0;
    set_rate(3);
    reset_and_init(1);
    traffic(1000, 1000);
    keep_loaded = 1'b1;
    stat_refab_two = 0;
    for (int round = 0; round < 3; round++) begin
      run(4000 + pick(2000));
      count_before = stat_refab;
      phymstr_req  = 1'b1;
      for (int wait_cycles = 0; wait_cycles < 20000 && !phymstr_ack; wait_cycles++) step();
      if (!phymstr_ack) fail("no training acknowledge");
      run(window - 1);
      phymstr_req = 1'b0;
      run(100);
      if (stat_refab == count_before) fail("no all-bank refresh after a long window");
    end
    if (stat_refab_two == 0) fail("two urgent banks never seen");
    run(20000);
    cfg.ref_early_debt = CTRL_CFG_DEFAULT.ref_early_debt;
    cfg.rfm_en = CTRL_CFG_DEFAULT.rfm_en;
  endtask

  // one bank takes nothing but row misses
  task automatic rfm_case();
    int issued;
    set_rate(1);
    reset_and_init(1);
    cfg.rfm_threshold = 8'd24;
    cfg.rfm_ref_decrement = 8'd6;
    traffic(300, 0);
    for (int bank = 0; bank < NUM_BANKS; bank++) bank_weight[bank] = 0;
    bank_weight[5] = 1;
    miss_only_bank = 5;
    run(40000);
    issued = stat_rfm;
    if (RfmBuilt && issued == 0) fail("no RFMpb at the threshold");
    if (!RfmBuilt && issued != 0) fail("RFMpb without RFM built in");
    cfg.rfm_threshold = CTRL_CFG_DEFAULT.rfm_threshold;
    cfg.rfm_ref_decrement = CTRL_CFG_DEFAULT.rfm_ref_decrement;
    miss_only_bank = -1;
  endtask

  // random misses on every bank below 80 activations per tREFI cause no RFMpb
  task automatic rfm_quiet_case();
    int count_before = stat_rfm;
    set_rate(1);
    reset_and_init(1);
    traffic(330, 0);
    run(200000);
    $display("activations %0d in %0d cycles, worst device count %0d", stat_act, now,
             act_model.device_worst);
    if (stat_rfm != count_before)
      fail($sformatf("%0d RFMpb below 80 activations per bank per tREFI", stat_rfm - count_before));
  endtask

  // the default interval of 438 tCK at the postpone limit for a long run
  task automatic dr15_case();
    urgent_case(1, 8 * 219 * 2000);
    $display("dr15: %0d ticks of bank 0, %0d refreshes, worst debt %0d", ref_model.ticks[0],
             ref_model.refs[0], ref_model.worst_debt);
  endtask

  // PHY training windows of the longest stated length at the highest rate
  task automatic train_case();
    int window = (int'(cfg.ref_postpone_max) - 2) * 8 * (int'(timing.t_refi_pb) / 4) / 2;
    cfg.ref_early_debt = 4'd15;
    cfg.rfm_en = 1'b0;
    set_rate(3);
    reset_and_init(1);
    traffic(1000, 1000);
    keep_loaded = 1'b1;
    for (int round = 0; round < 6; round++) begin
      longint start;
      run(3000 + pick(3000));
      phymstr_req = 1'b1;
      start = now;
      for (int wait_cycles = 0; wait_cycles < 20000 && !phymstr_ack; wait_cycles++) step();
      if (!phymstr_ack) fail("no training acknowledge");
      run(window - 1);
      phymstr_req = 1'b0;
      step();
      for (int wait_cycles = 0; wait_cycles < 20000 && phymstr_ack; wait_cycles++) step();
    end
    traffic(1000, 500);
    for (int round = 0; round < 20; round++) begin
      run(pick(4000));
      phymstr_req = 1'b1;
      for (int wait_cycles = 0; wait_cycles < 20000 && !phymstr_ack; wait_cycles++) step();
      if (!phymstr_ack) fail("no training acknowledge");
      run(pick(window));
      phymstr_req = 1'b0;
      for (int wait_cycles = 0; wait_cycles < 100 && phymstr_ack; wait_cycles++) step();
    end
    $display("train: window %0d cycles, worst debt %0d", window, ref_model.worst_debt);
    cfg.ref_early_debt = CTRL_CFG_DEFAULT.ref_early_debt;
    cfg.rfm_en = CTRL_CFG_DEFAULT.rfm_en;
  endtask

  // power-down, self-refresh and timing-set updates
  task automatic power_case();
    int sr_before;
    set_rate(1);
    reset_and_init(1);

    // power-down on idle, left on requests and owed refreshes
    traffic(5, 500);
    run(30000);
    if (stat_pd == 0) fail("no power-down on idle");
    traffic(0, 0);
    run(20000);

    // forced self-refresh, then released
    sr_before = stat_sr;
    traffic(300, 500);
    run(2000);
    traffic(0, 0);
    pwr_req = PWR_SELF_REF;
    run(3000);
    if (stat_sr == sr_before) fail("no self-refresh entry on request");
    if (pwr_state != PWR_SELF_REF) fail("self-refresh not reached");
    run(5000);
    pwr_req = PWR_ACTIVE;
    run(2000);
    if (pwr_state == PWR_SELF_REF) fail("self-refresh not left when the request dropped");

    // a request wakes a forced self-refresh
    pwr_req = PWR_SELF_REF;
    run(2000);
    traffic(50, 500);
    run(400);
    traffic(0, 0);
    run(4000);
    pwr_req = PWR_ACTIVE;
    run(1000);

    // a request right after SRE waits for the self-refresh residency
    pwr_req = PWR_SELF_REF;
    for (int wait_cycles = 0; wait_cycles < 5000 && pwr_state != PWR_SELF_REF; wait_cycles++)
      step();
    if (pwr_state != PWR_SELF_REF) fail("self-refresh not reached");
    sr_before = stat_srx;
    traffic(1000, 500);
    run(20);
    traffic(0, 0);
    run(1000);
    if (stat_srx == sr_before) fail("self-refresh not left for a request");
    if (!txq_empty) fail("requests left waiting in self-refresh");
    pwr_req = PWR_ACTIVE;
    run(1000);

    // self-refresh after the idle limit
    cfg.sr_en   = 1'b1;
    cfg.sr_idle = 16'd3000;
    sr_before   = stat_sr;
    run(12000);
    if (stat_sr == sr_before) fail("no self-refresh after the idle limit");
    traffic(100, 500);
    run(5000);
    cfg.sr_en = 1'b0;
    traffic(0, 0);
    run(2000);

    // forced power-down with power-down off
    cfg.pd_en = 1'b0;
    pwr_req   = PWR_POWER_DOWN;
    run(3000);
    if (pwr_state != PWR_POWER_DOWN) fail("no power-down on request");
    pwr_req = PWR_ACTIVE;
    run(200);
    if (pwr_state != PWR_ACTIVE) fail("power-down not left when the request dropped");
    cfg.pd_en = CTRL_CFG_DEFAULT.pd_en;

    // timing-set update under traffic, with a larger interval
    traffic(600, 500);
    run(3000);
    tset_req = 1'b1;
    for (int wait_cycles = 0; wait_cycles < 20000 && !tset_ack; wait_cycles++) step();
    if (!tset_ack) fail("no timing-set acknowledge");
    set_refi(300 + pick(200), 3000 + pick(1000), 1'b1);
    step();
    tset_load = 1'b1;
    step();
    tset_load = 1'b0;
    tset_req  = 1'b0;
    for (int wait_cycles = 0; wait_cycles < 100 && tset_ack; wait_cycles++) step();
    run(20000);

    // a training request while powered down
    traffic(0, 0);
    run(3000);
    phymstr_req = 1'b1;
    for (int wait_cycles = 0; wait_cycles < 20000 && !phymstr_ack; wait_cycles++) step();
    if (!phymstr_ack) fail("no training acknowledge in power-down");
    run(500);
    phymstr_req = 1'b0;
    run(3000);
  endtask

  // Patrol reads on an idle channel with power-down on. Each read falls due in power-down, wakes
  // the channel and is admitted after PDX and tXP, and the channel sleeps again before the next.
  task automatic scrub_power_down_case();
    longint interval = 300;
    longint window = 3500;
    longint reads;
    int entries;
    bit woke;
    longint due_cycle;
    longint pdx_cycle;
    longint last_read;

    set_rate(1);
    reset_and_init(1);
    traffic(0, 0);
    cfg.pd_idle = 10'd32;
    cfg.scrub_interval = 16'(interval);

    // refresh off first, so that every exit is the scrubber's
    for (int pass = 0; pass < 2; pass++) begin
      cfg.ref_en   = pass == 1;
      cfg.scrub_en = 1'b0;
      scrub_period = 0;
      run(200);
      for (int wait_cycles = 0; wait_cycles < 5000 && !in_pd; wait_cycles++) step();
      if (!in_pd) fail("no power-down on idle");
      cfg.scrub_en = 1'b1;
      scrub_count = 0;
      scrub_period = int'(interval);
      reads = 0;
      entries = 0;
      woke = 1'b0;
      due_cycle = -1;
      pdx_cycle = -1;
      last_read = -1;
      for (longint cycle = 0; cycle < window; cycle++) begin
        step();
        if (scrub_valid && in_pd && due_cycle < 0) due_cycle = now;
        if (grant_cmd && grant_cmd_op == ROW_PDE) entries++;
        if (grant_cmd && grant_cmd_op == ROW_PDX) begin
          pdx_cycle = now;
          if (due_cycle >= 0) begin
            woke = 1'b1;
            if (now - due_cycle > 2)
              fail($sformatf("PDX %0d cycles after the scrub request", now - due_cycle));
          end
        end
        if (scrub_taken) begin
          reads++;
          if (pass == 0 && !woke) fail("patrol read without a power-down exit for it");
          if (pass == 0 && now - pdx_cycle > c_xp + 3) begin
            fail($sformatf("patrol read %0d cycles after PDX", now - pdx_cycle));
          end
          if (pass == 0 && last_read >= 0 && now - last_read > interval + c_xp + 6) begin
            fail($sformatf(
                 "patrol reads %0d cycles apart at an interval of %0d", now - last_read, interval));
          end
          if (last_read >= 0 && entries == 0) fail("no power-down between two patrol reads");
          last_read = now;
          entries = 0;
          woke = 1'b0;
          due_cycle = -1;
        end
      end
      $display("scrub_power_down: refresh %0s, %0d patrol reads in %0d cycles",
               pass == 1 ? "on" : "off", reads, window);
      if (reads < window / (interval + c_xp + 6) || reads > window / interval + 1) begin
        fail($sformatf(
             "%0d patrol reads in %0d cycles at an interval of %0d", reads, window, interval));
      end
    end

    scrub_period = 0;
    cfg.ref_en = CTRL_CFG_DEFAULT.ref_en;
    cfg.pd_idle = CTRL_CFG_DEFAULT.pd_idle;
    cfg.scrub_en = CTRL_CFG_DEFAULT.scrub_en;
    cfg.scrub_interval = CTRL_CFG_DEFAULT.scrub_interval;
  endtask

  longint due_waits;

  // An idle channel with patrol reads, watched until SRE. The idle count starts when the channel
  // is first empty and a request holds it until the channel is next empty. With offer set, one
  // request follows the admission of a patrol read, while its line is still in the bank queue.
  task automatic watch_self_refresh(input bit offer, output longint count_start,
                                    output longint offered_at, output longint sre_at);
    longint interval = longint'(cfg.scrub_interval);
    longint sr_idle = longint'(cfg.sr_idle);
    longint pd_idle = longint'(cfg.pd_idle);
    longint read_slack = 2 * c_xp + 12;
    longint entry_bound = c_xp + 12 + (cfg.ref_en ? NUM_BANKS * c_rrefd : 0);
    longint pd_bound = 3;
    longint limit = sr_idle + 2 * interval;
    longint count_from = -1;
    longint last_read = now;
    longint ready_run = 0;
    longint pd_run = 0;
    longint worst_ready = 0;
    longint worst_gap = 0;
    longint due_busy = 0;
    int owed_hold = 0;
    int reads = 0;
    int entries = 1;
    bit empty;
    bit ready;
    bit due;
    bit pd_ready;
    bit requested = 1'b0;

    offered_at = -1;
    sre_at = -1;
    for (longint cycle = 0; cycle < limit && !in_sr; cycle++) begin
      step();

      // patrol reads, each admitted soon after it falls due
      if (grant_cmd && grant_cmd_op == ROW_PDE) entries++;
      if (scrub_taken) begin
        reads++;
        if (now - last_read > worst_gap) worst_gap = now - last_read;
        if (now - last_read > interval + read_slack) begin
          fail($sformatf(
               "patrol reads %0d cycles apart at an interval of %0d", now - last_read, interval));
        end
        if (cfg.pd_en && entries == 0) fail("no power-down between two patrol reads");
        last_read = now;
        entries = 0;
        if (offer && !requested) begin
          offer_request = 1'b1;
          requested = 1'b1;
        end
      end
      if (up_req_valid && offered_at < 0) begin
        offered_at = now;
        if (queues_empty()) fail("patrol line gone from its bank queue when the request came");
      end

      // idle count
      empty = txq_empty && !ing_busy && !up_req_valid && !dp_busy && bke_idle;
      if (up_req_valid) count_from = -1;
      else if (count_from < 0 && empty) count_from = now;
      owed_hold = owed_hold > 0 ? owed_hold - 1 : 0;
      if (refab_req || rfm_req != '0) owed_hold = 3;
      for (int bank = 0; bank < NUM_BANKS; bank++) if (ref_model.debt[bank] > 0) owed_hold = 3;

      // self-refresh as soon as the channel is idle for entry once the count is due
      ready = empty && !scrub_valid;
      due = count_from >= 0 && now - count_from >= sr_idle;
      if (due && !empty) due_busy++;
      if (due && ready) ready_run++;
      else ready_run = 0;
      if (ready_run > worst_ready) worst_ready = ready_run;
      if (ready_run == entry_bound + 1) begin
        fail($sformatf("no SRE %0d cycles after the channel was idle for entry, idle count %0d",
                       ready_run, now - count_from));
      end

      // power-down again as soon as the channel is idle for entry
      pd_ready = cfg.pd_en && ready && owed_hold == 0 && count_from >= 0
          && now - count_from >= pd_idle + 2 && now - count_from < sr_idle - 2 && !in_pd
          && !txq_stop;
      if (pd_ready && !(cmd_valid && cmd.op == ROW_PDE)) pd_run++;
      else pd_run = 0;
      if (pd_run == pd_bound + 1) begin
        fail($sformatf("no PDE %0d cycles after the channel was idle for entry, idle count %0d",
                       pd_run, now - count_from));
      end
    end

    count_start = count_from;
    due_waits += due_busy;
    if (in_sr) begin
      sre_at = sre_cycle;
      if (scrub_valid) fail("SRE with a patrol read waiting");
      if (!queues_empty() || !all_closed() || sre_cycle < rd_busy_until)
        fail("SRE with a line still in the channel");
      if (count_from < 0 || sre_cycle - count_from < sr_idle) begin
        fail($sformatf("SRE %0d cycles after the channel was empty, sr_idle %0d",
                       sre_cycle - count_from, sr_idle));
      end
    end
    $display(
        "scrub_self_refresh: %0d patrol reads, widest gap %0d, count due for %0d cycles with a line in the channel, idle for entry %0d cycles before SRE",
        reads, worst_gap, due_busy, worst_ready);
  endtask

  // Patrol reads at an interval below sr_idle on an idle channel with self-refresh on idle, with
  // power-down off and on and refresh off and on. The reads do not restart the idle count, so
  // SRE comes sr_idle after initialization once the last read has left.
  task automatic scrub_self_refresh_case();
    longint interval = 300;
    longint init_end;
    longint count_start;
    longint offered_at;
    longint sre_at;
    longint bound;
    int taken;

    set_rate(1);
    traffic(0, 0);
    due_waits = 0;
    for (int pass = 0; pass < 4; pass++) begin
      cfg.pd_en = pass >= 2;
      cfg.ref_en = pass % 2 == 1;
      cfg.pd_idle = 10'd32;
      cfg.sr_en = 1'b1;
      // The count falls due while the eighth patrol read is in the channel. With power-down on,
      // each read comes two cycles later for its wake.
      cfg.sr_idle = 16'(8 * (interval + (cfg.pd_en ? 2 : 0)) + 2 + pick(16));
      cfg.scrub_en = 1'b1;
      cfg.scrub_interval = 16'(interval);
      scrub_period = int'(interval);
      reset_and_init(1);
      init_end = now;

      // A patrol read that falls due as the count reaches sr_idle is served first. It waits for
      // PDX and tXP, possibly for a REFpb pulled in on its bank, then for tRCD, the read return
      // of 14 cycles and the page idle close, and the entry follows.
      bound = 2 * c_xp + 12 + (cfg.ref_en ? c_rfc_pb : 0) + c_rcd + 16 + longint'(cfg.page_idle_close)
          + c_xp + 12 + (cfg.ref_en ? NUM_BANKS * c_rrefd : 0);

      watch_self_refresh(1'b0, count_start, offered_at, sre_at);
      if (sre_at < 0) begin
        fail($sformatf("no SRE %0d cycles after initialization, sr_idle %0d", now - init_end,
                       cfg.sr_idle));
      end else begin
        if (sre_at - init_end > longint'(cfg.sr_idle) + bound) begin
          fail($sformatf("SRE %0d cycles after initialization, sr_idle %0d and bound %0d",
                         sre_at - init_end, cfg.sr_idle, bound));
        end
        $display(
            "scrub_self_refresh: power-down %0s, refresh %0s, SRE %0d cycles after initialization, sr_idle %0d, bound %0d",
            cfg.pd_en ? "on" : "off", cfg.ref_en ? "on" : "off", sre_at - init_end,
            cfg.sr_idle, bound);

        // self-refresh holds the scrubber
        taken = stat_scrub;
        run(3 * int'(interval));
        if (!in_sr) fail("self-refresh left with no request");
        if (stat_scrub != taken) fail("patrol read admitted in self-refresh");
      end

      // back to normal operation, then a request while a patrol line waits in its bank queue
      cfg.sr_en = 1'b0;
      for (int wait_cycles = 0; wait_cycles < 4000 && (in_sr || txq_stop); wait_cycles++) step();
      if (in_sr || txq_stop) fail("self-refresh not left after sr_en fell");
      cfg.sr_en = 1'b1;
      watch_self_refresh(1'b1, count_start, offered_at, sre_at);
      if (offered_at < 0) begin
        fail("no patrol read to offer a request behind");
      end else if (sre_at < 0) begin
        fail($sformatf("no SRE %0d cycles after the request", now - offered_at));
      end else begin
        if (sre_at - count_start > longint'(cfg.sr_idle) + bound) begin
          fail($sformatf("SRE %0d cycles after the channel was empty, sr_idle %0d and bound %0d",
                         sre_at - count_start, cfg.sr_idle, bound));
        end
        $display(
            "scrub_self_refresh: request %0d cycles before the channel was empty, SRE %0d cycles after it",
            count_start - offered_at, sre_at - count_start);
      end

      cfg.sr_en = 1'b0;
      for (int wait_cycles = 0; wait_cycles < 4000 && (in_sr || txq_stop); wait_cycles++) step();
    end

    if (due_waits == 0) fail("the idle count never fell due with a line in the channel");
    scrub_period = 0;
    cfg.ref_en = CTRL_CFG_DEFAULT.ref_en;
    cfg.pd_en = CTRL_CFG_DEFAULT.pd_en;
    cfg.pd_idle = CTRL_CFG_DEFAULT.pd_idle;
    cfg.sr_en = CTRL_CFG_DEFAULT.sr_en;
    cfg.sr_idle = CTRL_CFG_DEFAULT.sr_idle;
    cfg.scrub_en = CTRL_CFG_DEFAULT.scrub_en;
    cfg.scrub_interval = CTRL_CFG_DEFAULT.scrub_interval;
  endtask

  // all-bank mode
  task automatic all_bank_case();
    cfg.ref_pb_en = 1'b0;
    set_rate(3);
    reset_and_init(1);
    for (int phase = 0; phase < 10; phase++) begin
      traffic(pick(1000), pick(1000));
      run(5000 + pick(5000));
    end
    if (stat_refab == 0) fail("no REFab in all-bank mode");
    cfg.ref_pb_en = 1'b1;
  endtask

  // everything at once, with refresh switched off for a while
  task automatic random_case(input int phases);
    reset_and_init(pick(3));
    for (int phase = 0; phase < phases; phase++) begin
      int what = pick(12);
      traffic(pick(4) == 0 ? 0 : pick(1000), pick(1000));
      for (int bank = 0; bank < NUM_BANKS; bank++) bank_weight[bank] = 1 + pick(4);
      if (what == 0) set_rate(pick(4));
      if (what == 1) begin
        scrub_period = pick(3) == 0 ? 0 : 200 + pick(2000);
        cfg.scrub_en = scrub_period > 0;
        cfg.scrub_interval = 16'(scrub_period);
      end
      if (what == 2) begin
        phymstr_req = 1'b1;
        run(100 + pick(2000));
        phymstr_req = 1'b0;
      end
      if (what == 3) begin
        tset_req = 1'b1;
        run(20 + pick(200));
        tset_req = 1'b0;
      end
      if (what == 4) pwr_req = pwr_state_e'(pick(3));
      if (what == 5) cfg.pd_en = chance(500);
      if (what == 6) cfg.ref_early_debt = 4'(1 + pick(9));
      if (what == 7) cfg.rfm_threshold = 8'(pick(4) == 0 ? 0 : 20 + pick(77));
      // refresh off, with a training window that must not wait for debt
      if (what == 8) begin
        cfg.ref_en = 1'b0;
        run(pick(3000));
        phymstr_req = 1'b1;
        for (int wait_cycles = 0; wait_cycles < 2000 && !phymstr_ack; wait_cycles++) step();
        if (!phymstr_ack) fail("no training acknowledge with refresh off");
        run(pick(200));
        phymstr_req = 1'b0;
        cfg.ref_en  = 1'b1;
      end
      if (what == 9) cfg.sr_en = chance(500);
      if (what == 10) cfg.ref_pullin_max = 4'(pick(9));
      run(1000 + pick(8000));
    end
    pwr_req = PWR_ACTIVE;
    scrub_period = 0;
    cfg.scrub_en = CTRL_CFG_DEFAULT.scrub_en;
    cfg.ref_pullin_max = CTRL_CFG_DEFAULT.ref_pullin_max;
  endtask

  // core reset during the fill and under traffic
  task automatic reset_case();
    reset_and_init(2);
    traffic(500, 500);
    run(5000);
    reset_and_init(3);
    run(1000);
    @(negedge clk);
    sim_on = 1'b0;
    rst_n  = 1'b0;
    @(negedge clk);
    if (!up_init_busy || dfi_reset_n || refab_req || ref_req != '0 || ref_urgent != '0 || phymstr_ack) begin
      fail("outputs not reset");
    end
    reset_and_init(1);
    run(5000);
  endtask

  // ------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    void'($urandom(seed));
    errors = 0;
    now = 0;
    ref_model = new();
    act_model = new();
    timing = TIMING_DEFAULT;
    cfg = CTRL_CFG_DEFAULT;
    temp_rate = TEMP_RATE_1X;
    rate_now = 1;
    miss_only_bank = -1;
    scrub_period = 0;
    traffic(0, 0);
    stat_refpb = 0;
    stat_refab = 0;
    stat_rfm = 0;
    stat_act = 0;
    stat_pd = 0;
    stat_sr = 0;
    stat_srx = 0;
    stat_train = 0;
    stat_tset = 0;
    stat_scrub = 0;
    stat_urgent_cycles = 0;
    stat_refab_two = 0;
    checked_deadlines = 0;
    seen_urgent = '0;
    seen_pullin = '0;
    stat_refpb_beyond = 0;
    rst_n = 1'b0;
    sim_on = 1'b0;
    clear_engine();
    fill_rows = 17'd1;
    tset_req = 1'b0;
    pwr_req = PWR_ACTIVE;
    phymstr_req = 1'b0;
    dfi_init_complete = 1'b0;

    case (test_name)
      "rates": rates_case();
      "urgent": urgent_case(3, 200000);
      "pullin": pullin_case();
      "pullin_lower": pullin_lower_case(2 + pick(5));
      "two_urgent": two_urgent_case();
      "rfm": rfm_case();
      "rfm_quiet": rfm_quiet_case();
      "dr15": dr15_case();
      "train": train_case();
      "power": power_case();
      "scrub_power_down": scrub_power_down_case();
      "scrub_self_refresh": scrub_self_refresh_case();
      "all_bank": all_bank_case();
      "random": random_case(60);
      "reset": reset_case();
      default: begin
        reset_case();
        rates_case();
        urgent_case(3, 100000);
        pullin_case();
        pullin_lower_case(2);
        two_urgent_case();
        rfm_case();
        train_case();
        power_case();
        scrub_power_down_case();
        scrub_self_refresh_case();
        all_bank_case();
        random_case(30);
      end
    endcase

    $display(
        "refpb %0d refab %0d rfm %0d act %0d pd %0d sr %0d train %0d tset %0d scrub %0d urgent cycles %0d",
        stat_refpb, stat_refab, stat_rfm, stat_act, stat_pd, stat_sr, stat_train, stat_tset,
        stat_scrub, stat_urgent_cycles);
    $display("worst debt %0d, deadline checks %0d", ref_model.worst_debt, checked_deadlines);
    if (checked_deadlines == 0) fail("no deadline was checked");
    if (errors == 0) $display("PASS: %s, seed %0d, %0d cycles", test_name, seed, now);
    else $fatal(1, "FAIL: %s, %0d errors", test_name, errors);
    $finish;
  end

endmodule
