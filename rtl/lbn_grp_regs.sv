module lbn_grp_regs
  import lbn_pkg::*;
#(
    parameter bit ECC_EN = 1'b1,
    parameter bit GUARD_EN = 1'b1,
    parameter bit RFM_EN = 1'b1,
    parameter bit COUNTERS_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // access from the bridge, answered one cycle later
    input  logic                  brg_grg_valid,
    input  logic                  brg_grg_write,
    input  logic [APB_ADDR_W-1:0] brg_grg_addr,
    input  logic [APB_DATA_W-1:0] brg_grg_wdata,
    output logic                  grg_brg_valid,
    output logic [APB_DATA_W-1:0] grg_brg_rdata,
    output logic                  grg_brg_error,

    // channel register windows
    output logic [NUM_CHANNELS-1:0]                 grp_chn_reg_valid,
    output logic                                    grp_chn_reg_write,
    output logic [ CREG_ADDR_W-1:0]                 grp_chn_reg_addr,
    output logic [  APB_DATA_W-1:0]                 grp_chn_reg_wdata,
    input  logic [NUM_CHANNELS-1:0][APB_DATA_W-1:0] chn_grp_reg_rdata,
    input  logic [NUM_CHANNELS-1:0]                 chn_grp_irq,

    // shared settings
    output ctrl_cfg_t        grp_chn_cfg,
    output logic      [16:0] grp_chn_fill_rows,

    // timing-set apply and frequency switch
    output logic           grg_gts_apply,
    output logic           grg_gts_apply_set,
    output timing_t [ 1:0] grg_gts_set_timing,
    output freq_t   [ 1:0] grg_gts_set_freq,
    output logic    [15:0] grg_gts_accept_max,
    output logic    [15:0] grg_gts_lock_max,
    input  logic           gts_grg_busy,
    input  logic           gts_grg_active,
    input  logic           gts_grg_switch,
    input  logic           gts_grg_done,
    input  logic           gts_grg_refused,
    input  logic           gts_grg_lock_late,
    input  logic           gts_grg_clk_ack,
    input  freq_t          gts_grg_clk_freq,
    input  logic           gts_clk_req,
    input  logic           grp_chn_clk_ready,

    // power state
    input  pwr_state_e                    pwr_req,
    output pwr_state_e                    pwr_state,
    output logic                          pwr_ack,
    output pwr_state_e                    grp_chn_pwr_req,
    input  pwr_state_e [NUM_CHANNELS-1:0] chn_grp_pwr_state,

    output logic irq
);

  localparam int unsigned WordW = 10;
  localparam int unsigned TsetIdxW = 4;
  localparam int unsigned ChanIdxW = 3;
  localparam int unsigned FillRowsW = 17;
  localparam logic [15:0] Version = 16'h0001;

  // group register word offsets
  localparam logic [WordW-1:0] IdWord = 10'h000;
  localparam logic [WordW-1:0] RefCtrlWord = 10'h004;
  localparam logic [WordW-1:0] RfmCtrlWord = 10'h005;
  localparam logic [WordW-1:0] SchedCtrlWord = 10'h006;
  localparam logic [WordW-1:0] WqCtrlWord = 10'h007;
  localparam logic [WordW-1:0] PdCtrlWord = 10'h008;
  localparam logic [WordW-1:0] SrIdleWord = 10'h009;
  localparam logic [WordW-1:0] ScrubCtrlWord = 10'h00a;
  localparam logic [WordW-1:0] DfiCtrlWord = 10'h00b;
  localparam logic [WordW-1:0] FillRowsWord = 10'h00c;
  localparam logic [WordW-1:0] QosCtrlWord = 10'h00d;
  localparam logic [WordW-1:0] TsetCtrlWord = 10'h010;
  localparam logic [WordW-1:0] TsetStatusWord = 10'h011;
  localparam logic [WordW-1:0] FreqCtrlWord = 10'h012;
  localparam logic [WordW-1:0] PstateReqWord = 10'h014;
  localparam logic [WordW-1:0] PstateStatusWord = 10'h015;
  localparam logic [WordW-1:0] IrqStatusWord = 10'h018;
  localparam logic [WordW-1:0] IrqEnableWord = 10'h019;
  localparam logic [WordW-1:0] TsetAWord = 10'h020;
  localparam logic [WordW-1:0] TsetBWord = 10'h030;

  // channel window offsets
  localparam int unsigned ChanWordW = CREG_ADDR_W - 2;
  localparam logic [ChanWordW-1:0] ChanLastStatusWord = 6'h07;
  localparam logic [ChanWordW-1:0] ChanFirstCntWord = 6'h08;
  localparam logic [ChanWordW-1:0] ChanLastCntWord = 6'h13;

  // field positions
  localparam int unsigned TsetApplyBit = 8;
  localparam int unsigned TsetBusyBit = 8;
  localparam int unsigned TsetSwitchBit = 9;
  localparam int unsigned TsetRefusedBit = 16;
  localparam int unsigned TsetLockLateBit = 17;
  localparam int unsigned TsetClkReadyBit = 20;
  localparam int unsigned TsetClkFreqLsb = 24;
  localparam int unsigned TsetClkReqBit = 29;
  localparam int unsigned TsetClkAckBit = 30;
  localparam logic [TsetIdxW-1:0] TsetFreqIndex = 4'd8;
  localparam int unsigned PstateAckBit = 8;
  localparam int unsigned PstateTargetLsb = 16;
  localparam int unsigned IrqTsetDone = 0;
  localparam int unsigned IrqPstateDone = 1;
  localparam int unsigned IrqTsetRefused = 2;
  localparam int unsigned IrqTsetLockLate = 3;
  localparam int unsigned IrqGroupW = 4;
  localparam int unsigned IrqChanLsb = 8;
  localparam logic [APB_DATA_W-1:0] IrqWritable = 32'h0000_ff0f;
  localparam logic [APB_DATA_W-1:0] IrqEnableReset = 32'h0000_ff0c;

  // FREQ_CTRL
  localparam logic [15:0] AcceptMaxReset = 16'd256;
  localparam logic [15:0] LockMaxReset = 16'd4096;

  // address decode
  logic                 group_hit;
  logic                 chan_hit;
  logic [ ChanIdxW-1:0] chan_idx;
  logic [ChanWordW-1:0] chan_word;
  logic [    WordW-1:0] word;
  logic                 write_en;
  logic                 tset_hit;
  logic                 tset_sel;
  logic [ TsetIdxW-1:0] tset_idx;
  logic                 tset_freq_hit;

  assign group_hit = brg_grg_addr[15:12] == 4'h0;
  assign chan_hit = brg_grg_addr[15:11] == 5'b00010;
  assign chan_idx = brg_grg_addr[10:8];
  assign chan_word = brg_grg_addr[7:2];
  assign word = brg_grg_addr[11:2];
  assign write_en = brg_grg_valid && brg_grg_write && group_hit;
  assign tset_idx = word[TsetIdxW-1:0];
  assign tset_hit = word[WordW-1:5] == TsetAWord[WordW-1:5] && tset_idx <= TsetFreqIndex;
  assign tset_sel = word[WordW-1:4] == TsetBWord[WordW-1:4];
  assign tset_freq_hit = tset_idx == TsetFreqIndex;

  // settings
  ctrl_cfg_t                  cfg_q;
  timing_t   [           1:0] tset_q;
  freq_t     [           1:0] freq_q;
  logic      [ FillRowsW-1:0] fill_rows_q;
  logic                       tset_select_q;
  logic      [          15:0] accept_max_q;
  logic      [          15:0] lock_max_q;
  logic                       refused_q;
  logic                       lock_late_q;
  logic      [           1:0] pstate_req_q;
  logic      [APB_DATA_W-1:0] irq_enable_q;
  logic      [ IrqGroupW-1:0] irq_group_q;

  function automatic logic [APB_DATA_W-1:0] cfg_read(ctrl_cfg_t cfg, logic [WordW-1:0] index);
    logic [APB_DATA_W-1:0] value;
    value = '0;
    case (index)
      RefCtrlWord: begin
        value[0]     = cfg.ref_en;
        value[1]     = cfg.ref_pb_en;
        value[7:4]   = cfg.ref_postpone_max;
        value[11:8]  = cfg.ref_pullin_max;
        value[15:12] = cfg.ref_early_debt;
      end
      RfmCtrlWord: begin
        value[0]     = cfg.rfm_en;
        value[15:8]  = cfg.rfm_threshold;
        value[23:16] = cfg.rfm_ref_decrement;
      end
      SchedCtrlWord: begin
        value[7:0]   = cfg.page_idle_close;
        value[11:8]  = cfg.streak_max;
        value[21:16] = cfg.drain_max;
        value[28:24] = cfg.turn_max;
      end
      WqCtrlWord: begin
        value[5:0]   = cfg.wq_high_mark;
        value[13:8]  = cfg.wq_low_mark;
        value[25:16] = cfg.wq_age_max;
      end
      PdCtrlWord: begin
        value[0]     = cfg.pd_en;
        value[1]     = cfg.sr_en;
        value[25:16] = cfg.pd_idle;
      end
      SrIdleWord:  value[15:0] = cfg.sr_idle;
      ScrubCtrlWord: begin
        value[0]     = cfg.scrub_en;
        value[31:16] = cfg.scrub_interval;
      end
      DfiCtrlWord: value[31:24] = cfg.rd_timeout;
      QosCtrlWord: begin
        value[0]    = cfg.qos_en;
        value[11:8] = cfg.qos_run_max;
      end
      default:     value = '0;
    endcase
    return value;
  endfunction

  function automatic ctrl_cfg_t cfg_write(ctrl_cfg_t cfg, logic [WordW-1:0] index,
                                          logic [APB_DATA_W-1:0] value);
    ctrl_cfg_t next;
    next = cfg;
    case (index)
      RefCtrlWord: begin
        next.ref_en           = value[0];
        next.ref_pb_en        = value[1];
        next.ref_postpone_max = value[7:4];
        next.ref_pullin_max   = value[11:8];
        next.ref_early_debt   = value[15:12];
      end
      RfmCtrlWord: begin
        next.rfm_en            = value[0];
        next.rfm_threshold     = value[15:8];
        next.rfm_ref_decrement = value[23:16];
      end
      SchedCtrlWord: begin
        next.page_idle_close = value[7:0];
        next.streak_max      = value[11:8];
        next.drain_max       = value[21:16];
        next.turn_max        = value[28:24];
      end
      WqCtrlWord: begin
        next.wq_high_mark = value[5:0];
        next.wq_low_mark  = value[13:8];
        next.wq_age_max   = value[25:16];
      end
      PdCtrlWord: begin
        next.pd_en   = value[0];
        next.sr_en   = value[1];
        next.pd_idle = value[25:16];
      end
      SrIdleWord:  next.sr_idle = value[15:0];
      ScrubCtrlWord: begin
        next.scrub_en       = value[0];
        next.scrub_interval = value[31:16];
      end
      DfiCtrlWord: next.rd_timeout = value[31:24];
      QosCtrlWord: begin
        next.qos_en      = value[0];
        next.qos_run_max = value[11:8];
      end
      default:     next = cfg;
    endcase
    return next;
  endfunction

  function automatic logic [APB_DATA_W-1:0] tset_read(timing_t t, freq_t freq,
                                                      logic [TsetIdxW-1:0] index);
    logic [APB_DATA_W-1:0] value;
    value = '0;
    case (index)
      4'd0: value = {t.t_rrd, t.t_rp, t.t_ras, t.t_rc};
      4'd1: value = {t.t_rcd_wr, t.t_rcd_rd, t.t_ccd, t.t_faw};
      4'd2: value = {t.t_rtp, t.t_wtr, t.t_wl, t.t_rl};
      4'd3: value = {t.t_mrd, t.t_rrefd, t.t_rtrs, t.t_wr};
      4'd4: begin
        value[7:0]   = t.t_xp;
        value[12:8]  = t.dfi_t_rddata_en;
        value[20:16] = t.dfi_t_wrdata;
        value[28:24] = t.dfi_t_rdlat_max;
      end
      4'd5: begin
        value[9:0]   = t.t_rfc_pb;
        value[25:16] = t.t_rfc_ab;
      end
      4'd6: begin
        value[9:0]   = t.t_rfm_pb;
        value[25:16] = t.t_xs;
      end
      4'd7: begin
        value[11:0]  = t.t_refi_pb;
        value[27:16] = t.t_refi;
      end
      4'd8: value[FREQ_W-1:0] = freq;
      default: value = '0;
    endcase
    return value;
  endfunction

  function automatic timing_t tset_write(timing_t t, logic [TsetIdxW-1:0] index,
                                         logic [APB_DATA_W-1:0] value);
    timing_t next;
    next = t;
    case (index)
      4'd0:    {next.t_rrd, next.t_rp, next.t_ras, next.t_rc} = value;
      4'd1:    {next.t_rcd_wr, next.t_rcd_rd, next.t_ccd, next.t_faw} = value;
      4'd2:    {next.t_rtp, next.t_wtr, next.t_wl, next.t_rl} = value;
      4'd3:    {next.t_mrd, next.t_rrefd, next.t_rtrs, next.t_wr} = value;
      4'd4: begin
        next.t_xp            = value[7:0];
        next.dfi_t_rddata_en = value[12:8];
        next.dfi_t_wrdata    = value[20:16];
        next.dfi_t_rdlat_max = value[28:24];
      end
      4'd5: begin
        next.t_rfc_pb = value[9:0];
        next.t_rfc_ab = value[25:16];
      end
      4'd6: begin
        next.t_rfm_pb = value[9:0];
        next.t_xs     = value[25:16];
      end
      4'd7: begin
        next.t_refi_pb = value[11:0];
        next.t_refi    = value[27:16];
      end
      default: next = t;
    endcase
    return next;
  endfunction

  // A timing set is locked while it drives the channels and while an apply runs.
  logic tset_busy;
  logic tset_locked;
  logic tset_apply;
  logic tset_apply_bad;
  logic write_refused;
  logic [1:0] tset_ok;

  // An apply of a set that breaks a rule of the timing table is refused. A
  // tRFCab of 8 tREFIpb at 4X or more would keep quiesce step 3 from ending.
  for (genvar set = 0; set < 2; set++) begin : gen_tset_ok
    logic ccd_ok;
    logic rfc_min_ok;
    logic rfc_ab_ok;
    logic wrdata_ok;

    assign ccd_ok = tset_q[set].t_ccd == 8'd1;
    assign rfc_min_ok = tset_q[set].t_rfc_pb >= 10'd6 && tset_q[set].t_rfm_pb >= 10'd6
        && tset_q[set].t_rfc_ab >= 10'd6;
    assign rfc_ab_ok = 13'(tset_q[set].t_rfc_ab) < {tset_q[set].t_refi_pb[11:2], 3'b000}
        && tset_q[set].t_rfc_ab < tset_q[set].t_refi[11:2];
    assign wrdata_ok = tset_q[set].dfi_t_wrdata >= 5'd3 && tset_q[set].dfi_t_wrdata <= 5'd17
        && {2'b00, tset_q[set].dfi_t_wrdata, 1'b1} <= tset_q[set].t_wl;
    assign tset_ok[set] = ccd_ok && rfc_min_ok && rfc_ab_ok && wrdata_ok
        && tset_q[set].dfi_t_rddata_en != 5'd0;
  end

  assign tset_busy = gts_grg_busy;
  assign tset_locked = tset_hit && (tset_busy || tset_sel == gts_grg_active);
  assign tset_apply_bad = brg_grg_wdata[TsetApplyBit] && !tset_ok[brg_grg_wdata[0]];
  assign tset_apply = write_en && word == TsetCtrlWord && !tset_busy && brg_grg_wdata[TsetApplyBit]
      && !tset_apply_bad;
  assign write_refused = tset_locked || (word == TsetCtrlWord && (tset_busy || tset_apply_bad))
      || (word == FreqCtrlWord && tset_busy);

  // shared control registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= CTRL_CFG_DEFAULT;
    end else if (write_en && ((word >= RefCtrlWord && word <= DfiCtrlWord) || word == QosCtrlWord))
    begin
      cfg_q <= cfg_write(cfg_q, word, brg_grg_wdata);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_rows_q <= FillRowsW'(65536);
    end else if (write_en && word == FillRowsWord) begin
      fill_rows_q <= brg_grg_wdata[FillRowsW-1:0];
    end
  end

  // timing sets and their frequency codes
  for (genvar set = 0; set < 2; set++) begin : gen_tset
    logic set_write;

    assign set_write = write_en && tset_hit && !tset_locked && tset_sel == 1'(set);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tset_q[set] <= TIMING_DEFAULT;
      end else if (set_write && !tset_freq_hit) begin
        tset_q[set] <= tset_write(tset_q[set], tset_idx, brg_grg_wdata);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        freq_q[set] <= FREQ_DEFAULT;
      end else if (set_write && tset_freq_hit) begin
        freq_q[set] <= brg_grg_wdata[FREQ_W-1:0];
      end
    end
  end

  // apply select and switch limits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tset_select_q <= 1'b0;
      accept_max_q  <= AcceptMaxReset;
      lock_max_q    <= LockMaxReset;
    end else begin
      if (write_en && word == TsetCtrlWord && !tset_busy && !tset_apply_bad) begin
        tset_select_q <= brg_grg_wdata[0];
      end
      if (write_en && word == FreqCtrlWord && !tset_busy) begin
        accept_max_q <= brg_grg_wdata[15:0];
        lock_max_q   <= brg_grg_wdata[31:16];
      end
    end
  end

  // outcome of the last apply, cleared when the next one starts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_q   <= 1'b0;
      lock_late_q <= 1'b0;
    end else begin
      if (tset_apply || gts_grg_refused) refused_q <= gts_grg_refused;
      if (tset_apply || gts_grg_lock_late) lock_late_q <= gts_grg_lock_late;
    end
  end

  assign grg_gts_apply = tset_apply;
  assign grg_gts_apply_set = brg_grg_wdata[0];
  assign grg_gts_set_timing = tset_q;
  assign grg_gts_set_freq = freq_q;
  assign grg_gts_accept_max = accept_max_q;
  assign grg_gts_lock_max = lock_max_q;

  assign grp_chn_cfg = cfg_q;
  assign grp_chn_fill_rows = fill_rows_q;

  // power state
  pwr_state_e pwr_req_q;
  pwr_state_e pwr_target_q;
  pwr_state_e pwr_state_q;
  logic       pwr_ack_q;
  pwr_state_e pwr_port;
  pwr_state_e pwr_reg;
  logic       pwr_agree;
  logic       pwr_reached;
  logic       pwr_hold;

  // the reserved encoding counts as self-refresh
  function automatic pwr_state_e pwr_clamp(logic [1:0] value);
    return (value > 2'(PWR_SELF_REF)) ? PWR_SELF_REF : pwr_state_e'(value);
  endfunction

  always_comb begin
    pwr_port    = pwr_clamp(pwr_req_q);
    pwr_reg     = pwr_clamp(pstate_req_q);
    pwr_agree   = 1'b1;
    pwr_reached = 1'b1;
    // With active requested, a channel in an automatic power-down or self-refresh counts as
    // there, because it leaves that state by itself at the next request.
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      pwr_agree = pwr_agree && chn_grp_pwr_state[channel] == chn_grp_pwr_state[0];
      pwr_reached = pwr_reached && (chn_grp_pwr_state[channel] == pwr_target_q
          || (pwr_target_q == PWR_ACTIVE
          && ((chn_grp_pwr_state[channel] == PWR_POWER_DOWN && cfg_q.pd_en)
          || (chn_grp_pwr_state[channel] == PWR_SELF_REF && cfg_q.sr_en))));
    end
  end

  // The channels sit in self-refresh for a switch, which the reported state does not show.
  assign pwr_hold = gts_grg_busy && gts_grg_switch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_req_q    <= PWR_ACTIVE;
      pwr_target_q <= PWR_ACTIVE;
      pwr_state_q  <= PWR_ACTIVE;
      pwr_ack_q    <= 1'b1;
      pstate_req_q <= 2'(PWR_ACTIVE);
    end else begin
      pwr_req_q    <= pwr_req;
      pwr_target_q <= (pwr_reg > pwr_port) ? pwr_reg : pwr_port;
      if (!pwr_hold) pwr_ack_q <= pwr_reached;
      if (pwr_agree && !pwr_hold) pwr_state_q <= chn_grp_pwr_state[0];
      if (write_en && word == PstateReqWord) pstate_req_q <= brg_grg_wdata[1:0];
    end
  end

  assign grp_chn_pwr_req = pwr_target_q;
  assign pwr_state = pwr_state_q;
  assign pwr_ack = pwr_ack_q;

  // interrupt
  logic [ IrqGroupW-1:0] irq_group_set;
  logic [ IrqGroupW-1:0] irq_group_clear;
  logic [APB_DATA_W-1:0] irq_status;
  logic                  irq_q;

  always_comb begin
    irq_group_set = '0;
    irq_group_set[IrqTsetDone] = gts_grg_done;
    irq_group_set[IrqPstateDone] = pwr_reached && !pwr_ack_q && !pwr_hold;
    irq_group_set[IrqTsetRefused] = gts_grg_refused;
    irq_group_set[IrqTsetLockLate] = gts_grg_lock_late;
    irq_group_clear = (write_en && word == IrqStatusWord) ? brg_grg_wdata[IrqGroupW-1:0] : '0;
    irq_status = '0;
    irq_status[IrqGroupW-1:0] = irq_group_q;
    irq_status[IrqChanLsb+:NUM_CHANNELS] = chn_grp_irq;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_group_q  <= '0;
      irq_enable_q <= IrqEnableReset;
      irq_q        <= 1'b0;
    end else begin
      if (|irq_group_set || |irq_group_clear) begin
        irq_group_q <= (irq_group_q & ~irq_group_clear) | irq_group_set;
      end
      if (write_en && word == IrqEnableWord) irq_enable_q <= brg_grg_wdata & IrqWritable;
      irq_q <= |(irq_status & irq_enable_q);
    end
  end

  assign irq = irq_q;

  // group read data
  logic [APB_DATA_W-1:0] group_rdata;
  logic                  group_mapped;

  always_comb begin
    group_rdata  = '0;
    group_mapped = 1'b1;
    if (tset_hit) begin
      group_rdata = tset_read(tset_q[tset_sel], freq_q[tset_sel], tset_idx);
    end else begin
      case (word)
        IdWord: begin
          group_rdata[0]     = ECC_EN;
          group_rdata[1]     = GUARD_EN;
          group_rdata[2]     = RFM_EN;
          group_rdata[3]     = COUNTERS_EN;
          group_rdata[11:8]  = 4'(NUM_CHANNELS);
          group_rdata[31:16] = Version;
        end
        RefCtrlWord, RfmCtrlWord, SchedCtrlWord, WqCtrlWord, PdCtrlWord, SrIdleWord,
            ScrubCtrlWord, DfiCtrlWord, QosCtrlWord:
        group_rdata = cfg_read(cfg_q, word);
        FillRowsWord: group_rdata[FillRowsW-1:0] = fill_rows_q;
        TsetCtrlWord: group_rdata[0] = tset_select_q;
        TsetStatusWord: begin
          group_rdata[0]                      = gts_grg_active;
          group_rdata[TsetBusyBit]            = tset_busy;
          group_rdata[TsetSwitchBit]          = gts_grg_busy && gts_grg_switch;
          group_rdata[TsetRefusedBit]         = refused_q;
          group_rdata[TsetLockLateBit]        = lock_late_q;
          group_rdata[TsetClkReadyBit]        = grp_chn_clk_ready;
          group_rdata[TsetClkFreqLsb+:FREQ_W] = gts_grg_clk_freq;
          group_rdata[TsetClkReqBit]          = gts_clk_req;
          group_rdata[TsetClkAckBit]          = gts_grg_clk_ack;
        end
        FreqCtrlWord: group_rdata = {lock_max_q, accept_max_q};
        PstateReqWord: group_rdata[1:0] = pstate_req_q;
        PstateStatusWord: begin
          group_rdata[1:0]                = pwr_state_q;
          group_rdata[PstateAckBit]       = pwr_ack_q;
          group_rdata[PstateTargetLsb+:2] = pwr_target_q;
        end
        IrqStatusWord: group_rdata = irq_status;
        IrqEnableWord: group_rdata = irq_enable_q;
        default: group_mapped = 1'b0;
      endcase
    end
  end

  // channel windows
  logic chan_mapped;

  assign chan_mapped = chan_word <= ChanLastStatusWord ||
      (chan_word >= ChanFirstCntWord && chan_word <= ChanLastCntWord);

  always_comb begin
    grp_chn_reg_valid = '0;
    grp_chn_reg_valid[chan_idx] = brg_grg_valid && chan_hit && chan_mapped;
  end

  assign grp_chn_reg_write = brg_grg_write;
  assign grp_chn_reg_addr  = brg_grg_addr[CREG_ADDR_W-1:0];
  assign grp_chn_reg_wdata = brg_grg_wdata;

  // response
  logic                  rsp_valid_q;
  logic                  rsp_error_q;
  logic                  rsp_chan_q;
  logic [  ChanIdxW-1:0] rsp_chan_idx_q;
  logic [APB_DATA_W-1:0] rsp_rdata_q;
  logic                  access_error;

  always_comb begin
    if (group_hit) begin
      access_error = !group_mapped || (brg_grg_write && write_refused);
    end else if (chan_hit) begin
      access_error = !chan_mapped;
    end else begin
      access_error = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q    <= 1'b0;
      rsp_error_q    <= 1'b0;
      rsp_chan_q     <= 1'b0;
      rsp_chan_idx_q <= '0;
      rsp_rdata_q    <= '0;
    end else begin
      rsp_valid_q <= brg_grg_valid;
      if (brg_grg_valid) begin
        rsp_error_q    <= access_error;
        rsp_chan_q     <= chan_hit && !access_error && !brg_grg_write;
        rsp_chan_idx_q <= chan_idx;
        rsp_rdata_q    <= (group_hit && !access_error && !brg_grg_write) ? group_rdata : '0;
      end
    end
  end

  assign grg_brg_valid = rsp_valid_q;
  assign grg_brg_error = rsp_error_q;
  assign grg_brg_rdata = rsp_chan_q ? chn_grp_reg_rdata[rsp_chan_idx_q] : rsp_rdata_q;

endmodule
