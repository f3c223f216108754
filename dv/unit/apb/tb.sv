module tb;
  import lbn_pkg::*;

`ifdef TB_NO_ECC
  parameter bit ECC_EN = 1'b0;
`else
  parameter bit ECC_EN = 1'b1;
`endif
`ifdef TB_NO_GUARD
  parameter bit GUARD_EN = 1'b0;
`else
  parameter bit GUARD_EN = 1'b1;
`endif
`ifdef TB_NO_RFM
  parameter bit RFM_EN = 1'b0;
`else
  parameter bit RFM_EN = 1'b1;
`endif
`ifdef TB_NO_COUNTERS
  parameter bit COUNTERS_EN = 1'b0;
`else
  parameter bit COUNTERS_EN = 1'b1;
`endif

  localparam int ClkHalfPs = 1111;
  localparam int TransferTimeout = 4000;

  // register and field tables compiled from the software header
  import "DPI-C" function int lbn_reg_count();
  import "DPI-C" function void lbn_reg_info(
    input  int index,
    input  int ecc_en,
    input  int guard_en,
    input  int rfm_en,
    input  int counters_en,
    output int offset,
    output int reset,
    output int rw,
    output int w1c,
    output int flags
  );
  import "DPI-C" function int lbn_cfg_field_count();
  import "DPI-C" function void lbn_cfg_field(
    input int index,
    output string name,
    output int offset,
    output int shift,
    output int mask
  );
  import "DPI-C" function int lbn_tim_field_count();
  import "DPI-C" function void lbn_tim_field(
    input int index,
    output string name,
    output int offset,
    output int shift,
    output int mask
  );
  import "DPI-C" function int lbn_addr_tset(
    input int set,
    input int reg_offset
  );
  import "DPI-C" function int lbn_addr_chn(
    input int channel,
    input int reg_offset
  );
  import "DPI-C" function int lbn_const(
    input string name,
    output int value
  );

  localparam int FlagChannel = 1;
  localparam int FlagVolatile = 2;
  localparam int FlagLive = 32;
  localparam int FlagTset = 16;

  // clocks and resets
  logic clk;
  logic pclk;
  logic rst_n;
  logic presetn;
  int   pclk_half_ps;

  initial begin
    clk = 1'b0;
    forever #(ClkHalfPs * 1ps) clk = ~clk;
  end

  initial begin
    pclk = 1'b0;
    if (!$value$plusargs("pclk_half_ps=%d", pclk_half_ps)) pclk_half_ps = 3701;
    /* verilator lint_off ZERODLY */
    forever #(pclk_half_ps * 1ps) pclk = ~pclk;
    /* verilator lint_on ZERODLY */
  end

  // dut
  logic                               psel;
  logic                               penable;
  logic                               pwrite;
  logic       [  APB_ADDR_W-1:0]      paddr;
  logic       [  APB_DATA_W-1:0]      pwdata;
  logic       [  APB_DATA_W-1:0]      prdata;
  logic                               pready;
  logic                               pslverr;
  logic                               irq;
  pwr_state_e                         pwr_req;
  pwr_state_e                         pwr_state;
  logic                               pwr_ack;
  logic       [NUM_CHANNELS-1:0]      up_req_ready;
  logic       [NUM_CHANNELS-1:0]      up_wdata_ready;
  logic       [NUM_CHANNELS-1:0]      up_rdata_valid;
  up_rdata_t  [NUM_CHANNELS-1:0]      up_rdata;
  logic       [NUM_CHANNELS-1:0]      up_wrsp_valid;
  tag_t       [NUM_CHANNELS-1:0]      up_wrsp_tag;
  logic       [NUM_CHANNELS-1:0][1:0] up_rd_credit;
  logic       [NUM_CHANNELS-1:0][1:0] up_wr_credit;
  logic       [NUM_CHANNELS-1:0]      up_init_busy;
  row_cmd_t   [NUM_CHANNELS-1:0]      dfi_row_cmd_p0;
  row_cmd_t   [NUM_CHANNELS-1:0]      dfi_row_cmd_p1;
  col_cmd_t   [NUM_CHANNELS-1:0]      dfi_col_cmd_p0;
  col_cmd_t   [NUM_CHANNELS-1:0]      dfi_col_cmd_p1;
  logic       [NUM_CHANNELS-1:0]      dfi_wrdata_en;
  beat_t      [NUM_CHANNELS-1:0]      dfi_wrdata;
  ecc_beat_t  [NUM_CHANNELS-1:0]      dfi_wrdata_ecc;
  bmask_t     [NUM_CHANNELS-1:0]      dfi_wrdata_mask;
  logic       [NUM_CHANNELS-1:0]      dfi_rddata_en;
  logic       [NUM_CHANNELS-1:0]      dfi_reset_n;
  logic       [NUM_CHANNELS-1:0]      dfi_init_start;
  freq_t      [NUM_CHANNELS-1:0]      dfi_frequency;
  logic       [NUM_CHANNELS-1:0]      dfi_phymstr_ack;
  logic                               clk_req;
  freq_t                              clk_req_freq;
  logic                               clk_ack;
  freq_t                              clk_freq;

  // The clock source acknowledges every request at once with the requested code.
  assign clk_ack  = clk_req;
  assign clk_freq = clk_req_freq;

  lbn_group #(
      .ECC_EN     (ECC_EN),
      .GUARD_EN   (GUARD_EN),
      .RFM_EN     (RFM_EN),
      .COUNTERS_EN(COUNTERS_EN)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .pclk             (pclk),
      .presetn          (presetn),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .irq              (irq),
      .pwr_req          (pwr_req),
      .pwr_state        (pwr_state),
      .pwr_ack          (pwr_ack),
      .clk_req          (clk_req),
      .clk_req_freq     (clk_req_freq),
      .clk_ack          (clk_ack),
      .clk_freq         (clk_freq),
      .up_req_valid     ('0),
      .up_req_ready     (up_req_ready),
      .up_req           ('0),
      .up_wdata_valid   ('0),
      .up_wdata_ready   (up_wdata_ready),
      .up_wdata         ('0),
      .up_rdata_valid   (up_rdata_valid),
      .up_rdata_ready   ('1),
      .up_rdata         (up_rdata),
      .up_wrsp_valid    (up_wrsp_valid),
      .up_wrsp_ready    ('1),
      .up_wrsp_tag      (up_wrsp_tag),
      .up_rd_credit     (up_rd_credit),
      .up_wr_credit     (up_wr_credit),
      .up_init_busy     (up_init_busy),
      .dfi_row_cmd_p0   (dfi_row_cmd_p0),
      .dfi_row_cmd_p1   (dfi_row_cmd_p1),
      .dfi_col_cmd_p0   (dfi_col_cmd_p0),
      .dfi_col_cmd_p1   (dfi_col_cmd_p1),
      .dfi_wrdata_en    (dfi_wrdata_en),
      .dfi_wrdata       (dfi_wrdata),
      .dfi_wrdata_ecc   (dfi_wrdata_ecc),
      .dfi_wrdata_mask  (dfi_wrdata_mask),
      .dfi_rddata_en    (dfi_rddata_en),
      .dfi_rddata_valid ('0),
      .dfi_rddata       ('0),
      .dfi_rddata_ecc   ('0),
      .dfi_reset_n      (dfi_reset_n),
      .dfi_init_start   (dfi_init_start),
      .dfi_frequency    (dfi_frequency),
      .dfi_init_complete('0),
      .dfi_phymstr_req  ('0),
      .dfi_phymstr_ack  (dfi_phymstr_ack),
      .dfi_temp_rate    ({NUM_CHANNELS{TEMP_RATE_1X}})
  );

  task automatic delay_ps(int unsigned value);
    /* verilator lint_off ZERODLY */
    #(value * 1ps);
    /* verilator lint_on ZERODLY */
  endtask

  // results
  int checks = 0;
  int errors = 0;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 50) $display("ERROR %0t: %s", $time, message);
    end
  endfunction

  function automatic int addr_of(string name);
    int value;
    if (lbn_const(name, value) == 0) $fatal(1, "unknown header constant %s", name);
    return value;
  endfunction

  // reset history, used to judge every response
  typedef struct {
    longint assert_time;
    longint release_time;
  } window_t;

  window_t core_resets[$];
  longint last_apb_release = 0;
  longint last_core_assert = -1;
  longint link_margin;

  function automatic bit core_reset_overlaps(longint start_time, longint end_time);
    foreach (core_resets[index]) begin
      longint release_time = core_resets[index].release_time;
      if (release_time < 0) release_time = end_time;
      if (core_resets[index].assert_time <= end_time && release_time + link_margin >= start_time)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit started_in_core_reset(longint start_time);
    foreach (core_resets[index]) begin
      if (start_time >= core_resets[index].assert_time &&
          (core_resets[index].release_time < 0 || start_time <= core_resets[index].release_time))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic core_reset_assert();
    window_t window;
    if ($test$plusargs("trace")) $display("core reset assert %0d", $time);
    rst_n = 1'b0;
    window.assert_time = $time;
    window.release_time = -1;
    core_resets.push_back(window);
    last_core_assert = $time;
    model_core_reset();
  endtask

  task automatic apb_reset_assert();
    if ($test$plusargs("trace")) $display("apb reset assert %0d", $time);
    presetn = 1'b0;
  endtask

  task automatic apb_reset_release();
    if ($test$plusargs("trace")) $display("apb reset release %0d", $time);
    presetn = 1'b1;
    last_apb_release = $time;
  endtask

  task automatic core_reset_release();
    if ($test$plusargs("trace")) $display("core reset release %0d", $time);
    rst_n = 1'b1;
    core_resets[$].release_time = $time;
  endtask

  longint transfer_bound;

  // apb master, driving at the falling edge and sampling before the rising edge
  typedef struct {
    bit                    write;
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] wdata;
    logic [APB_DATA_W-1:0] rdata;
    bit                    error;
    bit                    abandoned;
    bit                    timed_out;
    longint                start_time;
    longint                end_time;
  } xfer_t;

  task automatic apb_xfer(inout xfer_t xfer);
    int waits = 0;
    xfer.abandoned = 1'b0;
    xfer.timed_out = 1'b0;
    xfer.error = 1'b0;
    xfer.rdata = '0;
    @(negedge pclk);
    while (!presetn) @(negedge pclk);
    xfer.start_time = $time;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = xfer.write;
    paddr = xfer.addr;
    pwdata = xfer.wdata;
    @(negedge pclk);
    if (!presetn) begin
      xfer.abandoned = 1'b1;
    end else begin
      penable = 1'b1;
      forever begin
        #1ps;
        if (pready) begin
          xfer.rdata = prdata;
          xfer.error = pslverr;
          @(negedge pclk);
          break;
        end
        @(negedge pclk);
        if (!presetn) begin
          xfer.abandoned = 1'b1;
          break;
        end
        waits++;
        if (waits > TransferTimeout) begin
          xfer.timed_out = 1'b1;
          break;
        end
      end
    end
    psel = 1'b0;
    penable = 1'b0;
    xfer.end_time = $time;
    if (!xfer.abandoned && !core_reset_overlaps(xfer.start_time, xfer.end_time)) begin
      if (xfer.start_time > last_apb_release + link_margin) begin
        check(xfer.end_time - xfer.start_time <= transfer_bound, $sformatf(
              "transfer to %h took %0d ps, bound %0d ps",
              xfer.addr,
              xfer.end_time - xfer.start_time,
              transfer_bound
              ));
      end else begin
        check(xfer.end_time <= last_apb_release + link_margin + transfer_bound, $sformatf(
              "transfer to %h after an apb reset ended at %0d ps", xfer.addr, xfer.end_time));
      end
    end
    check(!xfer.timed_out, $sformatf("transfer to %h timed out", xfer.addr));
  endtask

  task automatic apb_write(input int addr, input logic [31:0] wdata, output bit error);
    xfer_t xfer;
    xfer.write = 1'b1;
    xfer.addr  = APB_ADDR_W'(addr);
    xfer.wdata = wdata;
    apb_xfer(xfer);
    error = xfer.error;
  endtask

  task automatic apb_read(input int addr, output logic [31:0] rdata, output bit error);
    xfer_t xfer;
    xfer.write = 1'b0;
    xfer.addr  = APB_ADDR_W'(addr);
    xfer.wdata = '0;
    apb_xfer(xfer);
    rdata = xfer.rdata;
    error = xfer.error;
  endtask

  task automatic write_ok(input int addr, input logic [31:0] wdata);
    bit error;
    apb_write(addr, wdata, error);
    check(!error, $sformatf("write %h: unexpected PSLVERR", addr));
  endtask

  task automatic read_expect(input int addr, input logic [31:0] expected, input logic [31:0] mask,
                             input string what);
    bit error;
    logic [31:0] rdata;
    apb_read(addr, rdata, error);
    check(!error, $sformatf("%s: read %h: unexpected PSLVERR", what, addr));
    check((rdata & mask) == (expected & mask), $sformatf(
          "%s: read %h = %h, expected %h (mask %h)", what, addr, rdata, expected, mask));
  endtask

  task automatic read_value(input int addr, output logic [31:0] rdata);
    bit error;
    apb_read(addr, rdata, error);
    check(!error, $sformatf("read %h: unexpected PSLVERR", addr));
  endtask

  // register list expanded over channels and timing sets
  typedef struct {
    int          addr;
    int          offset;
    logic [31:0] reset;
    logic [31:0] rw;
    logic [31:0] w1c;
    int          flags;
    int          set;
  } reg_t;

  reg_t regs[$];

  task automatic build_reg_list();
    for (int index = 0; index < lbn_reg_count(); index++) begin
      int offset, reset, rw, w1c, flags;
      reg_t entry;
      lbn_reg_info(index, int'(ECC_EN), int'(GUARD_EN), int'(RFM_EN), int'(COUNTERS_EN), offset,
                   reset, rw, w1c, flags);
      entry.offset = offset;
      entry.reset = reset;
      entry.rw = rw;
      entry.w1c = w1c;
      entry.flags = flags;
      entry.set = -1;
      if ((flags & FlagChannel) != 0) begin
        for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
          entry.addr = lbn_addr_chn(channel, offset);
          regs.push_back(entry);
        end
      end else if ((flags & FlagTset) != 0) begin
        for (int set = 0; set < 2; set++) begin
          entry.addr = lbn_addr_tset(set, offset);
          entry.set  = set;
          regs.push_back(entry);
        end
      end else begin
        entry.addr = offset;
        regs.push_back(entry);
      end
    end
  endtask

  // register model for the traffic tests
  logic [31:0] model          [int];
  bit          model_uncertain[int];
  logic [31:0] model_mask     [int];
  logic [31:0] model_reset    [int];
  int          scratch        [$];

  // values of abandoned writes that may or may not have been applied
  typedef struct {
    int          addr;
    logic [31:0] value;
  } alt_t;

  alt_t model_alts[$];

  function automatic void model_forget(int addr);
    for (int index = model_alts.size() - 1; index >= 0; index--) begin
      if (model_alts[index].addr == addr) model_alts.delete(index);
    end
    model_uncertain[addr] = 1'b0;
  endfunction

  function automatic void model_core_reset();
    foreach (model[addr]) begin
      model[addr] = model_reset[addr];
      model_uncertain[addr] = 1'b0;
    end
    model_alts.delete();
  endfunction

  function automatic void model_add(int addr);
    foreach (regs[index]) begin
      if (regs[index].addr == addr) begin
        model_mask[addr] = regs[index].rw;
        model_reset[addr] = regs[index].reset;
        model[addr] = regs[index].reset;
        model_uncertain[addr] = 1'b0;
        scratch.push_back(addr);
        return;
      end
    end
    $fatal(1, "address %h not in the register table", addr);
  endfunction

  function automatic void model_compare(int addr, logic [31:0] rdata, string what);
    logic [31:0] value = rdata & model_mask[addr];
    if (model_uncertain[addr]) begin
      bit found = value == model[addr];
      foreach (model_alts[index]) begin
        if (model_alts[index].addr == addr && model_alts[index].value == value) found = 1'b1;
      end
      check(found, $sformatf(
            "%s: %h = %h, expected %h or an abandoned write", what, addr, value, model[addr]));
      model[addr] = value;
      model_forget(addr);
    end else begin
      check(value == model[addr], $sformatf(
            "%s: %h = %h, expected %h", what, addr, value, model[addr]));
    end
  endfunction

  // one transfer of the traffic tests, judged against the model and the reset history
  task automatic traffic_xfer(input int addr, input bit write, input string what);
    xfer_t xfer;
    xfer.write = write;
    xfer.addr  = APB_ADDR_W'(addr);
    xfer.wdata = $urandom();
    apb_xfer(xfer);
    if ($test$plusargs("trace"))
      $display(
          "xfer %0d..%0d %s %h %h -> %h err %0d abandoned %0d",
          xfer.start_time,
          xfer.end_time,
          write ? "W" : "R",
          addr,
          xfer.wdata,
          xfer.rdata,
          xfer.error,
          xfer.abandoned
      );
    if (xfer.timed_out) return;
    if (xfer.abandoned) begin
      if (write && xfer.start_time > last_core_assert) begin
        alt_t alt;
        alt.addr  = addr;
        alt.value = xfer.wdata & model_mask[addr];
        model_alts.push_back(alt);
        model_uncertain[addr] = 1'b1;
      end
      return;
    end
    if (started_in_core_reset(xfer.start_time)) begin
      check(xfer.error, $sformatf(
            "%s: transfer to %h started in core reset without PSLVERR", what, addr));
    end
    if (xfer.error) begin
      check(core_reset_overlaps(xfer.start_time, xfer.end_time), $sformatf(
            "%s: PSLVERR from %h outside any core reset", what, addr));
      return;
    end
    if (xfer.start_time <= last_core_assert) return;
    if (write) begin
      model[addr] = xfer.wdata & model_mask[addr];
      model_forget(addr);
    end else begin
      model_compare(addr, xfer.rdata, what);
    end
  endtask

  // expected values of the broadcast settings, from the header's field table
  function automatic longint unsigned cfg_value(string name);
    ctrl_cfg_t cfg = dut.grp_chn_cfg;
    case (name)
      "ref_en": return 64'(cfg.ref_en);
      "ref_pb_en": return 64'(cfg.ref_pb_en);
      "ref_postpone_max": return 64'(cfg.ref_postpone_max);
      "ref_pullin_max": return 64'(cfg.ref_pullin_max);
      "ref_early_debt": return 64'(cfg.ref_early_debt);
      "rfm_en": return 64'(cfg.rfm_en);
      "rfm_threshold": return 64'(cfg.rfm_threshold);
      "rfm_ref_decrement": return 64'(cfg.rfm_ref_decrement);
      "page_idle_close": return 64'(cfg.page_idle_close);
      "streak_max": return 64'(cfg.streak_max);
      "drain_max": return 64'(cfg.drain_max);
      "turn_max": return 64'(cfg.turn_max);
      "wq_high_mark": return 64'(cfg.wq_high_mark);
      "wq_low_mark": return 64'(cfg.wq_low_mark);
      "wq_age_max": return 64'(cfg.wq_age_max);
      "pd_en": return 64'(cfg.pd_en);
      "pd_idle": return 64'(cfg.pd_idle);
      "sr_en": return 64'(cfg.sr_en);
      "sr_idle": return 64'(cfg.sr_idle);
      "scrub_en": return 64'(cfg.scrub_en);
      "scrub_interval": return 64'(cfg.scrub_interval);
      "rd_timeout": return 64'(cfg.rd_timeout);
      "qos_en": return 64'(cfg.qos_en);
      "qos_run_max": return 64'(cfg.qos_run_max);
      "fill_rows": return 64'(dut.grp_chn_fill_rows);
      default: $fatal(1, "no settings field %s", name);
    endcase
    return 0;
  endfunction

  function automatic longint unsigned tim_value(timing_t timing, string name);
    case (name)
      "t_rc": return 64'(timing.t_rc);
      "t_ras": return 64'(timing.t_ras);
      "t_rp": return 64'(timing.t_rp);
      "t_rrd": return 64'(timing.t_rrd);
      "t_faw": return 64'(timing.t_faw);
      "t_ccd": return 64'(timing.t_ccd);
      "t_rcd_rd": return 64'(timing.t_rcd_rd);
      "t_rcd_wr": return 64'(timing.t_rcd_wr);
      "t_rl": return 64'(timing.t_rl);
      "t_wl": return 64'(timing.t_wl);
      "t_wtr": return 64'(timing.t_wtr);
      "t_rtp": return 64'(timing.t_rtp);
      "t_wr": return 64'(timing.t_wr);
      "t_rtrs": return 64'(timing.t_rtrs);
      "t_rrefd": return 64'(timing.t_rrefd);
      "t_mrd": return 64'(timing.t_mrd);
      "t_xp": return 64'(timing.t_xp);
      "t_rfc_pb": return 64'(timing.t_rfc_pb);
      "t_rfc_ab": return 64'(timing.t_rfc_ab);
      "t_rfm_pb": return 64'(timing.t_rfm_pb);
      "t_xs": return 64'(timing.t_xs);
      "t_refi_pb": return 64'(timing.t_refi_pb);
      "t_refi": return 64'(timing.t_refi);
      "dfi_t_rddata_en": return 64'(timing.dfi_t_rddata_en);
      "dfi_t_wrdata": return 64'(timing.dfi_t_wrdata);
      "dfi_t_rdlat_max": return 64'(timing.dfi_t_rdlat_max);
      default: $fatal(1, "no timing field %s", name);
    endcase
    return 0;
  endfunction

  // register values as last written, per address
  logic [31:0] written[int];

  function automatic logic [31:0] written_or_reset(int addr);
    if (written.exists(addr)) return written[addr];
    foreach (regs[index]) if (regs[index].addr == addr) return regs[index].reset;
    $fatal(1, "address %h not in the register table", addr);
    return '0;
  endfunction

  function automatic void check_cfg_outputs(string what);
    for (int index = 0; index < lbn_cfg_field_count(); index++) begin
      string name;
      int offset, shift, mask;
      logic [31:0] field;
      longint unsigned expected;
      lbn_cfg_field(index, name, offset, shift, mask);
      field = (written_or_reset(offset) & 32'(mask)) >> shift;
      expected = 64'(field);
      check(cfg_value(name) == expected, $sformatf(
            "%s: %s = %0d, expected %0d", what, name, cfg_value(name), expected));
    end
  endfunction

  function automatic void check_timing(timing_t timing, int set, string what);
    for (int index = 0; index < lbn_tim_field_count(); index++) begin
      string name;
      int offset, shift, mask;
      logic [31:0] field;
      longint unsigned expected;
      lbn_tim_field(index, name, offset, shift, mask);
      field = (written_or_reset(lbn_addr_tset(set, offset)) & 32'(mask)) >> shift;
      expected = 64'(field);
      check(tim_value(timing, name) == expected, $sformatf(
            "%s: set %0d %s = %0d, expected %0d", what, set, name, tim_value(timing, name), expected
            ));
    end
  endfunction

  // channel stand-ins, forced in the testbench only
  logic       [NUM_CHANNELS-1:0] ack_stand_in;
  int                            ack_delay    [NUM_CHANNELS];
  pwr_state_e [NUM_CHANNELS-1:0] pwr_stand_in;
  chan_evt_t                     evt_stand_in [NUM_CHANNELS];

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : gen_ack
    initial begin
      ack_stand_in[channel] = 1'b0;
      ack_delay[channel] = 1;
      forever begin
        @(posedge clk);
        if (dut.grp_chn_tset_req != ack_stand_in[channel]) begin
          repeat (ack_delay[channel]) @(posedge clk);
          ack_stand_in[channel] <= dut.grp_chn_tset_req;
        end
      end
    end
  end

  // timing-set apply monitor
  int      load_count;
  bit      apply_watch;
  timing_t timing_before;
  timing_t timing_at_load;

  always @(posedge clk) begin
    if (apply_watch && rst_n) begin
      if (dut.grp_chn_tset_load) begin
        load_count++;
        timing_at_load = dut.grp_chn_timing;
        check(dut.grp_chn_tset_req, "load without request");
        check(&dut.chn_grp_tset_ack, "load before every channel acknowledged");
      end
      if (!(&dut.chn_grp_tset_ack) && load_count == 0) begin
        check(dut.grp_chn_timing == timing_before,
              "timing changed before every channel acknowledged");
      end
    end
  end

  // tests
  task automatic wait_pclk(int cycles);
    repeat (cycles) @(negedge pclk);
  endtask

  // The post-reset clock handshake has ended by the first access, so CLK_READY reads as set.
  function automatic logic [31:0] live_reset(int addr, logic [31:0] reset);
    if (addr == addr_of("LBN_TSET_STATUS"))
      return reset | addr_of("LBN_TSET_STATUS_CLK_READY_MASK");
    return reset;
  endfunction

  task automatic test_reset_values(string what);
    foreach (regs[index]) begin
      bit error;
      logic [31:0] rdata;
      apb_read(regs[index].addr, rdata, error);
      check(!error, $sformatf("%s: read %h: unexpected PSLVERR", what, regs[index].addr));
      if ((regs[index].flags & FlagVolatile) == 0) begin
        check(rdata == live_reset(regs[index].addr, regs[index].reset), $sformatf(
              "%s: %h = %h, header reset value %h", what, regs[index].addr, rdata, regs[index].reset
              ));
      end
    end
  endtask

  task automatic test_unmapped();
    int addrs[] = '{
        'h0004,
        'h0038,
        'h003c,
        'h004c,
        'h0070,
        'h00a4,
        'h00bc,
        'h00e4,
        'h00fc,
        'h0ffc,
        'h10fc,
        'h1050,
        'h1058,
        'h17fc,
        'h1800,
        'h2000,
        'hfffc
    };
    foreach (addrs[index]) begin
      bit error;
      logic [31:0] rdata;
      apb_read(addrs[index], rdata, error);
      check(error && rdata == 0, $sformatf("unmapped read %h not refused", addrs[index]));
      apb_write(addrs[index], $urandom(), error);
      check(error, $sformatf("unmapped write %h not refused", addrs[index]));
    end
  endtask

  task automatic test_read_write();
    int active_set = 0;
    foreach (regs[index]) begin
      logic [31:0] wdata;
      bit error;
      int addr = regs[index].addr;
      // a live register reads its source, which test_scrub_addr drives
      if (regs[index].rw == 0 || regs[index].w1c != 0) continue;
      if ((regs[index].flags & FlagLive) != 0) continue;
      wdata = $urandom();
      if (addr == addr_of("LBN_TSET_CTRL")) wdata &= ~addr_of("LBN_TSET_CTRL_APPLY_MASK");
      apb_write(addr, wdata, error);
      if (regs[index].set == active_set) begin
        check(error, $sformatf("write to active timing set %h not refused", addr));
        continue;
      end
      check(!error, $sformatf("write %h: unexpected PSLVERR", addr));
      written[addr] = (regs[index].reset & ~regs[index].rw) | (wdata & regs[index].rw);
    end
    foreach (regs[index]) begin
      int addr = regs[index].addr;
      if (regs[index].rw == 0 || regs[index].w1c != 0) continue;
      if ((regs[index].flags & FlagLive) != 0) continue;
      read_expect(addr, written_or_reset(addr), '1, "read back");
    end
    check_cfg_outputs("settings outputs");
    check_timing(dut.grp_chn_timing, 0, "active timing");
  endtask

  bit group_forcing = 1'b0;

  always @(ack_stand_in or pwr_stand_in or group_forcing) begin
    if (group_forcing) begin
      force dut.chn_grp_tset_ack = ack_stand_in;
      force dut.chn_grp_pwr_state = pwr_stand_in;
    end else begin
      release dut.chn_grp_tset_ack;
      release dut.chn_grp_pwr_state;
    end
  end

  task automatic force_stand_ins();
    group_forcing = 1'b1;
  endtask

  task automatic release_stand_ins();
    group_forcing = 1'b0;
  endtask

  // polls BUSY until it falls, at most max_polls times
  task automatic wait_apply_done(int max_polls, string what, output logic [31:0] status);
    int polls = 0;
    do begin
      read_value(addr_of("LBN_TSET_STATUS"), status);
      polls++;
    end while ((status & addr_of("LBN_TSET_STATUS_BUSY_MASK")) != 0 && polls < max_polls);
    check(polls < max_polls, $sformatf("%s: apply never finished", what));
  endtask

  task automatic apply_set(int set, string what);
    logic [31:0] status;
    timing_before = dut.grp_chn_timing;
    load_count = 0;
    apply_watch = 1'b1;
    write_ok(addr_of("LBN_TSET_CTRL"), ((set != 0) ? addr_of("LBN_TSET_CTRL_SELECT_MASK"
             ) : 0) | addr_of("LBN_TSET_CTRL_APPLY_MASK"));
    wait_apply_done(200, what, status);
    apply_watch = 1'b0;
    check(((status & addr_of("LBN_TSET_STATUS_ACTIVE_MASK")) != 0) == (set != 0), $sformatf(
          "%s: active set %h", what, status));
    check(load_count == 1, $sformatf("%s: %0d load pulses", what, load_count));
    check(!dut.grp_chn_tset_req, $sformatf("%s: request still high", what));
    check_timing(timing_at_load, set, {what, " at load"});
    check_timing(dut.grp_chn_timing, set, {what, " after apply"});
  endtask

  // A random timing-set word bent to the rules of the timing table, so that the apply is taken.
  function automatic logic [31:0] legal_timing_word(int reg_index, logic [31:0] value);
    case (reg_index)
      1: value[15:8] = 8'd1;
      2: value[15:14] = 2'b11;
      4: begin
        value[8] = 1'b1;
        value[20:16] = {2'b00, value[18:16]} + 5'd3;
      end
      5: begin
        value[9] = 1'b1;
        value[25:16] = {4'd0, value[21:16]} | 10'd6;
      end
      6: value[9] = 1'b1;
      7: begin
        value[11] = 1'b1;
        value[27] = 1'b1;
      end
      default: ;
    endcase
    return value;
  endfunction

  task automatic test_apply();
    bit error;
    logic [31:0] status;
    logic [31:0] tim7;
    logic [31:0] select_before;
    force_stand_ins();
    for (int channel = 0; channel < NUM_CHANNELS; channel++)
      ack_delay[channel] = $urandom_range(1, 40);
    write_ok(addr_of("LBN_IRQ_STATUS"), addr_of("LBN_IRQ_TSET_DONE_MASK"));

    // the code of the active set A is locked like its timings
    apb_write(lbn_addr_tset(0, addr_of("LBN_TIM8")), 1, error);
    check(error, "write to the code of the active set A not refused");
    read_expect(lbn_addr_tset(0, addr_of("LBN_TIM8")), 0, '1, "code of set A after the refused write");

    // Set B takes the code of set A, so that both applies are updates, because no PHY stand-in
    // answers a frequency switch here.
    write_ok(lbn_addr_tset(1, addr_of("LBN_TIM8")), 0);
    written[lbn_addr_tset(1, addr_of("LBN_TIM8"))] = 0;

    // new values into the shadow set, then apply
    for (int reg_index = 0; reg_index < 8; reg_index++) begin
      int addr = lbn_addr_tset(1, reg_index * 4);
      logic [31:0] value = legal_timing_word(reg_index, $urandom());
      write_ok(addr, value);
      foreach (regs[index]) begin
        if (regs[index].addr == addr) written[addr] = value & regs[index].rw;
      end
    end
    // a tREFIpb that puts tRFCab above 8 tREFIpb at 4X makes the apply refused
    tim7 = written[lbn_addr_tset(1, 28)];
    read_value(addr_of("LBN_TSET_CTRL"), select_before);
    write_ok(lbn_addr_tset(1, 28), {tim7[31:12], 12'd0});
    apb_write(addr_of("LBN_TSET_CTRL"), addr_of("LBN_TSET_CTRL_SELECT_MASK") | addr_of(
              "LBN_TSET_CTRL_APPLY_MASK"), error);
    check(error, "apply of a set with tRFCab above 8 tREFIpb at 4X not refused");
    read_expect(addr_of("LBN_TSET_STATUS"), addr_of("LBN_TSET_STATUS_CLK_READY_MASK"), '1,
                "nothing applied after a refused apply");
    read_expect(addr_of("LBN_TSET_CTRL"), select_before, '1,
                "select unchanged after a refused apply");
    write_ok(lbn_addr_tset(1, 28), tim7);
    apply_set(1, "apply set B");
    read_expect(addr_of("LBN_IRQ_STATUS"), addr_of("LBN_IRQ_TSET_DONE_MASK"), addr_of(
                "LBN_IRQ_TSET_DONE_MASK"), "apply done status");
    write_ok(addr_of("LBN_IRQ_STATUS"), addr_of("LBN_IRQ_TSET_DONE_MASK"));
    read_expect(addr_of("LBN_IRQ_STATUS"), 0, addr_of("LBN_IRQ_TSET_DONE_MASK"),
                "apply done cleared");

    // the new active set is locked, the old one is the shadow now
    apb_write(lbn_addr_tset(1, 0), $urandom(), error);
    check(error, "write to the active set B not refused");
    write_ok(lbn_addr_tset(0, 0), 32'h0305_0709);
    written[lbn_addr_tset(0, 0)] = 32'h0305_0709;
    check_timing(dut.grp_chn_timing, 1, "shadow write");

    // both sets and the control are locked while an apply waits for a slow channel
    ack_delay[3] = 200 + 80 * (pclk_half_ps / ClkHalfPs + 1);
    write_ok(addr_of("LBN_TSET_CTRL"), addr_of("LBN_TSET_CTRL_APPLY_MASK"));
    read_expect(addr_of("LBN_TSET_STATUS"), addr_of("LBN_TSET_STATUS_BUSY_MASK") | addr_of(
                "LBN_TSET_STATUS_ACTIVE_MASK") | addr_of("LBN_TSET_STATUS_CLK_READY_MASK"), '1,
                "busy while waiting");
    apb_write(lbn_addr_tset(0, 4), $urandom(), error);
    check(error, "write to set A during apply not refused");
    apb_write(lbn_addr_tset(1, 4), $urandom(), error);
    check(error, "write to set B during apply not refused");
    apb_write(addr_of("LBN_TSET_CTRL"), addr_of("LBN_TSET_CTRL_SELECT_MASK"), error);
    check(error, "control write during apply not refused");
    check(dut.grp_chn_tset_req && !dut.grp_chn_tset_load, "request held for the slow channel");
    check_timing(dut.grp_chn_timing, 1, "old set while waiting");
    timing_before = dut.grp_chn_timing;
    load_count = 0;
    apply_watch = 1'b1;
    wait_apply_done(1000, "slow apply", status);
    apply_watch = 1'b0;
    check(load_count == 1, $sformatf("slow apply: %0d load pulses", load_count));
    check_timing(dut.grp_chn_timing, 0, "slow apply to set A");
    ack_delay[3] = 1;
    release_stand_ins();
  endtask

  task automatic drive_pwr(pwr_state_e port_value);
    @(negedge clk);
    pwr_req = port_value;
  endtask

  task automatic wait_clk(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic test_power();
    logic [31:0] status;
    int shift = addr_of("LBN_PSTATE_STATUS_TARGET_SHIFT");
    int pd_ctrl = addr_of("LBN_PD_CTRL");
    logic [31:0] pd_ctrl_before = written_or_reset(pd_ctrl);
    force_stand_ins();

    // The random settings of earlier tests can leave sr_en set, and with it a channel in
    // self-refresh meets an active request. Clear both enables so that only the states count.
    write_ok(pd_ctrl, pd_ctrl_before & ~(addr_of("LBN_PD_CTRL_PD_EN_MASK") | addr_of(
             "LBN_PD_CTRL_SR_EN_MASK")));
    for (int channel = 0; channel < NUM_CHANNELS; channel++) pwr_stand_in[channel] = PWR_ACTIVE;
    write_ok(addr_of("LBN_IRQ_STATUS"), addr_of("LBN_IRQ_PSTATE_DONE_MASK"));

    // the register asks for power-down, the port for active
    drive_pwr(PWR_ACTIVE);
    write_ok(addr_of("LBN_PSTATE_REQ"), 1);
    wait_clk(4);
    check(dut.grp_chn_pwr_req == PWR_POWER_DOWN, "register request ignored");
    check(!pwr_ack && pwr_state == PWR_ACTIVE, "ack before any channel moved");

    // channels move one by one
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      @(negedge clk);
      pwr_stand_in[channel] = PWR_POWER_DOWN;
      wait_clk(3);
      if (channel < NUM_CHANNELS - 1) begin
        check(pwr_state == PWR_ACTIVE && !pwr_ack, $sformatf(
              "state moved with %0d channels in power-down", channel + 1));
      end
    end
    check(pwr_state == PWR_POWER_DOWN && pwr_ack, "power-down not reported");
    read_expect(addr_of("LBN_PSTATE_STATUS"), 32'(1) | addr_of("LBN_PSTATE_STATUS_ACK_MASK"
                ) | (32'(1) << shift), '1, "power-down status");
    read_expect(addr_of("LBN_IRQ_STATUS"), addr_of("LBN_IRQ_PSTATE_DONE_MASK"), addr_of(
                "LBN_IRQ_PSTATE_DONE_MASK"), "power-state done");
    write_ok(addr_of("LBN_IRQ_STATUS"), addr_of("LBN_IRQ_PSTATE_DONE_MASK"));

    // the port asks for self-refresh, the deeper request wins
    drive_pwr(PWR_SELF_REF);
    wait_clk(4);
    check(dut.grp_chn_pwr_req == PWR_SELF_REF, "port request ignored");
    check(!pwr_ack && pwr_state == PWR_POWER_DOWN, "ack for a state not reached");
    @(negedge clk);
    pwr_stand_in[0] = PWR_SELF_REF;
    wait_clk(3);
    check(pwr_state == PWR_POWER_DOWN, "state changed while channels disagree");
    @(negedge clk);
    pwr_stand_in = {NUM_CHANNELS{PWR_SELF_REF}};
    wait_clk(3);
    check(pwr_state == PWR_SELF_REF && pwr_ack, "self-refresh not reported");

    // reserved register value counts as self-refresh
    drive_pwr(PWR_ACTIVE);
    write_ok(addr_of("LBN_PSTATE_REQ"), 3);
    wait_clk(4);
    check(dut.grp_chn_pwr_req == PWR_SELF_REF, "reserved request value");
    read_value(addr_of("LBN_PSTATE_STATUS"), status);
    check(((status & addr_of("LBN_PSTATE_STATUS_TARGET_MASK")) >> shift) == 2, $sformatf(
          "target in status %h", status));

    // back to active
    write_ok(addr_of("LBN_PSTATE_REQ"), 0);
    wait_clk(4);
    check(dut.grp_chn_pwr_req == PWR_ACTIVE && !pwr_ack, "return to active");
    @(negedge clk);
    pwr_stand_in = {NUM_CHANNELS{PWR_ACTIVE}};
    wait_clk(3);
    check(pwr_state == PWR_ACTIVE && pwr_ack, "active not reported");
    write_ok(addr_of("LBN_IRQ_STATUS"), addr_of("LBN_IRQ_PSTATE_DONE_MASK"));
    write_ok(pd_ctrl, pd_ctrl_before);
    release_stand_ins();
  endtask

  // automatic low-power states count as active for the acknowledge
  task automatic test_power_ack();
    int pd_ctrl = addr_of("LBN_PD_CTRL");
    int pd_en_mask = addr_of("LBN_PD_CTRL_PD_EN_MASK");
    int sr_en_mask = addr_of("LBN_PD_CTRL_SR_EN_MASK");
    int done_mask = addr_of("LBN_IRQ_PSTATE_DONE_MASK");
    int sleeper = $urandom_range(0, NUM_CHANNELS - 1);
    force_stand_ins();
    pwr_stand_in = {NUM_CHANNELS{PWR_ACTIVE}};
    drive_pwr(PWR_ACTIVE);
    write_ok(addr_of("LBN_PSTATE_REQ"), 0);
    write_ok(pd_ctrl, pd_en_mask);
    wait_clk(4);
    check(pwr_ack && pwr_state == PWR_ACTIVE, "ack with every channel active");
    write_ok(addr_of("LBN_IRQ_STATUS"), done_mask);

    // power-down on idle with pd_en set
    @(negedge clk);
    pwr_stand_in[sleeper] = PWR_POWER_DOWN;
    wait_clk(3);
    check(pwr_ack, "ack dropped by an automatic power-down");
    check(pwr_state == PWR_ACTIVE, "state moved while the channels disagree");
    read_expect(addr_of("LBN_IRQ_STATUS"), 0, done_mask, "no power-state event while ack holds");

    // without pd_en the same channel misses the request
    write_ok(pd_ctrl, 0);
    wait_clk(3);
    check(!pwr_ack, "ack with a channel in power-down and pd_en clear");
    write_ok(pd_ctrl, pd_en_mask);
    wait_clk(3);
    check(pwr_ack, "ack not restored with pd_en set");
    read_expect(addr_of("LBN_IRQ_STATUS"), done_mask, done_mask, "power-state event on the rise");
    write_ok(addr_of("LBN_IRQ_STATUS"), done_mask);

    // self-refresh on idle counts only with sr_en
    @(negedge clk);
    pwr_stand_in[(sleeper+1)%NUM_CHANNELS] = PWR_SELF_REF;
    wait_clk(3);
    check(!pwr_ack, "ack with a channel in self-refresh and sr_en clear");
    write_ok(pd_ctrl, pd_en_mask | sr_en_mask);
    wait_clk(3);
    check(pwr_ack, "ack missing with sr_en set");

    // every channel asleep on its own
    @(negedge clk);
    pwr_stand_in = {NUM_CHANNELS{PWR_POWER_DOWN}};
    wait_clk(3);
    check(pwr_ack && pwr_state == PWR_POWER_DOWN, "state or ack with every channel in power-down");

    // an explicit power-down request still needs the state itself
    write_ok(addr_of("LBN_PSTATE_REQ"), 1);
    wait_clk(3);
    check(pwr_ack, "power-down request with every channel there");
    @(negedge clk);
    pwr_stand_in[sleeper] = PWR_SELF_REF;
    wait_clk(3);
    check(!pwr_ack, "power-down request acknowledged with a channel in self-refresh");

    write_ok(addr_of("LBN_PSTATE_REQ"), 0);
    write_ok(pd_ctrl, addr_of("LBN_PD_CTRL_RESET"));
    @(negedge clk);
    pwr_stand_in = {NUM_CHANNELS{PWR_ACTIVE}};
    wait_clk(3);
    check(pwr_ack && pwr_state == PWR_ACTIVE, "back to active");
    write_ok(addr_of("LBN_IRQ_STATUS"), done_mask);
    release_stand_ins();
  endtask

  // patrol-scrub address, loaded into the datapath and read back from it
  int scrub_loads[NUM_CHANNELS];
  line_addr_t scrub_load_addr[NUM_CHANNELS];
  int scrub_force_channel = -1;
  line_addr_t scrub_next_stand_in;

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : gen_scrub
    always @(posedge clk) begin
      if (dut.gen_channel[channel].u_channel.u_chan_regs.crg_dp_scrub_load) begin
        scrub_loads[channel]++;
        scrub_load_addr[channel] = dut.gen_channel[channel].u_channel.u_chan_regs.crg_dp_scrub_addr;
      end
    end

    always @(scrub_force_channel or scrub_next_stand_in) begin
      if (scrub_force_channel == channel)
        force dut.gen_channel[channel].u_channel.u_chan_regs.dp_crg_scrub_next = scrub_next_stand_in;
      else release dut.gen_channel[channel].u_channel.u_chan_regs.dp_crg_scrub_next;
    end
  end

  task automatic test_scrub_addr();
    int channel = $urandom_range(0, NUM_CHANNELS - 1);
    int addr = lbn_addr_chn(channel, addr_of("LBN_CHN_SCRUB_ADDR"));
    int mask = addr_of("LBN_CHN_SCRUB_ADDR_ADDR_MASK");
    write_ok(addr_of("LBN_SCRUB_CTRL"), 0);
    for (int pass = 0; pass < 4; pass++) begin
      logic [31:0] wdata = $urandom();
      logic [31:0] expected = ECC_EN ? (wdata & mask) : 0;
      for (int other = 0; other < NUM_CHANNELS; other++) scrub_loads[other] = 0;
      write_ok(addr, wdata);
      wait_clk(2);
      for (int other = 0; other < NUM_CHANNELS; other++) begin
        int loads = (other == channel && ECC_EN) ? 1 : 0;
        check(scrub_loads[other] == loads, $sformatf(
              "channel %0d: %0d scrub-address loads for one write", other, scrub_loads[other]));
      end
      if (ECC_EN) begin
        check(32'(scrub_load_addr[channel]) == expected, $sformatf(
              "scrub address %h loaded for %h", scrub_load_addr[channel], wdata));
      end

      // with the scrubber off the next patrol line is the written one
      read_expect(addr, expected, '1, "scrub address read back");

      // the read shows the datapath's address, not the written value
      scrub_next_stand_in = line_addr_t'($urandom());
      scrub_force_channel = channel;
      read_expect(addr, ECC_EN ? 32'(scrub_next_stand_in) : 0, '1, "next patrol address");
      scrub_force_channel = -1;
      channel = (channel + 1 + $urandom_range(0, NUM_CHANNELS - 2)) % NUM_CHANNELS;
      addr = lbn_addr_chn(channel, addr_of("LBN_CHN_SCRUB_ADDR"));
    end
  endtask

  // channel events, forced for one cycle at a time
  task automatic pulse_event(int channel, chan_evt_t value);
    @(negedge clk);
    evt_stand_in[channel] = value;
    @(negedge clk);
    evt_stand_in[channel] = '0;
  endtask

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : gen_evt
    bit forcing = 1'b0;
    always @(evt_stand_in[channel] or forcing) begin
      if (forcing)
        force dut.gen_channel[channel].u_channel.u_chan_regs.chn_crg_evt = evt_stand_in[channel];
      else release dut.gen_channel[channel].u_channel.u_chan_regs.chn_crg_evt;
    end
  end

  task automatic set_forcing(int channel, bit value);
    case (channel)
      0: gen_evt[0].forcing = value;
      1: gen_evt[1].forcing = value;
      2: gen_evt[2].forcing = value;
      3: gen_evt[3].forcing = value;
      4: gen_evt[4].forcing = value;
      5: gen_evt[5].forcing = value;
      6: gen_evt[6].forcing = value;
      default: gen_evt[7].forcing = value;
    endcase
  endtask

  task automatic test_interrupts();
    int channel = $urandom_range(0, NUM_CHANNELS - 1);
    int base = lbn_addr_chn(channel, 0);
    chan_evt_t evt = '0;
    logic [31:0] all_bits;
    logic [31:0] channel_bit = 32'(1) << (addr_of("LBN_IRQ_CHANNEL_SHIFT") + channel);
    all_bits = ECC_EN ? 32'h1f : 32'h0c;
    set_forcing(channel, 1'b1);
    write_ok(addr_of("LBN_IRQ_ENABLE"), 0);
    write_ok(base + addr_of("LBN_CHN_IRQ_ENABLE"), 0);
    write_ok(base + addr_of("LBN_CHN_IRQ_STATUS"), '1);

    // every cause sets its own status bit
    evt.ecc_sbe = 1'b1;
    pulse_event(channel, evt);
    evt = '0;
    evt.ecc_dbe = 1'b1;
    pulse_event(channel, evt);
    evt = '0;
    evt.rd_fault = 1'b1;
    pulse_event(channel, evt);
    evt = '0;
    evt.proto_err = 1'b1;
    evt.proto_tag = 6'h2a;
    pulse_event(channel, evt);
    evt = '0;
    evt.scrub_fix = 1'b1;
    pulse_event(channel, evt);
    read_expect(base + addr_of("LBN_CHN_IRQ_STATUS"), all_bits, '1, "channel status");
    check(!irq && !dut.chn_grp_irq[channel], "interrupt while disabled");

    // enables at both levels
    write_ok(base + addr_of("LBN_CHN_IRQ_ENABLE"), addr_of("LBN_CHN_IRQ_PROTO_ERR_MASK"));
    wait_clk(4);
    check(dut.chn_grp_irq[channel] && !irq, "group enable ignored");
    read_expect(addr_of("LBN_IRQ_STATUS"), channel_bit, addr_of("LBN_IRQ_CHANNEL_MASK"),
                "group status channel line");
    write_ok(addr_of("LBN_IRQ_ENABLE"), channel_bit);
    wait_clk(4);
    check(irq, "channel interrupt not raised");

    // write one to clear, other bits stay
    write_ok(base + addr_of("LBN_CHN_IRQ_STATUS"), addr_of("LBN_CHN_IRQ_PROTO_ERR_MASK"));
    read_expect(base + addr_of("LBN_CHN_IRQ_STATUS"), all_bits & ~addr_of(
                "LBN_CHN_IRQ_PROTO_ERR_MASK"), '1, "after one clear");
    wait_clk(4);
    check(!irq, "interrupt after clear");
    write_ok(base + addr_of("LBN_CHN_IRQ_STATUS"), 0);
    read_expect(base + addr_of("LBN_CHN_IRQ_STATUS"), all_bits & ~addr_of(
                "LBN_CHN_IRQ_PROTO_ERR_MASK"), '1, "zero write");

    // an event in the cycle of the clear wins over it, timed by the access itself
    evt = '0;
    evt.rd_fault = 1'b1;
    fork
      write_ok(base + addr_of("LBN_CHN_IRQ_STATUS"), addr_of("LBN_CHN_IRQ_RD_FAULT_MASK"));
      begin
        do @(negedge clk); while (!dut.brg_grg_valid);
        evt_stand_in[channel] = evt;
        @(negedge clk);
        evt_stand_in[channel] = '0;
      end
    join
    read_expect(base + addr_of("LBN_CHN_IRQ_STATUS"), addr_of("LBN_CHN_IRQ_RD_FAULT_MASK"), addr_of(
                "LBN_CHN_IRQ_RD_FAULT_MASK"), "set against clear");
    write_ok(base + addr_of("LBN_CHN_IRQ_STATUS"), '1);
    read_expect(base + addr_of("LBN_CHN_IRQ_STATUS"), 0, '1, "all cleared");
    write_ok(base + addr_of("LBN_CHN_IRQ_ENABLE"), 0);
    write_ok(addr_of("LBN_IRQ_ENABLE"), addr_of("LBN_IRQ_ENABLE_RESET"));
    set_forcing(channel, 1'b0);
  endtask

  task automatic test_error_log();
    int channel = $urandom_range(0, NUM_CHANNELS - 1);
    int base = lbn_addr_chn(channel, 0);
    chan_evt_t evt;
    line_addr_t first_addr = line_addr_t'($urandom());
    line_addr_t last_addr = line_addr_t'($urandom());
    int sbe_count = 0;
    int dbe_count = 0;
    logic [31:0] valid = addr_of("LBN_CHN_ECC_VALID_MASK");
    logic [31:0] dbe = addr_of("LBN_CHN_ECC_DBE_MASK");
    set_forcing(channel, 1'b1);
    write_ok(base + addr_of("LBN_CHN_LOG_CTRL"), addr_of("LBN_CHN_LOG_CTRL_CLEAR_MASK"));
    for (int index = 0; index < 6; index++) begin
      evt = '0;
      evt.ecc_addr = (index == 0) ? first_addr : (index == 5) ? last_addr :
          line_addr_t'($urandom());
      if (index == 5 || $urandom_range(0, 1) != 0) begin
        evt.ecc_dbe = 1'b1;
        dbe_count++;
      end else begin
        evt.ecc_sbe = 1'b1;
        sbe_count++;
      end
      pulse_event(channel, evt);
      if (index == 0) begin
        if (ECC_EN) begin
          read_expect(base + addr_of("LBN_CHN_ECC_FIRST"),
                      valid | (evt.ecc_dbe ? dbe : 0) | 32'(first_addr), '1, "first ecc error");
        end
      end
    end
    evt = '0;
    evt.proto_err = 1'b1;
    evt.proto_tag = 6'h15;
    pulse_event(channel, evt);
    if (ECC_EN) begin
      read_expect(base + addr_of("LBN_CHN_ECC_LAST"), valid | dbe | 32'(last_addr), '1,
                  "last ecc error");
      read_expect(base + addr_of("LBN_CHN_ECC_COUNT"), (32'(dbe_count) << addr_of(
                  "LBN_CHN_ECC_COUNT_DBE_SHIFT")) | (32'(sbe_count) << addr_of(
                  "LBN_CHN_ECC_COUNT_SBE_SHIFT")), '1, "ecc counts");
    end else begin
      read_expect(base + addr_of("LBN_CHN_ECC_FIRST"), 0, '1, "no ecc log");
      read_expect(base + addr_of("LBN_CHN_ECC_COUNT"), 0, '1, "no ecc counts");
    end
    read_expect(base + addr_of("LBN_CHN_PROTO_LOG"), addr_of("LBN_CHN_PROTO_LOG_VALID_MASK"
                ) | 32'h15, '1, "protocol log");
    write_ok(base + addr_of("LBN_CHN_LOG_CTRL"), addr_of("LBN_CHN_LOG_CTRL_CLEAR_MASK"));
    read_expect(base + addr_of("LBN_CHN_ECC_FIRST"), 0, '1, "log cleared");
    read_expect(base + addr_of("LBN_CHN_ECC_LAST"), 0, '1, "log cleared");
    read_expect(base + addr_of("LBN_CHN_ECC_COUNT"), 0, '1, "log cleared");
    read_expect(base + addr_of("LBN_CHN_PROTO_LOG"), 0, '1, "log cleared");
    write_ok(base + addr_of("LBN_CHN_IRQ_STATUS"), '1);
    set_forcing(channel, 1'b0);
  endtask

  // counters, compared with counts kept by the testbench
  longint cycle_count;
  longint occ_count;
  int     occ_level;
  bit     cycle_watch = 1'b0;
  longint cycle_at_read;
  longint occ_at_read;
  event   preset_request;
  event   preset_done;
  longint preset_cycle;
  longint preset_occ;

  if (COUNTERS_EN) begin : gen_cycle_model
    // the counts as they stand in the cycle after each read access of channel 0
    always @(posedge clk) begin
      if (cycle_watch) begin
        if (dut.gen_channel[0].u_channel.u_chan_regs.gen_counters.clear_q) begin
          cycle_count = 0;
          occ_count   = 0;
        end else if (dut.gen_channel[0].u_channel.u_chan_regs.gen_counters.enable_q) begin
          cycle_count++;
          occ_count += occ_level;
        end
        if (dut.gen_channel[0].u_channel.u_chan_regs.read_en) begin
          cycle_at_read = cycle_count;
          occ_at_read   = occ_count;
        end
      end
    end

    // upper bits of the stopped cycle and occupancy counters, held for one cycle
    always @(preset_request) begin
      @(negedge clk);
      force dut.gen_channel[0].u_channel.u_chan_regs.gen_counters.gen_high[7].value_q =
          28'(preset_cycle);
      force dut.gen_channel[0].u_channel.u_chan_regs.gen_counters.gen_high[8].value_q =
          28'(preset_occ);
      @(negedge clk);
      release dut.gen_channel[0].u_channel.u_chan_regs.gen_counters.gen_high[7].value_q;
      release dut.gen_channel[0].u_channel.u_chan_regs.gen_counters.gen_high[8].value_q;
      ->preset_done;
    end
  end

  task automatic preset_high(longint cycle_value, longint occ_value);
    preset_cycle = cycle_value;
    preset_occ   = occ_value;
    ->preset_request;
    @(preset_done);
  endtask

  task automatic read_wide(int addr, output logic [47:0] value);
    logic [31:0] low, high;
    read_value(addr, low);
    read_value(addr + 4, high);
    check(high[31:16] == 0, $sformatf("upper bits of %h set", addr + 4));
    value = {high[15:0], low};
  endtask

  task automatic test_counters();
    int channel = 0;
    int base = lbn_addr_chn(channel, 0);
    longint act = 0, rd_line = 0, wr_line = 0, rd_beat = 0, wr_beat = 0, refresh = 0, rfm = 0;
    longint occ = 0;
    int cycles = $urandom_range(200, 600);
    logic [47:0] wide;
    logic [31:0] low;
    chan_evt_t evt;
    set_forcing(channel, 1'b1);
    cycle_count = 0;
    cycle_watch = 1'b1;
    write_ok(base + addr_of("LBN_CHN_CNT_CTRL"), addr_of("LBN_CHN_CNT_CTRL_ENABLE_MASK") | addr_of(
             "LBN_CHN_CNT_CTRL_CLEAR_MASK"));
    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      evt = '0;
      evt.act = 1'($urandom());
      evt.rd_line = 1'($urandom());
      evt.wr_line = 1'($urandom());
      evt.rd_beat_busy = 1'($urandom());
      evt.wr_beat_busy = 1'($urandom());
      evt.ref_pb = ($urandom_range(0, 7) == 0);
      evt.ref_ab = !evt.ref_pb && ($urandom_range(0, 15) == 0);
      evt.rfm = ($urandom_range(0, 7) == 0);
      evt.rq_count = 6'($urandom_range(0, 32));
      evt.wq_count = 6'($urandom_range(0, 32));
      evt_stand_in[channel] = evt;
      act += 64'(evt.act);
      rd_line += 64'(evt.rd_line);
      wr_line += 64'(evt.wr_line);
      rd_beat += 64'(evt.rd_beat_busy);
      wr_beat += 64'(evt.wr_beat_busy);
      refresh += 64'(evt.ref_pb || evt.ref_ab);
      rfm += 64'(evt.rfm);
      occ += 64'(evt.rq_count) + 64'(evt.wq_count);
    end
    @(negedge clk);
    evt_stand_in[channel] = '0;
    wait_clk(4);
    write_ok(base + addr_of("LBN_CHN_CNT_CTRL"), 0);
    wait_clk(4);
    cycle_watch = 1'b0;
    if (!COUNTERS_EN) {act, rd_line, wr_line, rd_beat, wr_beat, refresh, rfm, occ} = '0;
    read_expect(base + addr_of("LBN_CHN_CNT_ACT"), 32'(act), '1, "activate count");
    read_expect(base + addr_of("LBN_CHN_CNT_RD_LINE"), 32'(rd_line), '1, "read lines");
    read_expect(base + addr_of("LBN_CHN_CNT_WR_LINE"), 32'(wr_line), '1, "write lines");
    read_expect(base + addr_of("LBN_CHN_CNT_RD_BEAT"), 32'(rd_beat), '1, "read beats");
    read_expect(base + addr_of("LBN_CHN_CNT_WR_BEAT"), 32'(wr_beat), '1, "write beats");
    read_expect(base + addr_of("LBN_CHN_CNT_REF"), 32'(refresh), '1, "refreshes");
    read_expect(base + addr_of("LBN_CHN_CNT_RFM"), 32'(rfm), '1, "rfm");
    read_wide(base + addr_of("LBN_CHN_CNT_OCC_LO"), wide);
    check(wide == 48'(occ), $sformatf("occupancy %0d, expected %0d", wide, occ));
    read_wide(base + addr_of("LBN_CHN_CNT_CYCLE"), wide);
    if (COUNTERS_EN) begin
      check(wide == 48'(cycle_count), $sformatf("cycles %0d, expected %0d", wide, cycle_count));
      check(cycle_count >= 64'(cycles), "cycle window shorter than the event window");
    end else begin
      check(wide == 0, "cycle counter without counters");
    end

    // frozen counters stay, clear zeroes them
    wait_clk(50);
    read_expect(base + addr_of("LBN_CHN_CNT_CYCLE"), 32'(wide), '1, "frozen cycles");
    write_ok(base + addr_of("LBN_CHN_CNT_CTRL"), addr_of("LBN_CHN_CNT_CTRL_CLEAR_MASK"));
    read_expect(base + addr_of("LBN_CHN_CNT_ACT"), 0, '1, "cleared");
    read_expect(base + addr_of("LBN_CHN_CNT_CYCLE"), 0, '1, "cleared cycles");

    // upper bits preset near the top, then reads of the running counters, which may find a
    // carry still waiting for the shared incrementer, and a wrap of both counters
    for (int pass = 0; pass < 2 && COUNTERS_EN; pass++) begin
      longint cycle_top = 64'h0fff_ffff - 64'($urandom_range(0, 3));
      longint occ_top = 64'h0fff_ffff - 64'($urandom_range(0, 3));
      longint cycle_mask = (64'(1) << 32) - 1;
      longint occ_mask = (64'(1) << 38) - 1;
      logic [31:0] high;
      occ_level = $urandom_range(1, 64);
      @(negedge clk);
      evt = '0;
      evt.rq_count = 6'(occ_level / 2);
      evt.wq_count = 6'(occ_level - occ_level / 2);
      evt_stand_in[channel] = evt;
      write_ok(base + addr_of("LBN_CHN_CNT_CTRL"), addr_of("LBN_CHN_CNT_CTRL_CLEAR_MASK"));
      wait_clk(20);
      preset_high(cycle_top, occ_top);
      cycle_count = cycle_top << 4;
      occ_count   = occ_top << 10;
      cycle_watch = 1'b1;
      write_ok(base + addr_of("LBN_CHN_CNT_CTRL"), addr_of("LBN_CHN_CNT_CTRL_ENABLE_MASK"));
      for (int sample = 0; sample < 12; sample ++) begin
        wait_clk($urandom_range(0, 40));
        read_value(base + addr_of("LBN_CHN_CNT_CYCLE"), low);
        check(64'(low) == (cycle_at_read & cycle_mask), $sformatf(
              "pass %0d: running cycles %h, expected %h", pass, low, cycle_at_read & cycle_mask));
        read_value(base + addr_of("LBN_CHN_CNT_OCC_LO"), low);
        check(64'(low) == (occ_at_read & 64'hffff_ffff), $sformatf(
              "pass %0d: running occupancy %h, expected %h", pass, low, occ_at_read & 64'hffff_ffff
              ));
        read_value(base + addr_of("LBN_CHN_CNT_OCC_HI"), high);
        check(64'(high) == ((occ_at_read & occ_mask) >> 32), $sformatf(
              "pass %0d: running occupancy upper bits %h, expected %h",
              pass,
              high,
              (occ_at_read & occ_mask) >> 32
              ));
      end
      write_ok(base + addr_of("LBN_CHN_CNT_CTRL"), 0);
      wait_clk(4);
      cycle_watch = 1'b0;
      @(negedge clk);
      evt_stand_in[channel] = '0;
      read_wide(base + addr_of("LBN_CHN_CNT_CYCLE"), wide);
      check(64'(wide) == (cycle_count & cycle_mask), $sformatf(
            "pass %0d: stopped cycles %h, expected %h", pass, wide, cycle_count & cycle_mask));
      read_wide(base + addr_of("LBN_CHN_CNT_OCC_LO"), wide);
      check(64'(wide) == (occ_count & occ_mask), $sformatf(
            "pass %0d: stopped occupancy %h, expected %h", pass, wide, occ_count & occ_mask));
      check(cycle_count >= (64'(1) << 32), $sformatf("pass %0d: cycle counter never wrapped", pass
            ));
      write_ok(base + addr_of("LBN_CHN_CNT_CTRL"), addr_of("LBN_CHN_CNT_CTRL_CLEAR_MASK"));
    end
    occ_level = 0;
    write_ok(base + addr_of("LBN_CHN_CNT_CTRL"), addr_of("LBN_CHN_CNT_CTRL_ENABLE_MASK"));
    set_forcing(channel, 1'b0);
  endtask

  // reset tests
  int scratch_reg;

  task automatic settle_link();
    bit error;
    logic [31:0] rdata;
    int tries = 0;
    do begin
      apb_read(addr_of("LBN_ID"), rdata, error);
      tries++;
    end while (error && tries < 100);
    check(!error, "link never came up after reset");
  endtask

  task automatic test_core_reset_odd(int count);
    logic [31:0] value;
    bit error;
    for (int index = 0; index < count; index++) begin
      value = $urandom() & model_mask[scratch_reg];
      write_ok(scratch_reg, value);
    end
    read_expect(scratch_reg, value, '1, "before core reset");
    delay_ps($urandom_range(0, 4 * pclk_half_ps));
    core_reset_assert();
    delay_ps($urandom_range(6 * ClkHalfPs, 60 * ClkHalfPs));
    apb_write(scratch_reg, ~value, error);
    check(error, "write during core reset not refused");
    delay_ps($urandom_range(0, 4 * ClkHalfPs));
    core_reset_release();

    // first access right after the reset ends
    traffic_xfer(scratch_reg, 1'b0, "first access after core reset");
    settle_link();
    for (int index = 0; index < 4; index++) begin
      read_expect(scratch_reg, model_reset[scratch_reg], '1, "no replay after core reset");
      wait_pclk($urandom_range(1, 30));
    end
    model[scratch_reg] = model_reset[scratch_reg];
  endtask

  task automatic test_apb_reset_odd(int count);
    logic [31:0] value;
    logic [31:0] other = $urandom() & model_mask[scratch_reg];
    for (int index = 0; index < count; index++) begin
      value = $urandom() & model_mask[scratch_reg];
      write_ok(scratch_reg, value);
    end
    delay_ps($urandom_range(0, 4 * pclk_half_ps));
    apb_reset_assert();
    delay_ps($urandom_range(2 * pclk_half_ps, 40 * pclk_half_ps));
    apb_reset_release();
    read_expect(scratch_reg, value, '1, "first access after apb reset");
    write_ok(scratch_reg, other);
    for (int index = 0; index < 4; index++) begin
      read_expect(scratch_reg, other, '1, "no replay after apb reset");
      wait_pclk($urandom_range(1, 30));
    end
    model[scratch_reg] = other;
  endtask

  // a reset lands at a random point of a write in flight
  task automatic test_reset_mid_write(bit core, int iterations);
    int span = 16 * pclk_half_ps + 16 * ClkHalfPs;
    for (int iteration = 0; iteration < iterations; iteration++) begin
      int addr = scratch[$urandom_range(0, scratch.size()-1)];
      fork
        traffic_xfer(addr, 1'b1, core ? "write at core reset" : "write at apb reset");
        begin
          delay_ps($urandom_range(0, span));
          if (core) core_reset_assert();
          else apb_reset_assert();
          delay_ps($urandom_range(2 * pclk_half_ps + 6 * ClkHalfPs, 30 * pclk_half_ps));
          if (core) core_reset_release();
          else apb_reset_release();
        end
      join
      if (!presetn || !rst_n) wait (presetn && rst_n);
      traffic_xfer(addr, 1'b0, "first access after reset");
      if (core) settle_link();
      foreach (scratch[index]) traffic_xfer(scratch[index], 1'b0, "registers after reset");
      traffic_xfer(addr, 1'b1, "write after reset");
      wait_pclk($urandom_range(0, 20));
      traffic_xfer(addr, 1'b0, "no replay");
    end
  endtask

  // random traffic with resets of either domain at random points
  task automatic test_traffic(int transfers);
    bit done = 1'b0;
    fork
      begin
        for (int index = 0; index < transfers; index++) begin
          traffic_xfer(scratch[$urandom_range(0, scratch.size()-1)], 1'($urandom()), "traffic");
          if ($urandom_range(0, 3) == 0) wait_pclk($urandom_range(0, 6));
        end
        done = 1'b1;
      end
      begin
        while (!done) begin
          int choice;
          delay_ps($urandom_range(20 * pclk_half_ps, 400 * pclk_half_ps));
          if (done) break;
          choice = $urandom_range(0, 2);
          if (choice != 1) core_reset_assert();
          if (choice != 0) apb_reset_assert();
          delay_ps($urandom_range(2 * pclk_half_ps + 6 * ClkHalfPs, 40 * pclk_half_ps));
          if (choice != 1 && $urandom_range(0, 1) != 0) begin
            core_reset_release();
            delay_ps($urandom_range(0, 10 * pclk_half_ps));
          end
          apb_reset_release();
          if (!rst_n) core_reset_release();
        end
      end
    join
    foreach (scratch[index]) traffic_xfer(scratch[index], 1'b0, "after traffic");
  endtask

  initial begin
    int unsigned seed;
    string name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    link_margin = 64 * (longint'(pclk_half_ps) + longint'(ClkHalfPs));
    transfer_bound = 20 * longint'(ClkHalfPs) + 16 * longint'(pclk_half_ps);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pwr_req = PWR_ACTIVE;
    apply_watch = 1'b0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      pwr_stand_in[channel] = PWR_ACTIVE;
      evt_stand_in[channel] = '0;
    end
    // Both resets fall after time zero, and the synchronized resets are held high until then,
    // so every flop sees a falling reset edge even when two-state start values were zero.
    rst_n   = 1'b1;
    presetn = 1'b1;
    force dut.core_rst_n = 1'b1;
    force dut.apb_rst_n = 1'b1;
    #1ps;
    rst_n   = 1'b0;
    presetn = 1'b0;
    release dut.core_rst_n;
    release dut.apb_rst_n;
    build_reg_list();
    delay_ps(20 * ClkHalfPs + 7 * pclk_half_ps);
    rst_n = 1'b1;
    delay_ps(3 * pclk_half_ps);
    apb_reset_release();
    settle_link();

    test_reset_values("reset values");
    test_unmapped();
    test_read_write();
    test_apply();
    test_power();
    test_power_ack();
    test_scrub_addr();
    test_interrupts();
    test_error_log();
    test_counters();

    // scratch registers for the reset tests, back at reset values first
    core_reset_assert();
    delay_ps(10 * ClkHalfPs + 4 * pclk_half_ps);
    core_reset_release();
    written.delete();
    settle_link();
    test_reset_values("reset values after core reset");
    model_add(addr_of("LBN_SR_IDLE"));
    model_add(addr_of("LBN_FILL_ROWS"));
    model_add(addr_of("LBN_SCRUB_CTRL"));
    model_add(addr_of("LBN_DFI_CTRL"));
    model_add(addr_of("LBN_QOS_CTRL"));
    model_add(addr_of("LBN_IRQ_ENABLE"));
    model_add(lbn_addr_tset(1, 0));
    model_add(lbn_addr_tset(1, 28));
    model_add(lbn_addr_chn(1, addr_of("LBN_CHN_IRQ_ENABLE")));
    model_add(lbn_addr_chn(6, addr_of("LBN_CHN_IRQ_ENABLE")));
    scratch_reg = addr_of("LBN_SR_IDLE");

    for (int count = 1; count <= 5; count += 2) test_core_reset_odd(count);
    for (int count = 1; count <= 5; count += 2) test_apb_reset_odd(count);
    test_reset_mid_write(1'b1, 40);
    test_reset_mid_write(1'b0, 40);
    test_traffic(3000);

    if (errors == 0 && checks > 0) begin
      $display("PASS: %0d checks, pclk half period %0d ps, seed %0d", checks, pclk_half_ps, seed);
    end else begin
      $fatal(1, "FAIL: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

  initial begin
    #(20ms);
    $fatal(1, "FAIL: watchdog");
  end

endmodule
