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
    input logic                 sch_tim_maint_slot,
    input logic [NUM_BANKS-1:0] sch_tim_line,
    input logic                 sch_tim_line_slot,
    input logic                 sch_tim_line_write,
    input logic [NUM_BANKS-1:0] sch_tim_ap,
    input logic                 sch_tim_ap_slot,
    input logic                 sch_tim_ap_write,

    // ready flags for this cycle's decisions, [bank][slot]
    output logic [NUM_BANKS-1:0][1:0] tim_sch_act_ok,
    output logic [NUM_BANKS-1:0][1:0] tim_sch_pre_ok,
    output logic [NUM_BANKS-1:0][1:0] tim_sch_ref_ok,
    output logic [NUM_BANKS-1:0][1:0] tim_sch_rd_ok,
    output logic [NUM_BANKS-1:0][1:0] tim_sch_wr_ok,
    output logic [NUM_BANKS-1:0][1:0] tim_sch_bank_rest,
    output logic [NUM_BANKS-1:0]      tim_sch_rcd_done,
    output logic [NUM_BANKS-1:0]      tim_sch_ap_rd_ok,
    output logic [NUM_BANKS-1:0]      tim_sch_ap_wr_ok,
    output logic [          1:0]      tim_sch_cmd_ok
);

  // A command in slot s of this cycle with a constraint of n slots loads
  // n + s - 2 into its timer. A line loads from its last atom, three slots
  // after the first, so n + s + 1.
  localparam int unsigned ShortWidth = 8;
  localparam int unsigned LongWidth = 10;
  localparam int unsigned FawDepth = 4;

  typedef logic [ShortWidth-1:0] short_t;
  typedef logic [LongWidth-1:0] long_t;

  function automatic long_t after(input long_t length, input logic slot);
    logic [LongWidth:0] sum;
    sum = {1'b0, length} + (LongWidth + 1)'(slot);
    return (sum > (LongWidth + 1)'(2)) ? long_t'(sum - (LongWidth + 1)'(2)) : '0;
  endfunction

  function automatic long_t after_line(input long_t length, input logic slot);
    return length + long_t'(1) + long_t'(slot);
  endfunction

  function automatic logic [1:0] ready(input long_t value);
    return {value <= long_t'(1), value == '0};
  endfunction

  // command timing fields of the set
  typedef struct packed {
    logic [7:0] t_rc;
    logic [7:0] t_ras;
    logic [7:0] t_rp;
    logic [7:0] t_rrd;
    logic [7:0] t_faw;
    logic [7:0] t_ccd;
    logic [7:0] t_rcd_rd;
    logic [7:0] t_rcd_wr;
    logic [7:0] t_rl;
    logic [7:0] t_wl;
    logic [7:0] t_wtr;
    logic [7:0] t_rtp;
    logic [7:0] t_wr;
    logic [7:0] t_rtrs;
    logic [7:0] t_rrefd;
    logic [7:0] t_mrd;
    logic [7:0] t_xp;
    logic [9:0] t_rfc_pb;
    logic [9:0] t_rfc_ab;
    logic [9:0] t_rfm_pb;
    logic [9:0] t_xs;
  } command_timing_t;

  localparam command_timing_t TimingReset = '{
      t_rc: TIMING_DEFAULT.t_rc,
      t_ras: TIMING_DEFAULT.t_ras,
      t_rp: TIMING_DEFAULT.t_rp,
      t_rrd: TIMING_DEFAULT.t_rrd,
      t_faw: TIMING_DEFAULT.t_faw,
      t_ccd: TIMING_DEFAULT.t_ccd,
      t_rcd_rd: TIMING_DEFAULT.t_rcd_rd,
      t_rcd_wr: TIMING_DEFAULT.t_rcd_wr,
      t_rl: TIMING_DEFAULT.t_rl,
      t_wl: TIMING_DEFAULT.t_wl,
      t_wtr: TIMING_DEFAULT.t_wtr,
      t_rtp: TIMING_DEFAULT.t_rtp,
      t_wr: TIMING_DEFAULT.t_wr,
      t_rtrs: TIMING_DEFAULT.t_rtrs,
      t_rrefd: TIMING_DEFAULT.t_rrefd,
      t_mrd: TIMING_DEFAULT.t_mrd,
      t_xp: TIMING_DEFAULT.t_xp,
      t_rfc_pb: TIMING_DEFAULT.t_rfc_pb,
      t_rfc_ab: TIMING_DEFAULT.t_rfc_ab,
      t_rfm_pb: TIMING_DEFAULT.t_rfm_pb,
      t_xs: TIMING_DEFAULT.t_xs
  };

  command_timing_t timing_in;

  assign timing_in = '{
          t_rc: grp_chn_timing.t_rc,
          t_ras: grp_chn_timing.t_ras,
          t_rp: grp_chn_timing.t_rp,
          t_rrd: grp_chn_timing.t_rrd,
          t_faw: grp_chn_timing.t_faw,
          t_ccd: grp_chn_timing.t_ccd,
          t_rcd_rd: grp_chn_timing.t_rcd_rd,
          t_rcd_wr: grp_chn_timing.t_rcd_wr,
          t_rl: grp_chn_timing.t_rl,
          t_wl: grp_chn_timing.t_wl,
          t_wtr: grp_chn_timing.t_wtr,
          t_rtp: grp_chn_timing.t_rtp,
          t_wr: grp_chn_timing.t_wr,
          t_rtrs: grp_chn_timing.t_rtrs,
          t_rrefd: grp_chn_timing.t_rrefd,
          t_mrd: grp_chn_timing.t_mrd,
          t_xp: grp_chn_timing.t_xp,
          t_rfc_pb: grp_chn_timing.t_rfc_pb,
          t_rfc_ab: grp_chn_timing.t_rfc_ab,
          t_rfm_pb: grp_chn_timing.t_rfm_pb,
          t_xs: grp_chn_timing.t_xs
      };

  // The set in force is taken at each load and in the first cycle after
  // reset. Commands wait in the cycle after either, while it settles.
  command_timing_t timing_q;
  logic settle_q;
  logic load_q;
  logic timing_clk;

  lbn_clock_gate u_timing_gate (
      .clk      (clk),
      .enable   (grp_chn_tset_load || settle_q),
      .gated_clk(timing_clk)
  );

  always_ff @(posedge timing_clk or negedge rst_n) begin
    if (!rst_n) begin
      timing_q <= TimingReset;
    end else begin
      timing_q <= timing_in;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= 1'b1;
      load_q   <= 1'b0;
    end else begin
      settle_q <= grp_chn_tset_load;
      load_q   <= grp_chn_tset_load;
    end
  end

  // constraint lengths
  long_t len_rc;
  long_t len_ras;
  long_t len_rp;
  long_t len_rrd;
  long_t len_faw;
  long_t len_ccd;
  long_t len_rcd_rd;
  long_t len_rcd_wr;
  long_t len_rtp;
  long_t len_rrefd;
  long_t len_mrd;
  long_t len_xp;
  long_t len_xs;
  long_t len_rfc_pb;
  long_t len_rfc_ab;
  long_t len_rfm_pb;
  long_t len_write_recovery;
  long_t len_wtr;
  long_t len_rtw;
  logic signed [LongWidth+1:0] rtw_signed;

  assign len_rc = long_t'(timing_q.t_rc);
  assign len_ras = long_t'(timing_q.t_ras);
  assign len_rp = long_t'(timing_q.t_rp);
  assign len_rrd = long_t'(timing_q.t_rrd);
  assign len_faw = long_t'(timing_q.t_faw);
  assign len_ccd = long_t'(timing_q.t_ccd);
  assign len_rcd_rd = long_t'(timing_q.t_rcd_rd);
  assign len_rcd_wr = long_t'(timing_q.t_rcd_wr);
  assign len_rtp = long_t'(timing_q.t_rtp);
  assign len_rrefd = long_t'(timing_q.t_rrefd);
  assign len_mrd = long_t'(timing_q.t_mrd);
  assign len_xp = long_t'(timing_q.t_xp);
  assign len_xs = long_t'(timing_q.t_xs);
  assign len_rfc_pb = long_t'(timing_q.t_rfc_pb);
  assign len_rfc_ab = long_t'(timing_q.t_rfc_ab);
  assign len_rfm_pb = long_t'(timing_q.t_rfm_pb);

  // data takes one slot after its latency
  assign len_write_recovery = long_t'(timing_q.t_wl) + long_t'(1) + long_t'(timing_q.t_wr);
  assign len_wtr = long_t'(timing_q.t_wl) + long_t'(1) + long_t'(timing_q.t_wtr);
  assign rtw_signed = (LongWidth + 2)'(timing_q.t_rl) + (LongWidth + 2)'(1)
      + (LongWidth + 2)'(timing_q.t_rtrs) - (LongWidth + 2)'(timing_q.t_wl);
  assign len_rtw = (rtw_signed > 0) ? long_t'(rtw_signed) : '0;

  // tRC is met by holding PRE to tRC - tRP after ACT when that exceeds tRAS
  long_t len_ras_rc;

  assign len_ras_rc = (len_rc > len_ras + len_rp) ? len_rc - len_rp : len_ras;

  // Load values and their ready flags, shared by the banks. Each is built for
  // both start slots (and both line directions) from the timing set alone,
  // so the late command choice only selects among them.
  typedef struct packed {
    long_t value;
    logic [1:0] ready;
  } load_t;

  function automatic load_t load_of(input long_t value);
    return '{value: value, ready: ready(value)};
  endfunction

  load_t [1:0] ras_at;
  load_t [1:0] rcd_rd_at;
  load_t [1:0] rcd_wr_at;
  load_t [1:0] rrd_at;
  load_t [1:0] faw_at;
  load_t [1:0] rp_at;
  load_t [1:0] rfc_pb_at;
  load_t [1:0] rfc_ab_at;
  load_t [1:0] rfm_pb_at;
  load_t [1:0] rrefd_at;
  load_t [1:0] mrd_at;
  load_t [1:0] xp_at;
  load_t [1:0] xs_at;
  load_t [1:0] rtp_at;
  load_t [1:0] wr_at;
  load_t [1:0] ccd_at;
  load_t [1:0] wtr_at;
  load_t [1:0] rtw_at;
  load_t [1:0] ap_rd_at;
  load_t [1:0] ap_wr_at;

  for (genvar slot = 0; slot < 2; slot++) begin : g_slot
    assign ras_at[slot] = load_of(after(len_ras_rc, 1'(slot)));
    assign rcd_rd_at[slot] = load_of(after(len_rcd_rd, 1'(slot)));
    assign rcd_wr_at[slot] = load_of(after(len_rcd_wr, 1'(slot)));
    assign rrd_at[slot] = load_of(after(len_rrd, 1'(slot)));
    assign faw_at[slot] = load_of(after(len_faw, 1'(slot)));
    assign rp_at[slot] = load_of(after(len_rp, 1'(slot)));
    assign rfc_pb_at[slot] = load_of(after(len_rfc_pb, 1'(slot)));
    assign rfc_ab_at[slot] = load_of(after(len_rfc_ab, 1'(slot)));
    assign rfm_pb_at[slot] = load_of(after(len_rfm_pb, 1'(slot)));
    assign rrefd_at[slot] = load_of(after(len_rrefd, 1'(slot)));
    assign mrd_at[slot] = load_of(after(len_mrd, 1'(slot)));
    assign xp_at[slot] = load_of(after(len_xp, 1'(slot)));
    assign xs_at[slot] = load_of(after(len_xs, 1'(slot)));
    assign rtp_at[slot] = load_of(after_line(len_rtp, 1'(slot)));
    assign wr_at[slot] = load_of(after_line(len_write_recovery, 1'(slot)));
    assign ccd_at[slot] = load_of(after_line(len_ccd, 1'(slot)));
    assign wtr_at[slot] = load_of(after_line(len_wtr, 1'(slot)));
    assign rtw_at[slot] = load_of(after_line(len_rtw, 1'(slot)));
    // An auto-precharge is taken in the cycle after the line start, whose
    // last atom is then at slot s + 1. Its implied precharge follows tRTP
    // (or write recovery) later, and tRP after that.
    assign ap_rd_at[slot] = load_of(after(len_rtp + len_rp + long_t'(1), 1'(slot)));
    assign ap_wr_at[slot] = load_of(after(len_write_recovery + len_rp + long_t'(1), 1'(slot)));
  end

  load_t load_ras;
  load_t load_rcd_rd;
  load_t load_rcd_wr;
  load_t load_rrd;
  load_t load_faw;
  load_t load_pre_rp;
  load_t load_maint_rp;
  load_t load_ap_rp;
  load_t load_line_pre;
  load_t load_ccd;
  load_t load_wtr;
  load_t load_rtw;
  load_t load_rrefd;
  load_t load_cmd;

  assign load_ras = ras_at[sch_tim_act_slot];
  assign load_rcd_rd = rcd_rd_at[sch_tim_act_slot];
  assign load_rcd_wr = rcd_wr_at[sch_tim_act_slot];
  assign load_rrd = rrd_at[sch_tim_act_slot];
  assign load_faw = faw_at[sch_tim_act_slot];
  assign load_pre_rp = rp_at[sch_tim_pre_slot];
  assign load_line_pre = sch_tim_line_write ? wr_at[sch_tim_line_slot] : rtp_at[sch_tim_line_slot];
  assign load_ap_rp = sch_tim_ap_write ? ap_wr_at[sch_tim_ap_slot] : ap_rd_at[sch_tim_ap_slot];
  assign load_ccd = ccd_at[sch_tim_line_slot];
  assign load_wtr = wtr_at[sch_tim_line_slot];
  assign load_rtw = rtw_at[sch_tim_line_slot];
  assign load_rrefd = rrefd_at[sch_tim_maint_slot];

  // one maintenance command per cycle
  always_comb begin
    if (sch_tim_refab) load_maint_rp = rfc_ab_at[sch_tim_maint_slot];
    else if (|sch_tim_ref) load_maint_rp = rfc_pb_at[sch_tim_maint_slot];
    else if (|sch_tim_rfm) load_maint_rp = rfm_pb_at[sch_tim_maint_slot];
    else load_maint_rp = rp_at[sch_tim_maint_slot];

    if (sch_tim_mrw) load_cmd = mrd_at[sch_tim_maint_slot];
    else if (sch_tim_pdx) load_cmd = xp_at[sch_tim_maint_slot];
    else load_cmd = xs_at[sch_tim_maint_slot];
  end

  // The precharge timer holds the latest of tRAS, tRTP and write recovery.
  // A line's own recovery ends at its implied precharge, three slots after
  // the line start plus tRTP (or write recovery) and the start slot. The line
  // replaces the timer when the timer ends no later than that point with the
  // start slot taken as p0, which is also when its auto-precharge may go.
  long_t line_end_rd;
  long_t line_end_wr;
  logic [1:0] ras_within_rd;
  logic [1:0] ras_within_wr;
  logic [1:0][1:0] line_within_rd;
  logic [1:0][1:0] line_within_wr;

  assign line_end_rd = len_rtp + long_t'(3);
  assign line_end_wr = len_write_recovery + long_t'(3);

  for (genvar slot = 0; slot < 2; slot++) begin : g_within
    assign ras_within_rd[slot] = ras_at[slot].value <= line_end_rd;
    assign ras_within_wr[slot] = ras_at[slot].value <= line_end_wr;
    assign line_within_rd[0][slot] = rtp_at[slot].value <= line_end_rd;
    assign line_within_wr[0][slot] = rtp_at[slot].value <= line_end_wr;
    assign line_within_rd[1][slot] = wr_at[slot].value <= line_end_rd;
    assign line_within_wr[1][slot] = wr_at[slot].value <= line_end_wr;
  end

  // per-bank timers
  logic [NUM_BANKS-1:0][1:0] rp_ready;
  logic [NUM_BANKS-1:0][1:0] pre_ready;
  logic [NUM_BANKS-1:0][1:0] rcd_rd_ready;
  logic [NUM_BANKS-1:0][1:0] rcd_wr_ready;
  logic [NUM_BANKS-1:0] pre_within_rd_q;
  logic [NUM_BANKS-1:0] pre_within_wr_q;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic  rp_load;
    load_t rp_value;
    logic  pre_load;
    load_t pre_value;
    long_t pre_remaining_q;

    // activate, precharge and refresh never overlap on one bank
    always_comb begin
      rp_load = sch_tim_pre[bank] || sch_tim_prea[bank] || sch_tim_ref[bank] || sch_tim_rfm[bank]
          || sch_tim_refab || sch_tim_ap[bank];
      if (sch_tim_pre[bank]) rp_value = load_pre_rp;
      else if (sch_tim_ap[bank]) rp_value = load_ap_rp;
      else rp_value = load_maint_rp;

      pre_load = sch_tim_act[bank]
          || (sch_tim_line[bank]
          && (sch_tim_line_write ? pre_within_wr_q[bank] : pre_within_rd_q[bank]));
      pre_value = sch_tim_act[bank] ? load_ras : load_line_pre;
    end

    lbn_slot_timer #(
        .WIDTH(LongWidth)
    ) u_rp (
        .clk       (clk),
        .rst_n     (rst_n),
        .load      (rp_load),
        .load_value(rp_value.value),
        .load_ready(rp_value.ready),
        .ready     (rp_ready[bank])
    );

    // precharge timer with the flags that decide whether a line replaces it
    long_t pre_step;

    assign pre_step = (pre_remaining_q[LongWidth-1:1] == '0) ? '0
        : {pre_remaining_q[LongWidth-1:1] - 1'b1, pre_remaining_q[0]};

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pre_remaining_q <= '0;
        pre_ready[bank] <= 2'b11;
      end else if (pre_load) begin
        pre_remaining_q <= pre_value.value;
        pre_ready[bank] <= pre_value.ready;
      end else begin
        pre_remaining_q <= pre_step;
        pre_ready[bank] <= {pre_remaining_q <= long_t'(3), pre_remaining_q <= long_t'(2)};
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pre_within_rd_q[bank] <= 1'b1;
        pre_within_wr_q[bank] <= 1'b1;
      end else if (sch_tim_act[bank]) begin
        pre_within_rd_q[bank] <= ras_within_rd[sch_tim_act_slot];
        pre_within_wr_q[bank] <= ras_within_wr[sch_tim_act_slot];
      end else if (pre_load) begin
        pre_within_rd_q[bank] <= line_within_rd[sch_tim_line_write][sch_tim_line_slot];
        pre_within_wr_q[bank] <= line_within_wr[sch_tim_line_write][sch_tim_line_slot];
      end else begin
        pre_within_rd_q[bank] <= pre_remaining_q <= line_end_rd + long_t'(2);
        pre_within_wr_q[bank] <= pre_remaining_q <= line_end_wr + long_t'(2);
      end
    end

    lbn_slot_timer #(
        .WIDTH(ShortWidth)
    ) u_rcd_rd (
        .clk       (clk),
        .rst_n     (rst_n),
        .load      (sch_tim_act[bank]),
        .load_value(short_t'(load_rcd_rd.value)),
        .load_ready(load_rcd_rd.ready),
        .ready     (rcd_rd_ready[bank])
    );

    lbn_slot_timer #(
        .WIDTH(ShortWidth)
    ) u_rcd_wr (
        .clk       (clk),
        .rst_n     (rst_n),
        .load      (sch_tim_act[bank]),
        .load_value(short_t'(load_rcd_wr.value)),
        .load_ready(load_rcd_wr.ready),
        .ready     (rcd_wr_ready[bank])
    );
  end

  // channel timers
  logic [1:0] rrd_ready;
  logic [1:0] rrefd_ready;
  logic [1:0] ccd_ready;
  logic [1:0] wtr_ready;
  logic [1:0] rtw_ready;
  logic [1:0] cmd_ready;
  logic [1:0] load_hold_ready;
  logic [FawDepth-1:0][1:0] faw_ready;
  logic [1:0] faw_oldest_q;
  logic act_any;
  logic ref_any;
  logic line_any;

  assign act_any  = |sch_tim_act;
  assign ref_any  = |(sch_tim_ref | sch_tim_rfm);
  assign line_any = |sch_tim_line;

  lbn_slot_timer #(
      .WIDTH(ShortWidth)
  ) u_rrd (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (act_any),
      .load_value(short_t'(load_rrd.value)),
      .load_ready(load_rrd.ready),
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
        .load_value(short_t'(load_faw.value)),
        .load_ready(load_faw.ready),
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
      .load_value(short_t'(load_rrefd.value)),
      .load_ready(load_rrefd.ready),
      .ready     (rrefd_ready)
  );

  lbn_slot_timer #(
      .WIDTH(LongWidth)
  ) u_ccd (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (line_any),
      .load_value(load_ccd.value),
      .load_ready(load_ccd.ready),
      .ready     (ccd_ready)
  );

  lbn_slot_timer #(
      .WIDTH(LongWidth)
  ) u_wtr (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (line_any && sch_tim_line_write),
      .load_value(load_wtr.value),
      .load_ready(load_wtr.ready),
      .ready     (wtr_ready)
  );

  lbn_slot_timer #(
      .WIDTH(LongWidth)
  ) u_rtw (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (line_any && !sch_tim_line_write),
      .load_value(load_rtw.value),
      .load_ready(load_rtw.ready),
      .ready     (rtw_ready)
  );

  lbn_slot_timer #(
      .WIDTH(LongWidth)
  ) u_cmd (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (sch_tim_mrw || sch_tim_pdx || sch_tim_sre || sch_tim_srx),
      .load_value(load_cmd.value),
      .load_ready(load_cmd.ready),
      .ready     (cmd_ready)
  );

  // After a timing-set load every command waits for the OR of the new
  // lengths, which is at least the longest of them. Every interval running
  // at the load therefore ends no earlier than its new length, and the
  // channel is quiesced then, so the wait costs no bandwidth.
  long_t load_hold;

  long_t hold_row;
  long_t hold_column;

  assign hold_row = len_rc | len_ras | len_rp | len_rrd | len_faw | len_rrefd | len_mrd | len_xp
      | len_xs | len_rfc_pb | len_rfc_ab | len_rfm_pb;
  assign hold_column = len_ccd | len_rcd_rd | len_rcd_wr | len_rtp | len_write_recovery | len_wtr
      | len_rtw | (len_write_recovery + len_rp + long_t'(2));
  assign load_hold = hold_row | hold_column;

  lbn_slot_timer #(
      .WIDTH(LongWidth)
  ) u_load_hold (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (load_q),
      .load_value(load_hold),
      .load_ready(ready(load_hold)),
      .ready     (load_hold_ready)
  );

  // combined flags
  logic [1:0] any_ok;
  logic [1:0] act_channel_ok;
  logic [1:0] ref_channel_ok;
  logic [1:0] rd_channel_ok;
  logic [1:0] wr_channel_ok;

  assign any_ok = cmd_ready & load_hold_ready & {2{!settle_q}};
  assign act_channel_ok = rrd_ready & faw_ready[faw_oldest_q] & rrefd_ready & any_ok;
  assign ref_channel_ok = rrefd_ready & any_ok;
  assign rd_channel_ok = ccd_ready & wtr_ready & any_ok;
  assign wr_channel_ok = ccd_ready & rtw_ready & any_ok;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      tim_sch_act_ok[bank] = rp_ready[bank] & act_channel_ok;
      tim_sch_pre_ok[bank] = pre_ready[bank] & any_ok;
      tim_sch_ref_ok[bank] = rp_ready[bank] & ref_channel_ok;
      tim_sch_rd_ok[bank] = rcd_rd_ready[bank] & rd_channel_ok;
      tim_sch_wr_ok[bank] = rcd_wr_ready[bank] & wr_channel_ok;
      tim_sch_bank_rest[bank] = rp_ready[bank] & any_ok;
      tim_sch_rcd_done[bank] = rcd_rd_ready[bank][0] | rcd_wr_ready[bank][0];
    end
  end

  assign tim_sch_ap_rd_ok = pre_within_rd_q;
  assign tim_sch_ap_wr_ok = pre_within_wr_q;
  assign tim_sch_cmd_ok   = any_ok;

endmodule
