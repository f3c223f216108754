module lbn_cmd_sched
  import lbn_pkg::*;
#(
    localparam int unsigned TurnWidth = 5
) (
    input logic clk,
    input logic rst_n,

    input timing_t grp_chn_timing,
    input logic    grp_chn_tset_load,

    // bank requests
    input logic  [NUM_BANKS-1:0] eng_sch_head_load,
    input logic  [NUM_BANKS-1:0] eng_sch_act_req,
    input row_t  [NUM_BANKS-1:0] eng_sch_act_row,
    input logic                  eng_sch_push_act_req,
    input bank_t                 eng_sch_push_act_bank,
    input row_t                  eng_sch_push_act_row,
    input logic  [NUM_BANKS-1:0] eng_sch_pre_req,
    input logic  [NUM_BANKS-1:0] eng_sch_ref_req,
    input logic  [NUM_BANKS-1:0] eng_sch_ref_rfm,
    input logic  [NUM_BANKS-1:0] eng_sch_ref_urgent,
    input logic                  eng_sch_prea_req,
    input logic                  eng_sch_refab_req,
    input logic  [NUM_BANKS-1:0] eng_sch_open,
    input logic  [NUM_BANKS-1:0] eng_sch_col_req,
    input logic  [NUM_BANKS-1:0] eng_sch_col_write,
    input logic  [NUM_BANKS-1:0] eng_sch_col_critical,
    input logic  [NUM_BANKS-1:0] eng_sch_ap_policy,
    input lcol_t [NUM_BANKS-1:0] eng_sch_col_lcol,
    input logic  [NUM_BANKS-1:0] eng_sch_idle_hold,
    input logic  [          7:0] eng_sch_idle_close,
    input logic  [TurnWidth-1:0] eng_sch_turn_max,
    input logic                  eng_sch_qos_en,
    input logic  [          3:0] eng_sch_qos_run_max,

    // late stops, applied to the picks
    input logic                 eng_sch_hold,
    input logic [NUM_BANKS-1:0] eng_sch_act_stop,
    input logic                 eng_sch_rd_block,

    // maintenance command port
    input  logic     mnt_bke_cmd_valid,
    output logic     bke_mnt_cmd_ready,
    input  mnt_cmd_t mnt_bke_cmd,

    // grants
    output logic [NUM_BANKS-1:0] sch_eng_act,
    output logic [NUM_BANKS-1:0] sch_eng_pre,
    output logic                 sch_eng_prea,
    output logic [NUM_BANKS-1:0] sch_eng_ref,
    output logic                 sch_eng_refab,
    output logic [NUM_BANKS-1:0] sch_eng_line,
    output logic                 sch_eng_line_slot,
    output logic [NUM_BANKS-1:0] sch_eng_ap,
    output logic                 sch_eng_col_busy,
    output logic [NUM_BANKS-1:0] sch_eng_idle_done,

    // dfi command registers
    output row_cmd_t dfi_row_cmd_p0,
    output row_cmd_t dfi_row_cmd_p1,
    output col_cmd_t dfi_col_cmd_p0,
    output col_cmd_t dfi_col_cmd_p1
);

  function automatic logic [NUM_BANKS-1:0] lowest(input logic [NUM_BANKS-1:0] request);
    return request & (~request + NUM_BANKS'(1));
  endfunction

  function automatic bank_t encode(input logic [NUM_BANKS-1:0] onehot);
    bank_t index;
    index = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (onehot[bank]) index = index | bank_t'(bank);
    end
    return index;
  endfunction

  // timing engine
  logic [NUM_BANKS-1:0][1:0] act_ok;
  logic [1:0] act_channel_ok;
  logic [NUM_BANKS-1:0][1:0] pre_ok;
  logic [1:0] prea_ok;
  logic [NUM_BANKS-1:0][1:0] ref_ok;
  logic [NUM_BANKS-1:0][1:0] rd_ok;
  logic [NUM_BANKS-1:0][1:0] wr_ok;
  logic [NUM_BANKS-1:0][1:0] bank_rest;
  logic ap_ok;
  logic [1:0] cmd_ok;

  logic maint_valid;
  logic [NUM_BANKS-1:0] act_grant;
  logic act_slot;
  logic [NUM_BANKS-1:0] pre_grant;
  logic pre_slot;
  logic prea_grant;
  logic [NUM_BANKS-1:0] ref_grant;
  logic [NUM_BANKS-1:0] refpb_grant;
  logic [NUM_BANKS-1:0] rfm_grant;
  logic refab_grant;
  logic mrw_grant;
  logic pdx_grant;
  logic sre_grant;
  logic srx_grant;
  logic maint_slot;
  logic [NUM_BANKS-1:0] line_grant;
  logic line_valid;
  logic line_slot;
  logic line_write;
  logic [NUM_BANKS-1:0] ap_grant;

  // column bus: atoms of the current line still to place
  logic [1:0] col_left_q;
  logic [1:0] col_atom_q;
  bank_t col_bank_q;
  lcol_t col_lcol_q;
  logic col_write_q;
  logic col_slot_q;
  logic col_new_q;
  logic col_ap_q;

  lbn_timing u_timing (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .grp_chn_timing        (grp_chn_timing),
      .grp_chn_tset_load     (grp_chn_tset_load),
      .sch_tim_act           (act_grant),
      .sch_tim_act_slot      (act_slot),
      .sch_tim_pre           (pre_grant),
      .sch_tim_pre_slot      (pre_slot),
      .sch_tim_prea          (prea_grant ? eng_sch_open : '0),
      .sch_tim_ref           (refpb_grant),
      .sch_tim_rfm           (rfm_grant),
      .sch_tim_refab         (refab_grant),
      .sch_tim_mrw           (mrw_grant),
      .sch_tim_pdx           (pdx_grant),
      .sch_tim_sre           (sre_grant),
      .sch_tim_srx           (srx_grant),
      .sch_tim_maint_valid   (maint_valid),
      .sch_tim_maint_slot    (maint_slot),
      .sch_tim_line          (line_valid),
      .sch_tim_line_slot     (line_slot),
      .sch_tim_line_write    (line_write),
      .sch_tim_ap            (ap_grant),
      .sch_tim_started       (col_new_q),
      .sch_tim_started_bank  (col_bank_q),
      .sch_tim_started_slot  (col_slot_q),
      .sch_tim_started_write (col_write_q),
      .sch_tim_idle_hold     (eng_sch_idle_hold),
      .sch_tim_idle_close    (eng_sch_idle_close),
      .tim_sch_act_ok        (act_ok),
      .tim_sch_act_channel_ok(act_channel_ok),
      .tim_sch_pre_ok        (pre_ok),
      .tim_sch_prea_ok       (prea_ok),
      .tim_sch_ref_ok        (ref_ok),
      .tim_sch_rd_ok         (rd_ok),
      .tim_sch_wr_ok         (wr_ok),
      .tim_sch_bank_rest     (bank_rest),
      .tim_sch_ap_ok         (ap_ok),
      .tim_sch_cmd_ok        (cmd_ok),
      .tim_sch_idle_done     (sch_eng_idle_done)
  );

  // admission order of the heads
  bank_order_t older_q;

  // Banks whose heads change in the same cycle are ordered by index.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_q <= '0;
    end else if (|eng_sch_head_load) begin
      for (int first = 0; first < NUM_BANKS; first++) begin
        for (int second = first + 1; second < NUM_BANKS; second++) begin
          if (eng_sch_head_load[first] && eng_sch_head_load[second]) older_q[first][second] <= 1'b1;
          else if (eng_sch_head_load[first]) older_q[first][second] <= 1'b0;
          else if (eng_sch_head_load[second]) older_q[first][second] <= 1'b1;
        end
      end
    end
  end

  // power state seen on the bus
  logic power_down_q;
  logic self_refresh_q;
  logic asleep;

  assign asleep = power_down_q || self_refresh_q;

  // maintenance candidates
  logic [1:0] prea_cand;
  logic [1:0] refab_cand;
  logic [NUM_BANKS-1:0] ref_cand0;
  logic [NUM_BANKS-1:0] ref_cand1;
  logic [1:0] all_rest;
  logic [1:0] maint_any;

  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      all_rest[slot] = 1'b1;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        all_rest[slot] = all_rest[slot] && bank_rest[bank][slot];
      end
      prea_cand[slot]  = eng_sch_prea_req && !asleep && prea_ok[slot];
      refab_cand[slot] = eng_sch_refab_req && !asleep && all_rest[slot];
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      ref_cand0[bank] = eng_sch_ref_req[bank] && !asleep && ref_ok[bank][0];
      ref_cand1[bank] = eng_sch_ref_req[bank] && !asleep && ref_ok[bank][1];
    end
    maint_any[0] = prea_cand[0] || refab_cand[0] || |ref_cand0;
    maint_any[1] = prea_cand[1] || refab_cand[1] || |ref_cand1;
  end

  // maintenance pick: PREA or REFab, then urgent REFpb/RFMpb
  logic maint_pick_slot;
  logic maint_prea;
  logic maint_refab;
  logic [NUM_BANKS-1:0] maint_ref;
  logic maint_exclusive;
  logic [NUM_BANKS-1:0] ref_pick_set;
  logic [NUM_BANKS-1:0] ref_urgent_set;

  always_comb begin
    maint_valid = |maint_any;
    maint_pick_slot = !maint_any[0];
    ref_pick_set = maint_pick_slot ? ref_cand1 : ref_cand0;
    ref_urgent_set = ref_pick_set & eng_sch_ref_urgent;
    maint_prea = maint_valid && prea_cand[maint_pick_slot];
    maint_refab = maint_valid && !maint_prea && refab_cand[maint_pick_slot];
    maint_ref = '0;
    if (maint_valid && !maint_prea && !maint_refab) begin
      maint_ref = lowest(|ref_urgent_set ? ref_urgent_set : ref_pick_set);
    end
    maint_exclusive = maint_prea || maint_refab;
  end

  // The command port needs every bank closed and at rest, so it meets no
  // line or precharge. It goes ahead of the rest of the row bus, which it
  // stops late, because its valid may come late in the cycle.
  logic cmd_legal;
  logic [1:0] cmd_cand;
  logic cmd_go;
  logic cmd_slot;

  always_comb begin
    case (mnt_bke_cmd.op)
      ROW_MRW, ROW_PDE, ROW_SRE: cmd_legal = !asleep;
      ROW_PDX: cmd_legal = power_down_q;
      ROW_SRX: cmd_legal = self_refresh_q;
      default: cmd_legal = 1'b0;
    endcase
    for (int slot = 0; slot < 2; slot++) begin
      cmd_cand[slot] = cmd_legal && !(|eng_sch_open) && col_left_q == '0 && all_rest[slot]
          && cmd_ok[slot];
    end
    cmd_go   = mnt_bke_cmd_valid && |cmd_cand;
    cmd_slot = !cmd_cand[0];
  end

  // Activate pick: the oldest head ready in either slot, in p0 if it can go
  // there. A head ready in p0 is also ready in p1, so one age pick serves both
  // slots. The channel's own flags are the same for every bank and join after
  // the pick. The bypassed push goes only when no head is ready, which keeps
  // the late push off the head pick.
  logic [NUM_BANKS-1:0] act_cand0;
  logic [NUM_BANKS-1:0] act_cand1;
  logic [NUM_BANKS-1:0] push_onehot;
  logic [1:0] push_timing_ok;
  logic [1:0] push_ok;
  logic act_valid;
  logic [1:0] head_take;
  logic [1:0] push_take;
  logic act_from_push;
  logic [NUM_BANKS-1:0] act_oldest;
  logic [NUM_BANKS-1:0] act_pick;
  row_t act_row;

  always_comb begin
    push_onehot = '0;
    push_onehot[eng_sch_push_act_bank] = 1'b1;
    push_timing_ok = act_ok[eng_sch_push_act_bank] & act_channel_ok;
    push_ok = push_timing_ok & {2{eng_sch_push_act_req}};
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      act_cand0[bank] = eng_sch_act_req[bank] && act_ok[bank][0];
      act_cand1[bank] = eng_sch_act_req[bank] && act_ok[bank][1];
    end

    act_oldest = bank_oldest(act_cand1, older_q);
    act_from_push = !(|act_cand1);
    act_valid = !maint_valid && !asleep && (act_from_push ? push_ok[1] : act_channel_ok[1]);
    act_slot = act_from_push ? !push_ok[0] : !(act_channel_ok[0] && |(act_oldest & act_cand0));
    act_pick = act_oldest;

    // row slots the ACT takes, for a head and for a requested push
    head_take = '0;
    if (!maint_valid && !asleep && act_channel_ok[1]) begin
      head_take[!(act_channel_ok[0]&&|(act_oldest&act_cand0))] = 1'b1;
    end
    push_take = '0;
    if (!maint_valid && !asleep && push_timing_ok[1]) begin
      push_take[!push_timing_ok[0]] = 1'b1;
    end

    act_row = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (act_pick[bank]) act_row = act_row | eng_sch_act_row[bank];
    end
    if (act_from_push) begin
      act_pick = push_onehot;
      act_row  = eng_sch_push_act_row;
    end
  end

  // Precharge pick in a slot left free. The push request settles late, so
  // the pick is made both with and without the bypassed ACT and selected by
  // the request.
  typedef struct packed {
    logic valid;
    logic slot;
    logic [NUM_BANKS-1:0] pick;
  } pre_choice_t;

  logic [1:0] maint_take;
  logic [1:0] act_take_pushed;
  logic [1:0] act_take_idle;
  logic [NUM_BANKS-1:0] pre_cand0;
  logic [NUM_BANKS-1:0] pre_cand1;
  pre_choice_t pre_pushed;
  pre_choice_t pre_idle;
  logic pre_valid;
  logic [NUM_BANKS-1:0] pre_pick;

  function automatic pre_choice_t pre_choose(input logic [1:0] row_free,
                                             input logic [NUM_BANKS-1:0] cand0,
                                             input logic [NUM_BANKS-1:0] cand1);
    pre_choice_t choice;
    choice = '0;
    if (row_free[0] && |cand0) begin
      choice.valid = 1'b1;
      choice.pick  = lowest(cand0);
    end else if (row_free[1] && |cand1) begin
      choice.valid = 1'b1;
      choice.slot  = 1'b1;
      choice.pick  = lowest(cand1);
    end
    return choice;
  endfunction

  always_comb begin
    maint_take[0]   = maint_exclusive || (maint_valid && !maint_pick_slot);
    maint_take[1]   = maint_exclusive || (maint_valid && maint_pick_slot);
    act_take_pushed = act_from_push ? push_take : head_take;
    act_take_idle   = act_from_push ? 2'b00 : head_take;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      pre_cand0[bank] = eng_sch_pre_req[bank] && pre_ok[bank][0] && !asleep;
      pre_cand1[bank] = eng_sch_pre_req[bank] && pre_ok[bank][1] && !asleep;
    end
    pre_pushed = pre_choose(~(maint_take | act_take_pushed), pre_cand0, pre_cand1);
    pre_idle = pre_choose(~(maint_take | act_take_idle), pre_cand0, pre_cand1);
    {pre_valid, pre_slot, pre_pick} = eng_sch_push_act_req ? pre_pushed : pre_idle;
  end

  // Stops that arrive late in the cycle remove a pick without moving the
  // others: hold, the command port, and the activate stops of the banks,
  // which include hold.
  logic maint_go;
  logic act_go;
  logic pre_go;

  assign maint_go    = maint_valid && !eng_sch_hold && !cmd_go;
  assign act_go      = act_valid && !cmd_go && !(|(act_pick & eng_sch_act_stop));
  assign pre_go      = pre_valid && !eng_sch_hold;
  assign maint_slot  = cmd_go ? cmd_slot : maint_pick_slot;
  assign act_grant   = act_go ? act_pick : '0;
  assign pre_grant   = pre_go ? pre_pick : '0;
  assign prea_grant  = maint_go && maint_prea;
  assign refab_grant = maint_go && maint_refab;
  assign ref_grant   = maint_go ? maint_ref : '0;
  assign refpb_grant = ref_grant & ~eng_sch_ref_rfm;
  assign rfm_grant   = ref_grant & eng_sch_ref_rfm;
  assign mrw_grant   = cmd_go && mnt_bke_cmd.op == ROW_MRW;
  assign pdx_grant   = cmd_go && mnt_bke_cmd.op == ROW_PDX;
  assign sre_grant   = cmd_go && mnt_bke_cmd.op == ROW_SRE;
  assign srx_grant   = cmd_go && mnt_bke_cmd.op == ROW_SRX;

  // Turnaround hold. A line that would take its direction's count past the
  // limit is held, so the counts need no saturation. The waiting heads are
  // taken from the previous cycle, which keeps the head decode off the line
  // pick. A head that has just begun to wait neither holds nor counts a line
  // for that one cycle, and no line starts in the cycle after a start.
  typedef logic [TurnWidth-1:0] turn_t;

  logic [NUM_BANKS-1:0] head_wait_q;
  logic [NUM_BANKS-1:0] head_wait_write_q;
  logic [NUM_BANKS-1:0] wait_read;
  logic [NUM_BANKS-1:0] wait_write;
  logic [NUM_BANKS-1:0] older_read;
  logic [NUM_BANKS-1:0] older_write;
  logic write_at_limit_q;
  logic read_at_limit_q;
  logic [NUM_BANKS-1:0] hold_write;
  logic [NUM_BANKS-1:0] hold_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_wait_q       <= '0;
      head_wait_write_q <= '0;
    end else begin
      head_wait_q       <= eng_sch_col_req;
      head_wait_write_q <= eng_sch_col_write;
    end
  end

  always_comb begin
    wait_read  = head_wait_q & ~head_wait_write_q;
    wait_write = head_wait_q & head_wait_write_q;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      older_read[bank]  = 1'b0;
      older_write[bank] = 1'b0;
      for (int other = 0; other < NUM_BANKS; other++) begin
        if (other != bank && bank_older(older_q, other, bank)) begin
          older_read[bank]  = older_read[bank] || wait_read[other];
          older_write[bank] = older_write[bank] || wait_write[other];
        end
      end
    end
    hold_write = older_read & {NUM_BANKS{write_at_limit_q}};
    hold_read  = older_write & {NUM_BANKS{read_at_limit_q}};
  end

  // line start: oldest ready head, in p0 if it can go there
  logic [1:0] col_free;
  logic [NUM_BANKS-1:0] hold_class;
  logic [NUM_BANKS-1:0] line_cand0;
  logic [NUM_BANKS-1:0] line_cand1;
  logic line_pick_valid;
  logic [NUM_BANKS-1:0] pick_cand;
  logic [NUM_BANKS-1:0] line_pick;
  bank_t line_bank;
  lcol_t line_lcol;

  always_comb begin
    col_free[0] = col_left_q == 2'd0;
    col_free[1] = col_left_q <= 2'd1;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      line_cand0[bank] = eng_sch_col_req[bank] && col_free[0] && (eng_sch_col_write[bank]
          ? wr_ok[bank][0] && !hold_write[bank] && !hold_class[bank]
          : rd_ok[bank][0] && !hold_read[bank]);
      line_cand1[bank] = eng_sch_col_req[bank] && col_free[1] && (eng_sch_col_write[bank]
          ? wr_ok[bank][1] && !hold_write[bank] && !hold_class[bank]
          : rd_ok[bank][1] && !hold_read[bank]);
    end
    line_pick_valid = |line_cand1;
  end

  // read classes: younger writes held, critical reads first
  lbn_sched_class u_class (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sch_cls_qos_en       (eng_sch_qos_en),
      .sch_cls_run_max      (eng_sch_qos_run_max),
      .sch_cls_older        (older_q),
      .sch_cls_head_critical(eng_sch_col_critical),
      .sch_cls_wait_read    (wait_read),
      .sch_cls_urgent       (eng_sch_ref_urgent),
      .sch_cls_line_cand    (line_cand1),
      .sch_cls_line_write   (eng_sch_col_write),
      .sch_cls_line_pick    (line_pick),
      .sch_cls_line_start   (line_valid),
      .cls_sch_hold_write   (hold_class),
      .cls_sch_pick_cand    (pick_cand)
  );

  always_comb begin
    line_pick = bank_oldest(pick_cand, older_q);
    line_slot = !(|(line_pick & line_cand0));
    line_bank = encode(line_pick);
    line_write = |(line_pick & eng_sch_col_write);
    line_lcol = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (line_pick[bank]) line_lcol = line_lcol | eng_sch_col_lcol[bank];
    end
  end

  // hold and a read fault stop a line start late
  assign line_valid = line_pick_valid && !eng_sch_hold && !(eng_sch_rd_block && !line_write);
  assign line_grant = line_valid ? line_pick : '0;

  // Auto-precharge is decided in the cycle after the line start, from the
  // bank queue as it stands then, so a line pushed in the start cycle counts.
  // The last atom is still ahead in either start slot.
  logic ap_now;
  logic ap_flag;

  always_comb begin
    ap_now = ap_ok && eng_sch_ap_policy[col_bank_q];
    ap_grant = '0;
    ap_grant[col_bank_q] = ap_now;
    ap_flag = col_new_q ? ap_now : col_ap_q;
  end

  // column slots for the next cycle
  col_cmd_t [1:0] col_next;
  logic [1:0] col_left_next;
  logic [1:0] col_atom_next;

  function automatic col_cmd_t atom_cmd(input bank_t bank, input lcol_t lcol,
                                        input logic [1:0] atom, input logic write, input logic ap);
    col_cmd_t command;
    command.bank = bank;
    command.col  = {lcol, atom};
    if (write) command.op = (ap && atom == 2'd3) ? COL_WRA : COL_WR;
    else command.op = (ap && atom == 2'd3) ? COL_RDA : COL_RD;
    return command;
  endfunction

  always_comb begin
    col_next = '0;
    col_left_next = col_left_q;
    col_atom_next = col_atom_q;
    if (col_left_q != 2'd0) begin
      col_next[0] = atom_cmd(col_bank_q, col_lcol_q, col_atom_q, col_write_q, ap_flag);
    end
    if (col_left_q >= 2'd2) begin
      col_next[1] = atom_cmd(col_bank_q, col_lcol_q, col_atom_q + 2'd1, col_write_q, ap_flag);
    end
    if (line_valid && !line_slot) begin
      col_next[0]   = atom_cmd(line_bank, line_lcol, 2'd0, line_write, 1'b0);
      col_next[1]   = atom_cmd(line_bank, line_lcol, 2'd1, line_write, 1'b0);
      col_left_next = 2'd2;
      col_atom_next = 2'd2;
    end else if (line_valid) begin
      col_next[1]   = atom_cmd(line_bank, line_lcol, 2'd0, line_write, 1'b0);
      col_left_next = 2'd3;
      col_atom_next = 2'd1;
    end else if (col_left_q >= 2'd2) begin
      col_left_next = col_left_q - 2'd2;
      col_atom_next = col_atom_q + 2'd2;
    end else if (col_left_q == 2'd1) begin
      col_left_next = 2'd0;
      col_atom_next = col_atom_q + 2'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_left_q <= '0;
      col_atom_q <= '0;
    end else begin
      col_left_q <= col_left_next;
      col_atom_q <= col_atom_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_bank_q  <= '0;
      col_lcol_q  <= '0;
      col_write_q <= 1'b0;
      col_slot_q  <= 1'b0;
    end else if (line_valid) begin
      col_bank_q  <= line_bank;
      col_lcol_q  <= line_lcol;
      col_write_q <= line_write;
      col_slot_q  <= line_slot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_new_q <= 1'b0;
      col_ap_q  <= 1'b0;
    end else begin
      col_new_q <= line_valid;
      col_ap_q  <= ap_flag;
    end
  end

  // Turnaround counts, updated in the cycle after a line start from flags
  // that load every cycle. No line starts in that cycle, so the counts are
  // current for the next start. The limit flags are registered to keep the
  // setting off the line pick, so a new turn_max applies one cycle late.
  logic  start_older_read_q;
  logic  start_older_write_q;
  turn_t turn_limit;
  turn_t write_count_q;
  turn_t read_count_q;
  turn_t write_count_next;
  turn_t read_count_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_older_read_q  <= 1'b0;
      start_older_write_q <= 1'b0;
    end else begin
      start_older_read_q  <= |(line_pick & older_read);
      start_older_write_q <= |(line_pick & older_write);
    end
  end

  always_comb begin
    turn_limit = (eng_sch_turn_max == '0) ? turn_t'(1) : eng_sch_turn_max;
    write_count_next = write_count_q;
    read_count_next = read_count_q;
    if (col_new_q && col_write_q) begin
      if (start_older_read_q) write_count_next = write_count_q + turn_t'(1);
      if (!start_older_write_q) read_count_next = '0;
    end
    if (col_new_q && !col_write_q) begin
      if (start_older_write_q) read_count_next = read_count_q + turn_t'(1);
      if (!start_older_read_q) write_count_next = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_count_q <= '0;
      read_count_q  <= '0;
    end else if (col_new_q) begin
      write_count_q <= write_count_next;
      read_count_q  <= read_count_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_at_limit_q <= 1'b0;
      read_at_limit_q  <= 1'b0;
    end else begin
      write_at_limit_q <= write_count_next >= turn_limit;
      read_at_limit_q  <= read_count_next >= turn_limit;
    end
  end

  // row slots for the next cycle
  row_cmd_t [1:0] row_next;
  row_cmd_t maint_command;

  always_comb begin
    maint_command = '0;
    if (cmd_go) begin
      maint_command.op   = mnt_bke_cmd.op;
      maint_command.bank = mnt_bke_cmd.bank;
      maint_command.row  = mnt_bke_cmd.arg;
    end else if (maint_prea) begin
      maint_command.op = ROW_PREA;
    end else if (maint_refab) begin
      maint_command.op = ROW_REFAB;
    end else begin
      maint_command.op   = (|(maint_ref & eng_sch_ref_rfm)) ? ROW_RFMPB : ROW_REFPB;
      maint_command.bank = encode(maint_ref);
    end

    row_next = '0;
    if (cmd_go || maint_go) row_next[maint_slot] = maint_command;
    if (act_go) begin
      row_next[act_slot].op   = ROW_ACT;
      row_next[act_slot].bank = encode(act_pick);
      row_next[act_slot].row  = act_row;
    end
    if (pre_go) begin
      row_next[pre_slot].op   = ROW_PRE;
      row_next[pre_slot].bank = encode(pre_pick);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dfi_row_cmd_p0 <= '0;
      dfi_row_cmd_p1 <= '0;
      dfi_col_cmd_p0 <= '0;
      dfi_col_cmd_p1 <= '0;
    end else begin
      dfi_row_cmd_p0 <= row_next[0];
      dfi_row_cmd_p1 <= row_next[1];
      dfi_col_cmd_p0 <= col_next[0];
      dfi_col_cmd_p1 <= col_next[1];
    end
  end

  // power state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_down_q   <= 1'b0;
      self_refresh_q <= 1'b0;
    end else if (cmd_go) begin
      if (mnt_bke_cmd.op == ROW_PDE) power_down_q <= 1'b1;
      if (mnt_bke_cmd.op == ROW_PDX) power_down_q <= 1'b0;
      if (mnt_bke_cmd.op == ROW_SRE) self_refresh_q <= 1'b1;
      if (mnt_bke_cmd.op == ROW_SRX) self_refresh_q <= 1'b0;
    end
  end

  // grants
  assign bke_mnt_cmd_ready = cmd_go;
  assign sch_eng_act = act_grant;
  assign sch_eng_pre = pre_grant;
  assign sch_eng_prea = prea_grant;
  assign sch_eng_ref = ref_grant;
  assign sch_eng_refab = refab_grant;
  assign sch_eng_line = line_grant;
  assign sch_eng_line_slot = line_slot;
  assign sch_eng_ap = ap_grant;
  assign sch_eng_col_busy = col_left_q != 2'd0;

endmodule
