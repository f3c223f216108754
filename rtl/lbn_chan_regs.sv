module lbn_chan_regs
  import lbn_pkg::*;
#(
    parameter bit ECC_EN = 1'b1,
    parameter bit COUNTERS_EN = 1'b1
) (
    input  logic                         clk,
    input  logic                         rst_n,
    // some event fields are left unread in builds without ECC or counters
    /* verilator lint_off UNUSEDSIGNAL */
    input  chan_evt_t                    chn_crg_evt,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         grp_chn_reg_valid,
    input  logic                         grp_chn_reg_write,
    // byte-offset bits and unused write-data bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [CREG_ADDR_W-1:0] grp_chn_reg_addr,
    input  logic       [ APB_DATA_W-1:0] grp_chn_reg_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       [ APB_DATA_W-1:0] chn_grp_reg_rdata,
    output logic                         chn_grp_irq,
    output logic                         crg_dp_scrub_load,
    output line_addr_t                   crg_dp_scrub_addr,
    input  line_addr_t                   dp_crg_scrub_next
);

  localparam int unsigned IrqW = 5;
  localparam int unsigned EventCountW = 32;
  localparam int unsigned OccW = 7;
  localparam int unsigned OccCountW = EventCountW + OccW - 1;
  localparam int unsigned LogCountW = 16;
  localparam int unsigned WordW = CREG_ADDR_W - 2;

  // register word offsets
  localparam logic [WordW-1:0] IrqStatusWord = 6'h00;
  localparam logic [WordW-1:0] IrqEnableWord = 6'h01;
  localparam logic [WordW-1:0] EccFirstWord = 6'h02;
  localparam logic [WordW-1:0] EccLastWord = 6'h03;
  localparam logic [WordW-1:0] EccCountWord = 6'h04;
  localparam logic [WordW-1:0] ProtoLogWord = 6'h05;
  localparam logic [WordW-1:0] LogCtrlWord = 6'h06;
  localparam logic [WordW-1:0] ScrubAddrWord = 6'h07;
  localparam logic [WordW-1:0] CntCtrlWord = 6'h08;
  localparam logic [WordW-1:0] CntActWord = 6'h09;
  localparam logic [WordW-1:0] CntRdLineWord = 6'h0a;
  localparam logic [WordW-1:0] CntWrLineWord = 6'h0b;
  localparam logic [WordW-1:0] CntRdBeatWord = 6'h0c;
  localparam logic [WordW-1:0] CntWrBeatWord = 6'h0d;
  localparam logic [WordW-1:0] CntRefWord = 6'h0e;
  localparam logic [WordW-1:0] CntRfmWord = 6'h0f;
  localparam logic [WordW-1:0] CntCycleLoWord = 6'h10;
  localparam logic [WordW-1:0] CntOccLoWord = 6'h12;
  localparam logic [WordW-1:0] CntOccHiWord = 6'h13;

  // interrupt status bits
  localparam int unsigned IrqEccSbe = 0;
  localparam int unsigned IrqEccDbe = 1;
  localparam int unsigned IrqRdFault = 2;
  localparam int unsigned IrqProtoErr = 3;
  localparam int unsigned IrqScrubFix = 4;
  localparam logic [IrqW-1:0] IrqBuilt = ECC_EN ? 5'b11111 : 5'b01100;

  // error log field positions
  localparam int unsigned LogDbeBit = 30;
  localparam int unsigned LogValidBit = 31;

  typedef struct packed {
    logic       valid;
    logic       dbe;
    line_addr_t addr;
  } ecc_log_t;

  logic [WordW-1:0] word;
  logic             write_en;
  logic             read_en;

  assign word     = grp_chn_reg_addr[CREG_ADDR_W-1:2];
  assign write_en = grp_chn_reg_valid && grp_chn_reg_write;
  assign read_en  = grp_chn_reg_valid && !grp_chn_reg_write;

  // interrupt status and enable
  logic [IrqW-1:0] irq_status_q;
  logic [IrqW-1:0] irq_enable_q;
  logic [IrqW-1:0] irq_set;
  logic [IrqW-1:0] irq_clear;
  logic            irq_q;

  always_comb begin
    irq_set              = '0;
    irq_set[IrqEccSbe]   = chn_crg_evt.ecc_sbe;
    irq_set[IrqEccDbe]   = chn_crg_evt.ecc_dbe;
    irq_set[IrqRdFault]  = chn_crg_evt.rd_fault;
    irq_set[IrqProtoErr] = chn_crg_evt.proto_err;
    irq_set[IrqScrubFix] = chn_crg_evt.scrub_fix;
    irq_set              = irq_set & IrqBuilt;
    irq_clear            = (write_en && word == IrqStatusWord) ? grp_chn_reg_wdata[IrqW-1:0] : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      if (|irq_set || |irq_clear) irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      if (write_en && word == IrqEnableWord) irq_enable_q <= grp_chn_reg_wdata[IrqW-1:0] & IrqBuilt;
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign chn_grp_irq = irq_q;

  // protocol error log
  logic log_clear;
  logic proto_valid_q;
  tag_t proto_tag_q;

  assign log_clear = write_en && word == LogCtrlWord && grp_chn_reg_wdata[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      proto_valid_q <= 1'b0;
      proto_tag_q   <= '0;
    end else begin
      if (chn_crg_evt.proto_err) begin
        proto_valid_q <= 1'b1;
        proto_tag_q   <= chn_crg_evt.proto_tag;
      end else if (log_clear) begin
        proto_valid_q <= 1'b0;
        proto_tag_q   <= '0;
      end
    end
  end

  // ecc error log
  ecc_log_t                 ecc_first;
  ecc_log_t                 ecc_last;
  logic     [LogCountW-1:0] ecc_sbe_count;
  logic     [LogCountW-1:0] ecc_dbe_count;

  if (ECC_EN) begin : gen_ecc_log
    ecc_log_t                 first_q;
    ecc_log_t                 last_q;
    ecc_log_t                 entry;
    logic     [LogCountW-1:0] sbe_count_q;
    logic     [LogCountW-1:0] dbe_count_q;
    logic                     error;

    assign error = chn_crg_evt.ecc_sbe || chn_crg_evt.ecc_dbe;
    assign entry = '{valid: 1'b1, dbe: chn_crg_evt.ecc_dbe, addr: chn_crg_evt.ecc_addr};

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        first_q     <= '0;
        last_q      <= '0;
        sbe_count_q <= '0;
        dbe_count_q <= '0;
      end else begin
        if (error && !first_q.valid) begin
          first_q <= entry;
        end else if (log_clear) begin
          first_q <= '0;
        end

        if (error) begin
          last_q <= entry;
        end else if (log_clear) begin
          last_q <= '0;
        end

        // counts saturate
        if (chn_crg_evt.ecc_sbe && !(&sbe_count_q)) begin
          sbe_count_q <= sbe_count_q + 1'b1;
        end else if (log_clear) begin
          sbe_count_q <= '0;
        end

        if (chn_crg_evt.ecc_dbe && !(&dbe_count_q)) begin
          dbe_count_q <= dbe_count_q + 1'b1;
        end else if (log_clear) begin
          dbe_count_q <= '0;
        end
      end
    end

    assign ecc_first     = first_q;
    assign ecc_last      = last_q;
    assign ecc_sbe_count = sbe_count_q;
    assign ecc_dbe_count = dbe_count_q;
  end else begin : gen_no_ecc_log
    assign ecc_first     = '0;
    assign ecc_last      = '0;
    assign ecc_sbe_count = '0;
    assign ecc_dbe_count = '0;
  end

  // performance counters
  logic                   cnt_enable;
  logic [EventCountW-1:0] cnt_act;
  logic [EventCountW-1:0] cnt_rd_line;
  logic [EventCountW-1:0] cnt_wr_line;
  logic [EventCountW-1:0] cnt_rd_beat;
  logic [EventCountW-1:0] cnt_wr_beat;
  logic [EventCountW-1:0] cnt_ref;
  logic [EventCountW-1:0] cnt_rfm;
  logic [EventCountW-1:0] cnt_cycle;
  logic [  OccCountW-1:0] cnt_occ;

  if (COUNTERS_EN) begin : gen_counters
    // counter indices, the occupancy counter last
    localparam int unsigned NumCounters = 9;
    localparam int unsigned IndexW = 4;
    localparam int unsigned ServiceSlots = 2 ** IndexW;
    localparam int unsigned CycleIndex = 7;
    localparam int unsigned OccIndex = 8;
    localparam int unsigned LowW = 4;
    localparam int unsigned OccLowW = 10;
    localparam int unsigned HighW = EventCountW - LowW;

    typedef struct packed {
      logic            act;
      logic            rd_line;
      logic            wr_line;
      logic            rd_beat;
      logic            wr_beat;
      logic            refresh;
      logic            rfm;
      logic [OccW-1:0] occ;
    } count_evt_t;

    count_evt_t                               evt_q;
    logic                                     enable_q;
    logic                                     clear_q;
    logic                                     step;
    logic       [    OccIndex-1:0]            event_bits;
    logic       [    OccIndex-1:0][ LowW-1:0] low_q;
    logic       [     OccLowW-1:0]            occ_low_q;
    logic       [       OccLowW:0]            occ_low_sum;
    logic       [ NumCounters-1:0]            wrap;
    logic       [ NumCounters-1:0]            pending_q;
    logic       [ServiceSlots-1:0]            pending_slots;
    logic       [ NumCounters-1:0][HighW-1:0] high_q;
    logic       [      IndexW-1:0]            service_q;
    logic                                     read_cycle_q;
    logic       [      IndexW-1:0]            service_next;
    logic       [ NumCounters-1:0]            shared_select_q;
    logic       [       HighW-1:0]            shared_sum;
    logic                                     serve;
    logic       [ NumCounters-1:0]            high_load;

    assign step = enable_q && !clear_q;

    function automatic logic [IndexW-1:0] counter_index(logic [WordW-1:0] value);
      case (value)
        CntActWord:    return IndexW'(0);
        CntRdLineWord: return IndexW'(1);
        CntWrLineWord: return IndexW'(2);
        CntRdBeatWord: return IndexW'(3);
        CntWrBeatWord: return IndexW'(4);
        CntRefWord:    return IndexW'(5);
        CntRfmWord:    return IndexW'(6);
        CntCycleLoWord: return IndexW'(CycleIndex);
        CntOccLoWord, CntOccHiWord: return IndexW'(OccIndex);
        default: return '0;
      endcase
    endfunction

    // event stage
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        evt_q <= '0;
      end else begin
        evt_q.act     <= chn_crg_evt.act;
        evt_q.rd_line <= chn_crg_evt.rd_line;
        evt_q.wr_line <= chn_crg_evt.wr_line;
        evt_q.rd_beat <= chn_crg_evt.rd_beat_busy;
        evt_q.wr_beat <= chn_crg_evt.wr_beat_busy;
        evt_q.refresh <= chn_crg_evt.ref_pb || chn_crg_evt.ref_ab;
        evt_q.rfm     <= chn_crg_evt.rfm;
        evt_q.occ     <= OccW'(chn_crg_evt.rq_count) + OccW'(chn_crg_evt.wq_count);
      end
    end

    // A clear acts one cycle after its write, so the register decode stays out of the adders.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        enable_q <= 1'b1;
        clear_q  <= 1'b0;
      end else begin
        if (write_en && word == CntCtrlWord) enable_q <= grp_chn_reg_wdata[0];
        clear_q <= write_en && word == CntCtrlWord && grp_chn_reg_wdata[1];
      end
    end

    // low bits
    assign event_bits = {
      1'b1,
      evt_q.rfm,
      evt_q.refresh,
      evt_q.wr_beat,
      evt_q.rd_beat,
      evt_q.wr_line,
      evt_q.rd_line,
      evt_q.act
    };
    assign occ_low_sum = {1'b0, occ_low_q} + (OccLowW + 1)'(step ? evt_q.occ : '0);

    always_comb begin
      for (int index = 0; index < OccIndex; index++) begin
        wrap[index] = step && event_bits[index] && low_q[index] == '1;
      end
      wrap[OccIndex] = occ_low_sum[OccLowW];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        low_q     <= '0;
        occ_low_q <= '0;
      end else begin
        for (int index = 0; index < OccIndex; index++) begin
          low_q[index] <= (low_q[index] + LowW'(step && event_bits[index])) & {LowW{!clear_q}};
        end
        occ_low_q <= occ_low_sum[OccLowW-1:0] & {OccLowW{!clear_q}};
      end
    end

    // Upper bits share one incrementer. A carry out of the low bits waits as pending until
    // the service pointer reaches its counter, at most 11 cycles later because a read takes
    // the incrementer for one cycle in five at most, and no low part wraps again within 16.
    // A read adds the pending carry of its counter, so every read is exact.
    always_comb begin
      service_next = service_q;
      if (!read_cycle_q) begin
        service_next = (service_q == IndexW'(NumCounters - 1)) ? '0 : service_q + 1'b1;
      end
    end

    // The counter on the incrementer is decoded a cycle ahead, so that a flop drives the
    // select of the upper bits and the read data.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_cycle_q    <= 1'b0;
        service_q       <= '0;
        shared_select_q <= NumCounters'(1);
        pending_q       <= '0;
      end else begin
        read_cycle_q <= read_en;
        service_q    <= service_next;
        for (int index = 0; index < NumCounters; index++) begin
          shared_select_q[index] <= (read_en ? counter_index(word) : service_next) ==
              IndexW'(index);
        end
        for (int index = 0; index < NumCounters; index++) begin
          pending_q[index] <= !clear_q && (wrap[index]
              || (pending_q[index] && !(serve && service_q == IndexW'(index))));
        end
      end
    end

    logic [HighW-1:0] shared_high;
    logic             shared_pending;

    always_comb begin
      shared_high = '0;
      for (int index = 0; index < NumCounters; index++) begin
        shared_high |= shared_select_q[index] ? high_q[index] : '0;
      end
    end

    assign shared_pending = |(shared_select_q & pending_q);

    // The copy covers every code of the service pointer, so the read stays in range. Codes past
    // the last counter read zero.
    assign pending_slots = ServiceSlots'(pending_q);
    assign serve = !read_cycle_q && pending_slots[service_q];
    assign shared_sum = shared_high + HighW'(read_cycle_q ? shared_pending : 1'b1);

    for (genvar index = 0; index < NumCounters; index++) begin : gen_high
      logic             high_clk;
      logic [HighW-1:0] value_q;

      assign high_load[index] = clear_q || (serve && service_q == IndexW'(index));

      lbn_clock_gate u_high_gate (
          .clk      (clk),
          .enable   (high_load[index]),
          .gated_clk(high_clk)
      );

      always_ff @(posedge high_clk or negedge rst_n) begin
        if (!rst_n) begin
          value_q <= '0;
        end else begin
          value_q <= clear_q ? '0 : shared_sum;
        end
      end

      assign high_q[index] = value_q;
    end

    // the values below are right only in the cycle after a read, when the group takes them
    assign cnt_enable  = enable_q;
    assign cnt_act     = {shared_sum, low_q[0]};
    assign cnt_rd_line = {shared_sum, low_q[1]};
    assign cnt_wr_line = {shared_sum, low_q[2]};
    assign cnt_rd_beat = {shared_sum, low_q[3]};
    assign cnt_wr_beat = {shared_sum, low_q[4]};
    assign cnt_ref     = {shared_sum, low_q[5]};
    assign cnt_rfm     = {shared_sum, low_q[6]};
    assign cnt_cycle   = {shared_sum, low_q[CycleIndex]};
    assign cnt_occ     = {shared_sum, occ_low_q};
  end else begin : gen_no_counters
    assign cnt_enable  = 1'b0;
    assign cnt_act     = '0;
    assign cnt_rd_line = '0;
    assign cnt_wr_line = '0;
    assign cnt_rd_beat = '0;
    assign cnt_wr_beat = '0;
    assign cnt_ref     = '0;
    assign cnt_rfm     = '0;
    assign cnt_cycle   = '0;
    assign cnt_occ     = '0;
  end

  // patrol-scrub address
  line_addr_t scrub_next;

  if (ECC_EN) begin : gen_scrub_addr
    assign crg_dp_scrub_load = write_en && word == ScrubAddrWord;
    assign crg_dp_scrub_addr = grp_chn_reg_wdata[LINE_ADDR_W-1:0];
    assign scrub_next        = dp_crg_scrub_next;
  end else begin : gen_no_scrub_addr
    logic unused_scrub;

    assign crg_dp_scrub_load = 1'b0;
    assign crg_dp_scrub_addr = '0;
    assign scrub_next        = '0;
    assign unused_scrub      = ^dp_crg_scrub_next;
  end

  // read data
  logic [     WordW-1:0] read_word_q;
  logic [APB_DATA_W-1:0] rdata;

  function automatic logic [APB_DATA_W-1:0] ecc_log_word(ecc_log_t entry);
    logic [APB_DATA_W-1:0] value;
    value              = APB_DATA_W'(entry.addr);
    value[LogDbeBit]   = entry.dbe;
    value[LogValidBit] = entry.valid;
    return value;
  endfunction

  // Only the word is registered, so the data of an access is that of the next cycle,
  // which is when the group takes it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_word_q <= '0;
    end else if (read_en) begin
      read_word_q <= word;
    end
  end

  always_comb begin
    rdata = '0;
    case (read_word_q)
      IrqStatusWord: rdata[IrqW-1:0] = irq_status_q;
      IrqEnableWord: rdata[IrqW-1:0] = irq_enable_q;
      EccFirstWord: rdata = ecc_log_word(ecc_first);
      EccLastWord: rdata = ecc_log_word(ecc_last);
      EccCountWord: rdata = {ecc_dbe_count, ecc_sbe_count};
      ProtoLogWord: begin
        rdata[TAG_W-1:0]   = proto_tag_q;
        rdata[LogValidBit] = proto_valid_q;
      end
      ScrubAddrWord: rdata[LINE_ADDR_W-1:0] = scrub_next;
      CntCtrlWord: rdata[0] = cnt_enable;
      CntActWord: rdata = cnt_act;
      CntRdLineWord: rdata = cnt_rd_line;
      CntWrLineWord: rdata = cnt_wr_line;
      CntRdBeatWord: rdata = cnt_rd_beat;
      CntWrBeatWord: rdata = cnt_wr_beat;
      CntRefWord: rdata = cnt_ref;
      CntRfmWord: rdata = cnt_rfm;
      CntCycleLoWord: rdata = cnt_cycle;
      CntOccLoWord: rdata = cnt_occ[APB_DATA_W-1:0];
      CntOccHiWord: rdata = APB_DATA_W'(cnt_occ[OccCountW-1:APB_DATA_W]);
      default: rdata = '0;
    endcase
  end

  assign chn_grp_reg_rdata = rdata;

endmodule
