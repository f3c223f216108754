module tb;
  import lbn_pkg::*;

  localparam int ClkHalfPs = 1111;
  localparam int PclkHalfPs = 5000;
  localparam int ResetCycles = 16;
  localparam int CheckFromCycle = 4;
  localparam int IdleCycles = 3000;
  localparam int PhyReadyCycles = 20;

  // clocks and resets
  logic clk;
  logic pclk;
  logic rst_n;
  logic presetn;

  initial begin
    clk = 1'b0;
    forever #(ClkHalfPs * 1ps) clk = ~clk;
  end

  initial begin
    pclk = 1'b0;
    forever #(PclkHalfPs * 1ps) pclk = ~pclk;
  end

  // idle inputs
  logic                          psel;
  logic                          penable;
  logic                          pwrite;
  logic       [  APB_ADDR_W-1:0] paddr;
  logic       [  APB_DATA_W-1:0] pwdata;
  pwr_state_e                    pwr_req;
  logic       [NUM_CHANNELS-1:0] up_req_valid;
  up_req_t    [NUM_CHANNELS-1:0] up_req;
  logic       [NUM_CHANNELS-1:0] up_wdata_valid;
  up_wdata_t  [NUM_CHANNELS-1:0] up_wdata;
  logic       [NUM_CHANNELS-1:0] up_rdata_ready;
  logic       [NUM_CHANNELS-1:0] up_wrsp_ready;
  logic       [NUM_CHANNELS-1:0] dfi_rddata_valid;
  beat_t      [NUM_CHANNELS-1:0] dfi_rddata;
  ecc_beat_t  [NUM_CHANNELS-1:0] dfi_rddata_ecc;
  logic       [NUM_CHANNELS-1:0] dfi_init_complete;
  logic       [NUM_CHANNELS-1:0] dfi_phymstr_req;
  temp_rate_e [NUM_CHANNELS-1:0] dfi_temp_rate;

  assign psel = 1'b0;
  assign penable = 1'b0;
  assign pwrite = 1'b0;
  assign paddr = '0;
  assign pwdata = '0;
  assign pwr_req = PWR_ACTIVE;
  assign up_req_valid = '0;
  assign up_req = '0;
  assign up_wdata_valid = '0;
  assign up_wdata = '0;
  assign up_rdata_ready = '1;
  assign up_wrsp_ready = '1;
  assign dfi_rddata_valid = '0;
  assign dfi_rddata = '0;
  assign dfi_rddata_ecc = '0;
  assign dfi_phymstr_req = '0;
  assign dfi_temp_rate = {NUM_CHANNELS{TEMP_RATE_1X}};

  // outputs
  logic      [  APB_DATA_W-1:0]      prdata;
  logic                              pready;
  logic                              pslverr;
  logic                              irq;
  logic      [             1:0]      pwr_state;
  logic                              pwr_ack;
  logic      [NUM_CHANNELS-1:0]      up_req_ready;
  logic      [NUM_CHANNELS-1:0]      up_wdata_ready;
  logic      [NUM_CHANNELS-1:0]      up_rdata_valid;
  up_rdata_t [NUM_CHANNELS-1:0]      up_rdata;
  logic      [NUM_CHANNELS-1:0]      up_wrsp_valid;
  tag_t      [NUM_CHANNELS-1:0]      up_wrsp_tag;
  logic      [NUM_CHANNELS-1:0][1:0] up_rd_credit;
  logic      [NUM_CHANNELS-1:0][1:0] up_wr_credit;
  logic      [NUM_CHANNELS-1:0]      up_init_busy;
  row_cmd_t  [NUM_CHANNELS-1:0]      dfi_row_cmd_p0;
  row_cmd_t  [NUM_CHANNELS-1:0]      dfi_row_cmd_p1;
  col_cmd_t  [NUM_CHANNELS-1:0]      dfi_col_cmd_p0;
  col_cmd_t  [NUM_CHANNELS-1:0]      dfi_col_cmd_p1;
  logic      [NUM_CHANNELS-1:0]      dfi_wrdata_en;
  beat_t     [NUM_CHANNELS-1:0]      dfi_wrdata;
  ecc_beat_t [NUM_CHANNELS-1:0]      dfi_wrdata_ecc;
  bmask_t    [NUM_CHANNELS-1:0]      dfi_wrdata_mask;
  logic      [NUM_CHANNELS-1:0]      dfi_rddata_en;
  logic      [NUM_CHANNELS-1:0]      dfi_reset_n;
  logic      [NUM_CHANNELS-1:0]      dfi_init_start;
  freq_t     [NUM_CHANNELS-1:0]      dfi_frequency;
  logic      [NUM_CHANNELS-1:0]      dfi_phymstr_ack;
  logic                              clk_req;
  freq_t                             clk_req_freq;

  // Clock-source stand-in, known from time zero. It takes a request with its acknowledge low,
  // answers two cycles later with the requested code and follows the request back down.
  logic                              clk_ack;
  freq_t                             clk_freq;
  logic      [             1:0]      clk_ack_delay;

  initial begin
    clk_ack_delay = '0;
    clk_freq = FREQ_DEFAULT;
  end

  always @(posedge clk) begin
    if (clk_req === 1'b1 && !clk_ack) clk_freq <= clk_req_freq;
    clk_ack_delay <= {clk_ack_delay[0], clk_req === 1'b1};
  end

  assign clk_ack = clk_ack_delay[1];

  // The netlist has no parameters, so the group is taken with the build it was synthesized from.
  lbn_group dut (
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
      .up_req_valid     (up_req_valid),
      .up_req_ready     (up_req_ready),
      .up_req           (up_req),
      .up_wdata_valid   (up_wdata_valid),
      .up_wdata_ready   (up_wdata_ready),
      .up_wdata         (up_wdata),
      .up_rdata_valid   (up_rdata_valid),
      .up_rdata_ready   (up_rdata_ready),
      .up_rdata         (up_rdata),
      .up_wrsp_valid    (up_wrsp_valid),
      .up_wrsp_ready    (up_wrsp_ready),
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
      .dfi_rddata_valid (dfi_rddata_valid),
      .dfi_rddata       (dfi_rddata),
      .dfi_rddata_ecc   (dfi_rddata_ecc),
      .dfi_reset_n      (dfi_reset_n),
      .dfi_init_start   (dfi_init_start),
      .dfi_frequency    (dfi_frequency),
      .dfi_init_complete(dfi_init_complete),
      .dfi_phymstr_req  (dfi_phymstr_req),
      .dfi_phymstr_ack  (dfi_phymstr_ack),
      .dfi_temp_rate    (dfi_temp_rate)
  );

  int core_cycle;

  always_ff @(posedge clk) begin
    core_cycle <= core_cycle + 1;
  end

  // known outputs
  int   checks;
  int   errors;
  int   row_commands;
  int   column_commands;
  int   write_beats;
  int   clock_requests;
  logic clk_req_seen;

  function automatic void check_known(input string name, input bit known);
    checks++;
    if (!known) begin
      errors++;
      if (errors <= 20) $error("cycle %0d: %s unknown", core_cycle, name);
    end
  endfunction

  // a command's operation always, its bank and address when it is sent
  function automatic bit row_known(input row_cmd_t command);
    return !$isunknown(command.op) && (command.op == ROW_NOP || !$isunknown(command));
  endfunction

  function automatic bit col_known(input col_cmd_t command);
    return !$isunknown(command.op) && (command.op == COL_NOP || !$isunknown(command));
  endfunction

  always @(negedge clk) begin
    if (core_cycle >= CheckFromCycle) begin
      check_known("pready", !$isunknown(pready));
      check_known("pslverr", !$isunknown(pslverr));
      check_known("irq", !$isunknown(irq));
      check_known("pwr_state", !$isunknown(pwr_state));
      check_known("pwr_ack", !$isunknown(pwr_ack));
      check_known("up_req_ready", !$isunknown(up_req_ready));
      check_known("up_wdata_ready", !$isunknown(up_wdata_ready));
      check_known("up_rdata_valid", !$isunknown(up_rdata_valid));
      check_known("up_wrsp_valid", !$isunknown(up_wrsp_valid));
      check_known("up_rd_credit", !$isunknown(up_rd_credit));
      check_known("up_wr_credit", !$isunknown(up_wr_credit));
      check_known("up_init_busy", !$isunknown(up_init_busy));
      check_known("dfi_wrdata_en", !$isunknown(dfi_wrdata_en));
      check_known("dfi_rddata_en", !$isunknown(dfi_rddata_en));
      check_known("dfi_reset_n", !$isunknown(dfi_reset_n));
      check_known("dfi_init_start", !$isunknown(dfi_init_start));
      check_known("dfi_phymstr_ack", !$isunknown(dfi_phymstr_ack));
      check_known("dfi_frequency", !$isunknown(dfi_frequency));
      check_known("clk_req", !$isunknown(clk_req));
      check_known("clk_req_freq", !$isunknown(clk_req_freq));
      clock_requests += int'(clk_req === 1'b1 && clk_req_seen === 1'b0);
      clk_req_seen = clk_req;

      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        check_known($sformatf("dfi_row_cmd_p0[%0d]", channel), row_known(dfi_row_cmd_p0[channel]));
        check_known($sformatf("dfi_row_cmd_p1[%0d]", channel), row_known(dfi_row_cmd_p1[channel]));
        check_known($sformatf("dfi_col_cmd_p0[%0d]", channel), col_known(dfi_col_cmd_p0[channel]));
        check_known($sformatf("dfi_col_cmd_p1[%0d]", channel), col_known(dfi_col_cmd_p1[channel]));

        row_commands += int'(dfi_row_cmd_p0[channel].op != ROW_NOP)
            + int'(dfi_row_cmd_p1[channel].op != ROW_NOP);
        column_commands += int'(dfi_col_cmd_p0[channel].op != COL_NOP)
            + int'(dfi_col_cmd_p1[channel].op != COL_NOP);
        write_beats += int'(dfi_wrdata_en[channel] === 1'b1);

        // payloads while their enable or valid is high
        check_known($sformatf("dfi_wrdata[%0d]", channel),
                    dfi_wrdata_en[channel] !== 1'b1 || !$isunknown(
                    {dfi_wrdata[channel], dfi_wrdata_ecc[channel], dfi_wrdata_mask[channel]}));
        check_known($sformatf("up_rdata[%0d]", channel),
                    up_rdata_valid[channel] !== 1'b1 || !$isunknown(up_rdata[channel]));
        check_known($sformatf("up_wrsp_tag[%0d]", channel),
                    up_wrsp_valid[channel] !== 1'b1 || !$isunknown(up_wrsp_tag[channel]));
      end
    end
  end

  // reset from an unknown start, then idle
  initial begin
    dfi_init_complete = '0;
    rst_n = 1'b0;
    presetn = 1'b0;
    checks = 0;
    errors = 0;
    clock_requests = 0;
    clk_req_seen = 1'b0;

    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    rst_n   = 1'b1;
    presetn = 1'b1;

    // the PHY answers the initialization some cycles later
    repeat (PhyReadyCycles) @(posedge clk);
    @(negedge clk);
    dfi_init_complete = '1;

    repeat (IdleCycles - PhyReadyCycles) @(posedge clk);
    @(negedge clk);
    #1ps;
    $display(
        "RESULT cycles %0d checks %0d unknown %0d row commands %0d column commands %0d write beats %0d clock requests %0d",
        core_cycle, checks, errors, row_commands, column_commands, write_beats, clock_requests);
    if (errors != 0 || checks == 0) $fatal(1, "FAIL %0d unknown control outputs", errors);
    // the post-reset clock handshake always runs once and ends with the request low
    if (clock_requests != 1 || clk_req !== 1'b0) begin
      $fatal(1, "FAIL %0d post-reset clock requests, request %b at the end", clock_requests,
             clk_req);
    end
    $display("PASS reset from X, every control output known");
    $finish;
  end

endmodule
