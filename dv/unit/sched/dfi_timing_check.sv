module dfi_timing_check
  import lbn_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input timing_t  timing,
    input logic     tset_load,
    input row_cmd_t row_p0,
    input row_cmd_t row_p1,
    input col_cmd_t col_p0,
    input col_cmd_t col_p1
);

  typedef enum int {
    R_RC,
    R_RAS,
    R_RP,
    R_RCD_RD,
    R_RCD_WR,
    R_RTP,
    R_WR,
    R_RFC_PB,
    R_RFM_PB,
    R_RRD,
    R_FAW,
    R_CCD,
    R_RTW,
    R_WTR,
    R_RREFD,
    R_RFC_AB,
    R_MRD,
    R_XP,
    R_XS,
    R_COUNT
  } rule_e;

  // times are dram clocks, slot 2c + s for cycle c and slot s
  localparam longint Never = -1000;

  int errors;
  int commands;
  int binding[R_COUNT];
  int dr11_binding[R_COUNT];
  int dr11_restarts;

  longint cycle;
  timing_t timing_used;
  longint bank_deadline[NUM_BANKS][R_COUNT];
  bit bank_restarted[NUM_BANKS][R_COUNT];
  longint chan_deadline[R_COUNT];
  bit chan_restarted[R_COUNT];
  longint faw_deadline[4];
  bit faw_restarted[4];
  int faw_oldest;
  bit bank_open[NUM_BANKS];
  row_t bank_row[NUM_BANKS];
  longint implied_at[NUM_BANKS];
  bit power_down;
  bit self_refresh;

  bit line_active;
  longint line_next;
  bank_t line_bank;
  lcol_t line_lcol;
  int line_atom;
  bit line_write;

  function automatic string rule_name(input int rule);
    case (rule)
      R_RC: return "tRC";
      R_RAS: return "tRAS";
      R_RP: return "tRP";
      R_RCD_RD: return "tRCD(rd)";
      R_RCD_WR: return "tRCD(wr)";
      R_RTP: return "tRTP";
      R_WR: return "tWR";
      R_RFC_PB: return "tRFCpb";
      R_RFM_PB: return "tRFMpb";
      R_RRD: return "tRRD";
      R_FAW: return "tFAW";
      R_CCD: return "tCCD";
      R_RTW: return "rd-to-wr(tRTRS)";
      R_WTR: return "wr-to-rd(tWTR)";
      R_RREFD: return "tRREFD";
      R_RFC_AB: return "tRFCab";
      R_MRD: return "tMRD";
      R_XP: return "tXP";
      R_XS: return "tXS";
      default: return "?";
    endcase
  endfunction

  // constraint length of each rule in the given set
  function automatic longint length(input timing_t set, input int rule);
    case (rule)
      R_RC: return longint'(set.t_rc);
      R_RAS: return longint'(set.t_ras);
      R_RP: return longint'(set.t_rp);
      R_RCD_RD: return longint'(set.t_rcd_rd);
      R_RCD_WR: return longint'(set.t_rcd_wr);
      R_RTP: return longint'(set.t_rtp);
      R_WR: return longint'(set.t_wl) + 1 + longint'(set.t_wr);
      R_RFC_PB: return longint'(set.t_rfc_pb);
      R_RFM_PB: return longint'(set.t_rfm_pb);
      R_RRD: return longint'(set.t_rrd);
      R_FAW: return longint'(set.t_faw);
      R_CCD: return longint'(set.t_ccd);
      R_RTW: return longint'(set.t_rl) + 1 + longint'(set.t_rtrs) - longint'(set.t_wl);
      R_WTR: return longint'(set.t_wl) + 1 + longint'(set.t_wtr);
      R_RREFD: return longint'(set.t_rrefd);
      R_RFC_AB: return longint'(set.t_rfc_ab);
      R_MRD: return longint'(set.t_mrd);
      R_XP: return longint'(set.t_xp);
      R_XS: return longint'(set.t_xs);
      default: return 0;
    endcase
  endfunction

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR dfi check, cycle %0d: %s", cycle, message);
  endfunction

  function automatic void check(input int rule, input longint deadline, input bit restarted,
                                input longint at, input string what);
    if (at < deadline) begin
      fail($sformatf(
           "%s at slot %0d violates %s (earliest %0d)", what, at, rule_name(rule), deadline));
    end else if (at == deadline) begin
      binding[rule]++;
      if (restarted) dr11_binding[rule]++;
    end
  endfunction

  function automatic void check_bank(input int bank, input int rule, input longint at,
                                     input string what);
    check(rule, bank_deadline[bank][rule], bank_restarted[bank][rule], at, what);
  endfunction

  function automatic void check_chan(input int rule, input longint at, input string what);
    check(rule, chan_deadline[rule], chan_restarted[rule], at, what);
  endfunction

  function automatic void set_bank(input int bank, input int rule, input longint deadline);
    if (deadline >= bank_deadline[bank][rule]) begin
      bank_deadline[bank][rule]  = deadline;
      bank_restarted[bank][rule] = 1'b0;
    end
  endfunction

  function automatic void set_chan(input int rule, input longint deadline);
    if (deadline >= chan_deadline[rule]) begin
      chan_deadline[rule]  = deadline;
      chan_restarted[rule] = 1'b0;
    end
  endfunction

  // rules that hold after any command
  function automatic void check_any(input longint at, input string what);
    check_chan(R_RFC_AB, at, what);
    check_chan(R_MRD, at, what);
    check_chan(R_XP, at, what);
    check_chan(R_XS, at, what);
    if ((power_down || self_refresh) && what != "PDX" && what != "SRX") begin
      fail($sformatf("%s while the device is in a low-power state", what));
    end
  endfunction

  // a bank is at rest once precharge and refresh intervals have passed
  function automatic void check_rest(input int bank, input longint at, input string what);
    check_bank(bank, R_RP, at, what);
    check_bank(bank, R_RFC_PB, at, what);
    check_bank(bank, R_RFM_PB, at, what);
  endfunction

  function automatic void check_rrefd(input int bank, input longint at, input string what);
    for (int other = 0; other < NUM_BANKS; other++) begin
      if (other != bank) check_bank(other, R_RREFD, at, what);
    end
  endfunction

  function automatic bit all_closed();
    for (int bank = 0; bank < NUM_BANKS; bank++) if (bank_open[bank]) return 1'b0;
    return 1'b1;
  endfunction

  // implied precharge of RDA and WRA
  function automatic void implied_precharge(input int bank, input longint at);
    check_bank(bank, R_RAS, at, "implied precharge");
    check_bank(bank, R_WR, at, "implied precharge");
    if (at < bank_deadline[bank][R_RTP]) fail("implied precharge violates tRTP");
    set_bank(bank, R_RP, at + length(timing_used, R_RP));
    bank_open[bank]  = 1'b0;
    implied_at[bank] = at;
  endfunction

  function automatic void row_command(input row_cmd_t command, input longint at);
    int bank;
    bank = int'(command.bank);
    if (command.op == ROW_NOP) return;
    commands++;
    unique case (command.op)
      ROW_ACT: begin
        if (bank_open[bank]) fail($sformatf("ACT to open bank %0d", bank));
        check_any(at, "ACT");
        check_bank(bank, R_RC, at, "ACT");
        check_rest(bank, at, "ACT");
        check_chan(R_RRD, at, "ACT");
        check(R_FAW, faw_deadline[faw_oldest], faw_restarted[faw_oldest], at, "ACT");
        check_rrefd(bank, at, "ACT");
        set_bank(bank, R_RC, at + length(timing_used, R_RC));
        set_bank(bank, R_RAS, at + length(timing_used, R_RAS));
        set_bank(bank, R_RCD_RD, at + length(timing_used, R_RCD_RD));
        set_bank(bank, R_RCD_WR, at + length(timing_used, R_RCD_WR));
        set_chan(R_RRD, at + length(timing_used, R_RRD));
        faw_deadline[faw_oldest] = at + length(timing_used, R_FAW);
        faw_restarted[faw_oldest] = 1'b0;
        faw_oldest = (faw_oldest + 1) % 4;
        bank_open[bank] = 1'b1;
        bank_row[bank] = command.row;
      end
      ROW_PRE: begin
        if (!bank_open[bank]) fail($sformatf("PRE to closed bank %0d", bank));
        check_any(at, "PRE");
        check_bank(bank, R_RAS, at, "PRE");
        check_bank(bank, R_RTP, at, "PRE");
        check_bank(bank, R_WR, at, "PRE");
        set_bank(bank, R_RP, at + length(timing_used, R_RP));
        bank_open[bank] = 1'b0;
      end
      ROW_PREA: begin
        check_any(at, "PREA");
        for (int other = 0; other < NUM_BANKS; other++) begin
          if (at < implied_at[other])
            fail($sformatf("PREA before the auto-precharge of bank %0d", other));
          check_bank(other, R_RFC_PB, at, "PREA");
          check_bank(other, R_RFM_PB, at, "PREA");
          if (bank_open[other]) begin
            check_bank(other, R_RAS, at, "PREA");
            check_bank(other, R_RTP, at, "PREA");
            check_bank(other, R_WR, at, "PREA");
            set_bank(other, R_RP, at + length(timing_used, R_RP));
            bank_open[other] = 1'b0;
          end
        end
      end
      ROW_REFPB, ROW_RFMPB: begin
        if (bank_open[bank]) fail($sformatf("refresh to open bank %0d", bank));
        check_any(at, command.op == ROW_REFPB ? "REFpb" : "RFMpb");
        check_rest(bank, at, "REFpb");
        check_rrefd(bank, at, "REFpb");
        if (command.op == ROW_REFPB) set_bank(bank, R_RFC_PB, at + length(timing_used, R_RFC_PB));
        else set_bank(bank, R_RFM_PB, at + length(timing_used, R_RFM_PB));
        set_bank(bank, R_RREFD, at + length(timing_used, R_RREFD));
      end
      ROW_REFAB: begin
        if (!all_closed()) fail("REFab with a bank open");
        check_any(at, "REFab");
        for (int other = 0; other < NUM_BANKS; other++) check_rest(other, at, "REFab");
        set_chan(R_RFC_AB, at + length(timing_used, R_RFC_AB));
      end
      ROW_MRW, ROW_PDE, ROW_SRE: begin
        if (!all_closed()) fail($sformatf("%s with a bank open", command.op.name()));
        check_any(at, command.op.name());
        for (int other = 0; other < NUM_BANKS; other++) check_rest(other, at, command.op.name());
        if (command.op == ROW_MRW) set_chan(R_MRD, at + length(timing_used, R_MRD));
        if (command.op == ROW_PDE) power_down = 1'b1;
        if (command.op == ROW_SRE) begin
          self_refresh = 1'b1;
          set_chan(R_XS, at + length(timing_used, R_XS));
        end
      end
      ROW_PDX: begin
        if (!power_down) fail("PDX outside power-down");
        check_any(at, "PDX");
        power_down = 1'b0;
        set_chan(R_XP, at + length(timing_used, R_XP));
      end
      ROW_SRX: begin
        if (!self_refresh) fail("SRX outside self-refresh");
        check_any(at, "SRX");
        self_refresh = 1'b0;
        set_chan(R_XS, at + length(timing_used, R_XS));
      end
      default: fail($sformatf("unknown row command %0d", command.op));
    endcase
  endfunction

  function automatic void col_command(input col_cmd_t command, input longint at);
    int bank;
    bit write;
    bit auto_precharge;
    bank = int'(command.bank);

    // line split
    if (line_active && at == line_next && command.op == COL_NOP) begin
      fail("line broken by an empty slot");
      line_active = 1'b0;
    end
    if (command.op == COL_NOP) return;
    commands++;
    write = command.op == COL_WR || command.op == COL_WRA;
    auto_precharge = command.op == COL_RDA || command.op == COL_WRA;
    if (line_active) begin
      if (command.bank != line_bank || command.col != {line_lcol, 2'(line_atom)}
          || write != line_write) begin
        fail($sformatf("atom %0d of a line on bank %0d out of order", line_atom, line_bank));
      end
      if (auto_precharge && line_atom != 3) fail("auto-precharge before the last atom");
      line_atom++;
      line_next = at + 1;
      if (line_atom == 4) line_active = 1'b0;
    end else begin
      if (command.col[1:0] != 2'd0) fail("line does not start at atom 0");
      if (auto_precharge) fail("auto-precharge on the first atom");
      line_active = 1'b1;
      line_next   = at + 1;
      line_bank   = command.bank;
      line_lcol   = command.col[3:2];
      line_atom   = 1;
      line_write  = write;
    end

    // timing and bank state
    if (!bank_open[bank]) fail($sformatf("column command to closed bank %0d", bank));
    check_any(at, write ? "WR" : "RD");
    check_chan(R_CCD, at, write ? "WR" : "RD");
    if (write) begin
      check_bank(bank, R_RCD_WR, at, "WR");
      check_chan(R_RTW, at, "WR");
      set_bank(bank, R_WR, at + length(timing_used, R_WR));
      set_chan(R_WTR, at + length(timing_used, R_WTR));
    end else begin
      check_bank(bank, R_RCD_RD, at, "RD");
      check_chan(R_WTR, at, "RD");
      set_bank(bank, R_RTP, at + length(timing_used, R_RTP));
      set_chan(R_RTW, at + length(timing_used, R_RTW));
    end
    set_chan(R_CCD, at + length(timing_used, R_CCD));
    if (auto_precharge) begin
      implied_precharge(bank, at + (write ? length(timing_used, R_WR) : length(timing_used, R_RTP
                        )));
    end
  endfunction

  // A load in cycle L restarts every interval still running at p0 of dfi
  // cycle L + 2; it then ends no earlier than its new length after that.
  function automatic void restart(input longint base);
    for (int rule = 0; rule < R_COUNT; rule++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (bank_deadline[bank][rule] > base && base + length(
                timing, rule
            ) > bank_deadline[bank][rule]) begin
          bank_deadline[bank][rule]  = base + length(timing, rule);
          bank_restarted[bank][rule] = 1'b1;
          dr11_restarts++;
        end
      end
      if (chan_deadline[rule] > base && base + length(timing, rule) > chan_deadline[rule]) begin
        chan_deadline[rule]  = base + length(timing, rule);
        chan_restarted[rule] = 1'b1;
        dr11_restarts++;
      end
    end
    for (int entry = 0; entry < 4; entry++) begin
      if (faw_deadline[entry] > base && base + length(timing, R_FAW) > faw_deadline[entry]) begin
        faw_deadline[entry]  = base + length(timing, R_FAW);
        faw_restarted[entry] = 1'b1;
        dr11_restarts++;
      end
    end
  endfunction

  function automatic void clear_state();
    for (int rule = 0; rule < R_COUNT; rule++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        bank_deadline[bank][rule]  = Never;
        bank_restarted[bank][rule] = 1'b0;
      end
      chan_deadline[rule]  = Never;
      chan_restarted[rule] = 1'b0;
    end
    for (int entry = 0; entry < 4; entry++) begin
      faw_deadline[entry]  = Never;
      faw_restarted[entry] = 1'b0;
    end
    faw_oldest = 0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_open[bank]  = 1'b0;
      implied_at[bank] = Never;
    end
    power_down   = 1'b0;
    self_refresh = 1'b0;
    line_active  = 1'b0;
  endfunction

  longint trace_from;
  longint trace_to;

  initial begin
    if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = -1;
    if (!$value$plusargs("trace_to=%d", trace_to)) trace_to = -1;
    errors = 0;
    commands = 0;
    dr11_restarts = 0;
    cycle = 0;
    for (int rule = 0; rule < R_COUNT; rule++) begin
      binding[rule] = 0;
      dr11_binding[rule] = 0;
    end
    clear_state();
  end

  // A command decided in cycle d, on the bus in d + 1, is timed with the set
  // taken at the last load before d, or at reset.
  timing_t timing_pending;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_state();
      timing_used = timing;
      timing_pending = timing;
    end else begin
      if (cycle >= trace_from && cycle <= trace_to && (row_p0.op != ROW_NOP || row_p1.op != ROW_NOP
          || col_p0.op != COL_NOP || col_p1.op != COL_NOP)) begin
        $display("dfi %0d: row %s/%0d %s/%0d col %s/%0d/%0d %s/%0d/%0d", cycle, row_p0.op.name(),
                 row_p0.bank, row_p1.op.name(), row_p1.bank, col_p0.op.name(), col_p0.bank,
                 col_p0.col, col_p1.op.name(), col_p1.bank, col_p1.col);
      end
      col_command(col_p0, 2 * cycle);
      row_command(row_p0, 2 * cycle);
      col_command(col_p1, 2 * cycle + 1);
      row_command(row_p1, 2 * cycle + 1);
      if (tset_load) restart(2 * (cycle + 2));
      timing_used = timing_pending;
      if (tset_load) timing_pending = timing;
    end
    cycle++;
  end

endmodule
