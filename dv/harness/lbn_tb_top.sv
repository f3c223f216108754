module lbn_tb_top
  import lbn_pkg::*;
#(
    parameter bit ECC_EN = 1'b1,
    parameter bit GUARD_EN = 1'b1,
    parameter bit RFM_EN = 1'b1,
    parameter bit COUNTERS_EN = 1'b1
`ifdef LBN_TB_ROW_SIG_W
    ,
    parameter int ROW_SIG_W = 1
`endif
) (
    input logic clk,
    input logic rst_n,
    input logic pclk,
    input logic presetn,

    // apb
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // interrupt and power state
    output logic       irq,
    input  pwr_state_e pwr_req,
    output pwr_state_e pwr_state,
    output logic       pwr_ack,

    // clock source
    output logic  clk_req,
    output freq_t clk_req_freq,
    input  logic  clk_ack,
    input  freq_t clk_freq,

    // upstream request and write data
    input  logic      [NUM_CHANNELS-1:0] up_req_valid,
    output logic      [NUM_CHANNELS-1:0] up_req_ready,
    input  up_req_t   [NUM_CHANNELS-1:0] up_req,
    input  logic      [NUM_CHANNELS-1:0] up_wdata_valid,
    output logic      [NUM_CHANNELS-1:0] up_wdata_ready,
    input  up_wdata_t [NUM_CHANNELS-1:0] up_wdata,

    // upstream read data and write response
    output logic      [NUM_CHANNELS-1:0] up_rdata_valid,
    input  logic      [NUM_CHANNELS-1:0] up_rdata_ready,
    output up_rdata_t [NUM_CHANNELS-1:0] up_rdata,
    output logic      [NUM_CHANNELS-1:0] up_wrsp_valid,
    input  logic      [NUM_CHANNELS-1:0] up_wrsp_ready,
    output tag_t      [NUM_CHANNELS-1:0] up_wrsp_tag,

    // upstream credits and status
    output logic [NUM_CHANNELS-1:0][1:0] up_rd_credit,
    output logic [NUM_CHANNELS-1:0][1:0] up_wr_credit,
    output logic [NUM_CHANNELS-1:0]      up_init_busy,

    // dfi commands
    output row_cmd_t [NUM_CHANNELS-1:0] dfi_row_cmd_p0,
    output row_cmd_t [NUM_CHANNELS-1:0] dfi_row_cmd_p1,
    output col_cmd_t [NUM_CHANNELS-1:0] dfi_col_cmd_p0,
    output col_cmd_t [NUM_CHANNELS-1:0] dfi_col_cmd_p1,

    // dfi write and read data
    output logic      [NUM_CHANNELS-1:0] dfi_wrdata_en,
    output beat_t     [NUM_CHANNELS-1:0] dfi_wrdata,
    output ecc_beat_t [NUM_CHANNELS-1:0] dfi_wrdata_ecc,
    output bmask_t    [NUM_CHANNELS-1:0] dfi_wrdata_mask,
    output logic      [NUM_CHANNELS-1:0] dfi_rddata_en,
    input  logic      [NUM_CHANNELS-1:0] dfi_rddata_valid,
    input  beat_t     [NUM_CHANNELS-1:0] dfi_rddata,
    input  ecc_beat_t [NUM_CHANNELS-1:0] dfi_rddata_ecc,

    // dfi control and status
    output logic       [NUM_CHANNELS-1:0] dfi_reset_n,
    output logic       [NUM_CHANNELS-1:0] dfi_init_start,
    output freq_t      [NUM_CHANNELS-1:0] dfi_frequency,
    input  logic       [NUM_CHANNELS-1:0] dfi_init_complete,
    input  logic       [NUM_CHANNELS-1:0] dfi_phymstr_req,
    output logic       [NUM_CHANNELS-1:0] dfi_phymstr_ack,
    input  temp_rate_e [NUM_CHANNELS-1:0] dfi_temp_rate,

    // package defaults and build options
    output timing_t tb_timing_default,
    output ctrl_cfg_t tb_ctrl_default,
    output logic [3:0] tb_build,
    output logic [4:0] tb_row_sig_w,

    // timing-set handshake inside the group
    output logic                    tb_tset_load,
    output logic                    tb_tset_req,
    output logic [NUM_CHANNELS-1:0] tb_tset_ack,

    // bank-queue pushes, occupancy and read line starts inside each channel
    output logic  [NUM_CHANNELS-1:0]                tb_bq_push_valid,
    output logic  [NUM_CHANNELS-1:0]                tb_bq_push_read,
    output bank_t [NUM_CHANNELS-1:0]                tb_bq_push_bank,
    output tag_t  [NUM_CHANNELS-1:0]                tb_bq_push_tag,
    output logic  [NUM_CHANNELS-1:0][NUM_BANKS-1:0] tb_bq_empty,
    output logic  [NUM_CHANNELS-1:0][NUM_BANKS-1:0] tb_bq_full,
    output logic  [NUM_CHANNELS-1:0]                tb_rd_start_valid,
    output bank_t [NUM_CHANNELS-1:0]                tb_rd_start_bank,
    output tag_t  [NUM_CHANNELS-1:0]                tb_rd_start_tag
);

  assign tb_timing_default = TIMING_DEFAULT;
  assign tb_ctrl_default = CTRL_CFG_DEFAULT;
  assign tb_build = {COUNTERS_EN, RFM_EN, GUARD_EN, ECC_EN};

  // builds that leave ROW_SIG_W alone run the group's default of 2
`ifdef LBN_TB_ROW_SIG_W
  assign tb_row_sig_w = 5'(ROW_SIG_W);
`else
  assign tb_row_sig_w = 5'd2;
`endif

  // The timing-set handshake has no port of the group, so it is taken from
  // the boundary between the group and the channels. A flat netlist has no
  // such nets, and its tests apply no timing set.
`ifdef LBN_TB_NETLIST
  assign tb_tset_load = 1'b0;
  assign tb_tset_req  = 1'b0;
  assign tb_tset_ack  = '0;
`else
  assign tb_tset_load = u_group.grp_chn_tset_load;
  assign tb_tset_req  = u_group.grp_chn_tset_req;
  assign tb_tset_ack  = u_group.chn_grp_tset_ack;
`endif

  // The read latency breakdown needs the bank queues of each channel, which
  // have no port of the group either. A netlist leaves them tied off.
`ifdef LBN_TB_NETLIST
  assign tb_bq_push_valid  = '0;
  assign tb_bq_push_read   = '0;
  assign tb_bq_push_bank   = '0;
  assign tb_bq_push_tag    = '0;
  assign tb_bq_empty       = '0;
  assign tb_bq_full        = '0;
  assign tb_rd_start_valid = '0;
  assign tb_rd_start_bank  = '0;
  assign tb_rd_start_tag   = '0;
`else
  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : gen_probe
    bq_entry_t push;
    rd_issue_t start;

    assign push  = u_group.gen_channel[channel].u_channel.txq_bke_push;
    assign start = u_group.gen_channel[channel].u_channel.bke_dp_rd_start;

    assign tb_bq_push_valid[channel] = u_group.gen_channel[channel].u_channel.txq_bke_push_valid;
    assign tb_bq_push_read[channel] = push.kind == TXN_READ;
    assign tb_bq_push_bank[channel] = push.addr.bank;
    assign tb_bq_push_tag[channel] = push.tag;
    assign tb_bq_empty[channel] = u_group.gen_channel[channel].u_channel.bke_txq_bank_empty;
    assign tb_bq_full[channel] = u_group.gen_channel[channel].u_channel.bke_txq_bank_full;
    assign tb_rd_start_valid[channel] = u_group.gen_channel[channel].u_channel.bke_dp_rd_start_valid
        && start.kind == TXN_READ;
    assign tb_rd_start_bank[channel] = start.addr.bank;
    assign tb_rd_start_tag[channel] = start.tag;
  end
`endif

  lbn_group #(
      .ECC_EN(ECC_EN),
      .GUARD_EN(GUARD_EN),
      .RFM_EN(RFM_EN),
      .COUNTERS_EN(COUNTERS_EN)
`ifdef LBN_TB_ROW_SIG_W
      ,
      .ROW_SIG_W(ROW_SIG_W)
`endif
  ) u_group (
      .clk(clk),
      .rst_n(rst_n),
      .pclk(pclk),
      .presetn(presetn),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .pwr_req(pwr_req),
      .pwr_state(pwr_state),
      .pwr_ack(pwr_ack),
      .clk_req(clk_req),
      .clk_req_freq(clk_req_freq),
      .clk_ack(clk_ack),
      .clk_freq(clk_freq),
      .up_req_valid(up_req_valid),
      .up_req_ready(up_req_ready),
      .up_req(up_req),
      .up_wdata_valid(up_wdata_valid),
      .up_wdata_ready(up_wdata_ready),
      .up_wdata(up_wdata),
      .up_rdata_valid(up_rdata_valid),
      .up_rdata_ready(up_rdata_ready),
      .up_rdata(up_rdata),
      .up_wrsp_valid(up_wrsp_valid),
      .up_wrsp_ready(up_wrsp_ready),
      .up_wrsp_tag(up_wrsp_tag),
      .up_rd_credit(up_rd_credit),
      .up_wr_credit(up_wr_credit),
      .up_init_busy(up_init_busy),
      .dfi_row_cmd_p0(dfi_row_cmd_p0),
      .dfi_row_cmd_p1(dfi_row_cmd_p1),
      .dfi_col_cmd_p0(dfi_col_cmd_p0),
      .dfi_col_cmd_p1(dfi_col_cmd_p1),
      .dfi_wrdata_en(dfi_wrdata_en),
      .dfi_wrdata(dfi_wrdata),
      .dfi_wrdata_ecc(dfi_wrdata_ecc),
      .dfi_wrdata_mask(dfi_wrdata_mask),
      .dfi_rddata_en(dfi_rddata_en),
      .dfi_rddata_valid(dfi_rddata_valid),
      .dfi_rddata(dfi_rddata),
      .dfi_rddata_ecc(dfi_rddata_ecc),
      .dfi_reset_n(dfi_reset_n),
      .dfi_init_start(dfi_init_start),
      .dfi_frequency(dfi_frequency),
      .dfi_init_complete(dfi_init_complete),
      .dfi_phymstr_req(dfi_phymstr_req),
      .dfi_phymstr_ack(dfi_phymstr_ack),
      .dfi_temp_rate(dfi_temp_rate)
  );

endmodule
