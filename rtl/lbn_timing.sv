module lbn_timing
  import lbn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input timing_t grp_chn_timing,
    input logic    grp_chn_tset_load,

    // commands decided this cycle
    input logic [NUM_BANKS-1:0] sch_tim_act,
    input logic                 sch_tim_act_slot,
    input logic [NUM_BANKS-1:0] sch_tim_pre,
    input logic                 sch_tim_pre_slot,
    input logic [NUM_BANKS-1:0] sch_tim_prea,
    input logic [NUM_BANKS-1:0] sch_tim_ref,
    input logic [NUM_BANKS-1:0] sch_tim_rfm,
    input logic                 sch_tim_refab,
    input logic                 sch_tim_mrw,
    input logic                 sch_tim_pdx,
    input logic                 sch_tim_sre,
    input logic                 sch_tim_srx,
    input logic                 sch_tim_maint_valid,
    input logic                 sch_tim_maint_slot,
    input logic                 sch_tim_line,
    input logic                 sch_tim_line_slot,
    input logic                 sch_tim_line_write,
    input logic [NUM_BANKS-1:0] sch_tim_ap,

    // the line started in the previous cycle
    input logic  sch_tim_started,
    input bank_t sch_tim_started_bank,
    input logic  sch_tim_started_slot,
    input logic  sch_tim_started_write,

    // open banks, whose rest timer counts the page idle time instead
    input logic [NUM_BANKS-1:0] sch_tim_idle_hold,
    input logic [          7:0] sch_tim_idle_close,

    // ready flags for this cycle's decisions, [bank][slot]; an ACT needs both
    // its bank's flag and the channel's
    output logic [NUM_BANKS-1:0][1:0] tim_sch_act_ok,
    output logic [          1:0]      tim_sch_act_channel_ok,
    output logic [NUM_BANKS-1:0][1:0] tim_sch_pre_ok,
    output logic [          1:0]      tim_sch_prea_ok,
    output logic [NUM_BANKS-1:0][1:0] tim_sch_ref_ok,
    output logic [NUM_BANKS-1:0][1:0] tim_sch_rd_ok,
    output logic [NUM_BANKS-1:0][1:0] tim_sch_wr_ok,
    output logic [NUM_BANKS-1:0][1:0] tim_sch_bank_rest,
    output logic                      tim_sch_ap_ok,
    output logic [          1:0]      tim_sch_cmd_ok,
    output logic [NUM_BANKS-1:0]      tim_sch_idle_done
);

  localparam int unsigned ShortWidth = 8;
  localparam int unsigned LongWidth = 10;
  localparam int unsigned HoldWidth = LongWidth + 1;
  localparam int unsigned FawDepth = 4;

  typedef logic [ShortWidth-1:0] short_t;
  typedef logic [LongWidth-1:0] long_t;

  function automatic logic fits(input long_t value, input logic odd, input int unsigned limit);
    return odd ? value <= long_t'(limit - 1) : value <= long_t'(limit);
  endfunction

  // Lengths come straight from the group's register, which changes only while
  // every channel is quiesced for a load. A line's lengths count from its
  // first command, three slots before the last.
  long_t  t_rc;
  long_t  t_ras;
  long_t  t_rp;
  long_t  t_rl;
  long_t  t_wl;
  long_t  t_rtp;
  long_t  t_wr;
  long_t  t_wtr;
  long_t  t_rtrs;
  short_t len_ras_rc;
  long_t  len_write_recovery;
  long_t  len_wtr;
  long_t  len_rtw;
  long_t  line_wtr;
  long_t  line_rtw;
  long_t  ap_rd;
  long_t  ap_wr;
  long_t  started_recovery;

  assign t_rc = long_t'(grp_chn_timing.t_rc);
  assign t_ras = long_t'(grp_chn_timing.t_ras);
  assign t_rp = long_t'(grp_chn_timing.t_rp);
  assign t_rl = long_t'(grp_chn_timing.t_rl);
  assign t_wl = long_t'(grp_chn_timing.t_wl);
  assign t_rtp = long_t'(grp_chn_timing.t_rtp);
  assign t_wr = long_t'(grp_chn_timing.t_wr);
  assign t_wtr = long_t'(grp_chn_timing.t_wtr);
  assign t_rtrs = long_t'(grp_chn_timing.t_rtrs);

  // tRC is met by holding PRE to tRC - tRP after ACT when that exceeds tRAS
  assign len_ras_rc = short_t'((t_rc > t_ras + t_rp) ? t_rc - t_rp : t_ras);

  assign len_write_recovery = t_wl + t_wr + long_t'(1);
  assign len_wtr = t_wl + t_wtr + long_t'(1);
  assign len_rtw = (t_rl + t_rtrs + long_t'(1) > t_wl) ? t_rl + t_rtrs + long_t'(1) - t_wl : '0;
  assign line_wtr = len_wtr + long_t'(3);
  assign line_rtw = len_rtw + long_t'(3);

  // The recovery of a line is applied in the cycle after its start, one cycle
  // late, hence the extra slot. It is registered at the start, because the
  // compare that follows it steers the auto-precharge. The implied precharge
  // of an auto-precharge adds tRP after it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_recovery <= '0;
    end else if (sch_tim_line) begin
      started_recovery <= sch_tim_line_write ? len_write_recovery + long_t'(1) : t_rtp + long_t'(1);
    end
  end

  assign ap_rd = t_rtp + t_rp + long_t'(1);
  assign ap_wr = len_write_recovery + t_rp + long_t'(1);

  // The shorter tRCD runs in the rest timer of the activated bank and the
  // longer one in its own timer. The scheduler never issues an ACT in the
  // cycle of a maintenance command, so the ACT shares the maintenance value.
  // The choice is registered to keep its compare off the line pick. It is one
  // cycle late only after reset, when every bank queue is empty, and after a
  // timing-set load, when the load hold stops every command.
  short_t rcd_short;
  short_t rcd_long;
  logic   read_long;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_long <= 1'b0;
    end else begin
      read_long <= grp_chn_timing.t_rcd_rd > grp_chn_timing.t_rcd_wr;
    end
  end

  assign rcd_short = read_long ? grp_chn_timing.t_rcd_wr : grp_chn_timing.t_rcd_rd;
  assign rcd_long  = read_long ? grp_chn_timing.t_rcd_rd : grp_chn_timing.t_rcd_wr;

  // One maintenance command or ACT per cycle. The value is chosen by the
  // maintenance pick, because the ACT grant settles too late for it.
  long_t maint_rest;
  logic  maint_rest_slot;
  long_t maint_cmd;

  always_comb begin
    if (!sch_tim_maint_valid) maint_rest = long_t'(rcd_short);
    else if (|sch_tim_ref) maint_rest = grp_chn_timing.t_rfc_pb;
    else if (|sch_tim_rfm) maint_rest = grp_chn_timing.t_rfm_pb;
    else maint_rest = t_rp;
    maint_rest_slot = sch_tim_maint_valid ? sch_tim_maint_slot : sch_tim_act_slot;

    if (sch_tim_refab) maint_cmd = grp_chn_timing.t_rfc_ab;
    else if (sch_tim_mrw) maint_cmd = long_t'(grp_chn_timing.t_mrd);
    else if (sch_tim_pdx) maint_cmd = long_t'(grp_chn_timing.t_xp);
    else maint_cmd = grp_chn_timing.t_xs;
  end

  long_t ap_rest;

  assign ap_rest = sch_tim_started_write ? ap_wr : ap_rd;

  // An open bank needs no rest timer, because its ACT and refresh wait for
  // its close, and every close loads the timer. So the timer counts the
  // shorter tRCD after the ACT and then the page idle time: it is held at the
  // idle length while the bank queue holds a line and runs down once it is
  // empty. The hold starts in the first cycle whose p1 meets that tRCD, which
  // is no later than the start of the first line, and a flag keeps the tRCD
  // met from the next cycle on.
  long_t idle_length;

  assign idle_length = {1'b0, sch_tim_idle_close, 1'b0} + long_t'(2);

  // per-bank timers
  logic [NUM_BANKS-1:0][1:0] rest_ready;
  logic [NUM_BANKS-1:0][1:0] pre_ready;
  logic [NUM_BANKS-1:0][1:0] rcd_short_ready;
  logic [NUM_BANKS-1:0][1:0] rcd_long_ready;
  logic [NUM_BANKS-1:0] rcd_short_done_q;
  logic [NUM_BANKS-1:0] refresh_rest_q;
  long_t [NUM_BANKS-1:0] pre_count;
  logic [NUM_BANKS-1:0] pre_slot;
  logic started_late;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic  rest_load;
    long_t rest_value;
    logic  rest_slot;
    logic  pre_load;
    long_t pre_value;
    logic  pre_value_slot;
    logic  idle_load;

    // activate, precharge and refresh never overlap on one bank
    always_comb begin
      idle_load = sch_tim_idle_hold[bank] && (rcd_short_done_q[bank] || rest_ready[bank][1]);
      rest_load = sch_tim_act[bank] || sch_tim_pre[bank] || sch_tim_prea[bank]
          || sch_tim_ref[bank] || sch_tim_rfm[bank] || sch_tim_ap[bank] || idle_load;
      if (sch_tim_pre[bank]) begin
        rest_value = t_rp;
        rest_slot  = sch_tim_pre_slot;
      end else if (sch_tim_ap[bank]) begin
        rest_value = ap_rest;
        rest_slot  = sch_tim_started_slot;
      end else if (idle_load && !sch_tim_prea[bank]) begin
        rest_value = idle_length;
        rest_slot  = 1'b0;
      end else begin
        rest_value = maint_rest;
        rest_slot  = maint_rest_slot;
      end

      pre_load = sch_tim_act[bank] || (started_late && sch_tim_started_bank == bank_t'(bank));
      pre_value = sch_tim_act[bank] ? long_t'(len_ras_rc) : started_recovery;
      pre_value_slot = sch_tim_act[bank] ? sch_tim_act_slot : sch_tim_started_slot;
    end

    lbn_slot_timer #(
        .WIDTH(LongWidth)
    ) u_rest (
        .clk       (clk),
        .rst_n     (rst_n),
        .load      (rest_load),
        .load_count(rest_value),
        .load_slot (rest_slot),
        .ready     (rest_ready[bank])
    );

    // precharge timer, read by the started line's compare
    logic [LongWidth-1:0] pre_step;

    assign pre_step = (pre_count[bank][LongWidth-1:1] == '0) ? pre_count[bank]
        : {pre_count[bank][LongWidth-1:1] - 1'b1, pre_count[bank][0]};

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pre_count[bank] <= '0;
        pre_slot[bank]  <= 1'b0;
      end else if (pre_load) begin
        pre_count[bank] <= pre_value;
        pre_slot[bank]  <= pre_value_slot;
      end else begin
        pre_count[bank] <= pre_step;
      end
    end

    assign pre_ready[bank] = {
      fits(pre_count[bank], pre_slot[bank], 3), fits(pre_count[bank], pre_slot[bank], 2)
    };

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rcd_short_done_q[bank] <= 1'b0;
      end else if (sch_tim_act[bank]) begin
        rcd_short_done_q[bank] <= 1'b0;
      end else if (idle_load) begin
        rcd_short_done_q[bank] <= 1'b1;
      end
    end

    assign rcd_short_ready[bank] = rest_ready[bank] | {2{rcd_short_done_q[bank]}};

    lbn_slot_timer #(
        .WIDTH(ShortWidth)
    ) u_rcd (
        .clk       (clk),
        .rst_n     (rst_n),
        .load      (sch_tim_act[bank]),
        .load_count(rcd_long),
        .load_slot (sch_tim_act_slot),
        .ready     (rcd_long_ready[bank])
    );

    // the rest timer holds a refresh from REFpb or RFMpb to the next ACT
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        refresh_rest_q[bank] <= 1'b0;
      end else if (sch_tim_ref[bank] || sch_tim_rfm[bank] || sch_tim_act[bank]) begin
        refresh_rest_q[bank] <= !sch_tim_act[bank];
      end
    end
  end

  // The started line replaces its bank's precharge timer when its recovery
  // ends no earlier, which is also when its auto-precharge may go.
  logic [LongWidth+1:0] started_end;
  logic [LongWidth+1:0] pre_end;

  assign started_end = (LongWidth + 2)'(started_recovery) + (LongWidth + 2)'(sch_tim_started_slot)
      + (LongWidth + 2)'(2);
  assign pre_end = (LongWidth + 2)'(pre_count[sch_tim_started_bank])
      + (LongWidth + 2)'(pre_slot[sch_tim_started_bank]);
  assign started_late = sch_tim_started && started_end >= pre_end;
  assign tim_sch_ap_ok = started_late;

  // channel timers
  logic [1:0] rrd_ready;
  logic [1:0] rrefd_ready;
  logic [1:0] turn_ready;
  logic [1:0] cmd_ready;
  logic [FawDepth-1:0][1:0] faw_ready;
  logic [1:0] faw_oldest_q;
  logic act_any;
  logic ref_any;

  assign act_any = |sch_tim_act;
  assign ref_any = |(sch_tim_ref | sch_tim_rfm);

  lbn_slot_timer #(
      .WIDTH(ShortWidth)
  ) u_rrd (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (act_any),
      .load_count(grp_chn_timing.t_rrd),
      .load_slot (sch_tim_act_slot),
      .ready     (rrd_ready)
  );

  // the oldest of the last four activates is replaced by the new one
  for (genvar entry = 0; entry < FawDepth; entry++) begin : g_faw
    lbn_slot_timer #(
        .WIDTH(ShortWidth)
    ) u_faw (
        .clk       (clk),
        .rst_n     (rst_n),
        .load      (act_any && faw_oldest_q == 2'(entry)),
        .load_count(grp_chn_timing.t_faw),
        .load_slot (sch_tim_act_slot),
        .ready     (faw_ready[entry])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      faw_oldest_q <= '0;
    end else if (act_any) begin
      faw_oldest_q <= faw_oldest_q + 2'd1;
    end
  end

  lbn_slot_timer #(
      .WIDTH(ShortWidth)
  ) u_rrefd (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (ref_any),
      .load_count(grp_chn_timing.t_rrefd),
      .load_slot (sch_tim_maint_slot),
      .ready     (rrefd_ready)
  );

  // One turnaround timer serves both directions, because a line waits only
  // for the last line of the other direction, and any earlier one of that
  // direction ends no later.
  logic last_write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_write_q <= 1'b0;
    end else if (sch_tim_line) begin
      last_write_q <= sch_tim_line_write;
    end
  end

  lbn_slot_timer #(
      .WIDTH(LongWidth)
  ) u_turn (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (sch_tim_line),
      .load_count(sch_tim_line_write ? line_wtr : line_rtw),
      .load_slot (sch_tim_line_slot),
      .ready     (turn_ready)
  );

  // After a timing-set load every command waits for the OR of the new
  // lengths, which is at least the longest of them, or for a longer count
  // still running. Every interval running at the load therefore ends no
  // earlier than its old end or its new length, and the
  // channel is quiesced then, so the wait costs no bandwidth. The wait shares
  // the timer with REFab and the command port, which wait for it to run out.
  // One decided in the cycle of the load is covered by the hold.
  short_t hold_short;
  long_t hold_long;
  logic [HoldWidth-1:0] load_hold;

  assign hold_short = grp_chn_timing.t_rc | grp_chn_timing.t_ras | grp_chn_timing.t_rp
      | grp_chn_timing.t_rrd | grp_chn_timing.t_faw | grp_chn_timing.t_rrefd | grp_chn_timing.t_mrd
      | grp_chn_timing.t_xp | grp_chn_timing.t_ccd | grp_chn_timing.t_rcd_rd
      | grp_chn_timing.t_rcd_wr | grp_chn_timing.t_rtp;
  assign hold_long = grp_chn_timing.t_xs | grp_chn_timing.t_rfc_pb | grp_chn_timing.t_rfc_ab
      | grp_chn_timing.t_rfm_pb | len_write_recovery | len_rtw | len_wtr | ap_wr;
  assign load_hold = HoldWidth'(long_t'(hold_short) | hold_long) + HoldWidth'(4);

  // REFab stops every command for tRFCab, as the command port's commands do
  lbn_slot_timer #(
      .WIDTH(HoldWidth),
      .LOAD_LONGER(1'b1)
  ) u_cmd (
      .clk(clk),
      .rst_n(rst_n),
      .load      (grp_chn_tset_load || sch_tim_refab || sch_tim_mrw || sch_tim_pdx || sch_tim_sre
          || sch_tim_srx),
      .load_count(grp_chn_tset_load ? load_hold : HoldWidth'(maint_cmd)),
      .load_slot(!grp_chn_tset_load && sch_tim_maint_slot),
      .ready(cmd_ready)
  );

  // combined flags
  logic [1:0] any_ok;
  logic [1:0] act_channel_ok;
  logic [1:0] ref_channel_ok;
  logic [1:0] rd_channel_ok;
  logic [1:0] wr_channel_ok;

  assign any_ok = cmd_ready;
  assign act_channel_ok = rrd_ready & faw_ready[faw_oldest_q] & rrefd_ready & any_ok;
  assign ref_channel_ok = rrefd_ready & any_ok;
  assign rd_channel_ok = (last_write_q ? turn_ready : 2'b11) & any_ok;
  assign wr_channel_ok = (last_write_q ? 2'b11 : turn_ready) & any_ok;

  // A bank whose line started last cycle has no PRE until its recovery is in.
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      tim_sch_act_ok[bank] = rest_ready[bank];
      tim_sch_pre_ok[bank] = pre_ready[bank] & any_ok
          & {2{!(sch_tim_started && sch_tim_started_bank == bank_t'(bank))}};
      tim_sch_ref_ok[bank] = rest_ready[bank] & ref_channel_ok;
      tim_sch_rd_ok[bank] = (read_long ? rcd_long_ready[bank] : rcd_short_ready[bank])
          & rd_channel_ok;
      tim_sch_wr_ok[bank] = (read_long ? rcd_short_ready[bank] : rcd_long_ready[bank])
          & wr_channel_ok;
      tim_sch_bank_rest[bank] = rest_ready[bank] & any_ok;
    end
  end

  // A bank closed by auto-precharge still has its line on the bus, so PREA
  // waits for the precharge timer of every bank, not only the open ones. It
  // also waits for the rest timer of a bank in refresh, which is closed, but
  // not for the other rest timers, because an open bank's counts its idle
  // time. A line started last cycle stops it outright, which keeps the
  // started bank's decode off the maintenance pick.
  always_comb begin
    tim_sch_prea_ok = any_ok & {2{!sch_tim_started}};
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      tim_sch_prea_ok = tim_sch_prea_ok & pre_ready[bank]
          & (rest_ready[bank] | {2{!refresh_rest_q[bank]}});
    end
  end

  assign tim_sch_act_channel_ok = act_channel_ok;
  assign tim_sch_cmd_ok = any_ok;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_idle
    assign tim_sch_idle_done[bank] = rest_ready[bank][0];
  end

endmodule
