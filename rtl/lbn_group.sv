module lbn_group
  import lbn_pkg::*;
#(
    parameter bit ECC_EN = 1'b1,
    parameter bit GUARD_EN = 1'b1,
    parameter bit RFM_EN = 1'b1,
    parameter bit COUNTERS_EN = 1'b1,
    parameter int unsigned ROW_SIG_W = 2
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
    input  temp_rate_e [NUM_CHANNELS-1:0] dfi_temp_rate
);

  // resets, asserted asynchronously and released on each clock
  logic core_rst_n;
  logic apb_rst_n;

  lbn_reset_sync u_core_reset (
      .clk        (clk),
      .async_rst_n(rst_n),
      .sync_rst_n (core_rst_n)
  );

  lbn_reset_sync u_apb_reset (
      .clk        (pclk),
      .async_rst_n(presetn),
      .sync_rst_n (apb_rst_n)
  );

  // register access
  logic                  brg_grg_valid;
  logic                  brg_grg_write;
  logic [APB_ADDR_W-1:0] brg_grg_addr;
  logic [APB_DATA_W-1:0] brg_grg_wdata;
  logic                  grg_brg_valid;
  logic [APB_DATA_W-1:0] grg_brg_rdata;
  logic                  grg_brg_error;

  lbn_apb_bridge u_apb_bridge (
      .pclk         (pclk),
      .presetn      (apb_rst_n),
      .clk          (clk),
      .rst_n        (core_rst_n),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .brg_grg_valid(brg_grg_valid),
      .brg_grg_write(brg_grg_write),
      .brg_grg_addr (brg_grg_addr),
      .brg_grg_wdata(brg_grg_wdata),
      .grg_brg_valid(grg_brg_valid),
      .grg_brg_rdata(grg_brg_rdata),
      .grg_brg_error(grg_brg_error)
  );

  // group settings and channel windows
  ctrl_cfg_t                                     grp_chn_cfg;
  logic       [            16:0]                 grp_chn_fill_rows;
  pwr_state_e                                    grp_chn_pwr_req;
  pwr_state_e [NUM_CHANNELS-1:0]                 chn_grp_pwr_state;
  logic       [NUM_CHANNELS-1:0]                 grp_chn_reg_valid;
  logic                                          grp_chn_reg_write;
  logic       [ CREG_ADDR_W-1:0]                 grp_chn_reg_addr;
  logic       [  APB_DATA_W-1:0]                 grp_chn_reg_wdata;
  logic       [NUM_CHANNELS-1:0][APB_DATA_W-1:0] chn_grp_reg_rdata;
  logic       [NUM_CHANNELS-1:0]                 chn_grp_irq;

  // timing-set apply, frequency switch and clock handshake
  logic                                          grg_gts_apply;
  logic                                          grg_gts_apply_set;
  timing_t    [             1:0]                 grg_gts_set_timing;
  freq_t      [             1:0]                 grg_gts_set_freq;
  logic       [            15:0]                 grg_gts_accept_max;
  logic       [            15:0]                 grg_gts_lock_max;
  logic                                          gts_grg_busy;
  logic                                          gts_grg_active;
  logic                                          gts_grg_switch;
  logic                                          gts_grg_done;
  logic                                          gts_grg_refused;
  logic                                          gts_grg_lock_late;
  logic                                          gts_grg_clk_ack;
  freq_t                                         gts_grg_clk_freq;
  timing_t                                       grp_chn_timing;
  logic                                          grp_chn_tset_req;
  logic                                          grp_chn_tset_switch;
  logic                                          grp_chn_tset_load;
  logic                                          grp_chn_clk_ready;
  logic       [NUM_CHANNELS-1:0]                 chn_grp_tset_ack;
  logic                                          gts_dfi_init_start;
  freq_t                                         gts_dfi_frequency;
  logic       [NUM_CHANNELS-1:0]                 chn_dfi_init_start;

  lbn_grp_regs #(
      .ECC_EN     (ECC_EN),
      .GUARD_EN   (GUARD_EN),
      .RFM_EN     (RFM_EN),
      .COUNTERS_EN(COUNTERS_EN)
  ) u_grp_regs (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .brg_grg_valid     (brg_grg_valid),
      .brg_grg_write     (brg_grg_write),
      .brg_grg_addr      (brg_grg_addr),
      .brg_grg_wdata     (brg_grg_wdata),
      .grg_brg_valid     (grg_brg_valid),
      .grg_brg_rdata     (grg_brg_rdata),
      .grg_brg_error     (grg_brg_error),
      .grp_chn_reg_valid (grp_chn_reg_valid),
      .grp_chn_reg_write (grp_chn_reg_write),
      .grp_chn_reg_addr  (grp_chn_reg_addr),
      .grp_chn_reg_wdata (grp_chn_reg_wdata),
      .chn_grp_reg_rdata (chn_grp_reg_rdata),
      .chn_grp_irq       (chn_grp_irq),
      .grp_chn_cfg       (grp_chn_cfg),
      .grp_chn_fill_rows (grp_chn_fill_rows),
      .grg_gts_apply     (grg_gts_apply),
      .grg_gts_apply_set (grg_gts_apply_set),
      .grg_gts_set_timing(grg_gts_set_timing),
      .grg_gts_set_freq  (grg_gts_set_freq),
      .grg_gts_accept_max(grg_gts_accept_max),
      .grg_gts_lock_max  (grg_gts_lock_max),
      .gts_grg_busy      (gts_grg_busy),
      .gts_grg_active    (gts_grg_active),
      .gts_grg_switch    (gts_grg_switch),
      .gts_grg_done      (gts_grg_done),
      .gts_grg_refused   (gts_grg_refused),
      .gts_grg_lock_late (gts_grg_lock_late),
      .gts_grg_clk_ack   (gts_grg_clk_ack),
      .gts_grg_clk_freq  (gts_grg_clk_freq),
      .gts_clk_req       (clk_req),
      .grp_chn_clk_ready (grp_chn_clk_ready),
      .pwr_req           (pwr_req),
      .pwr_state         (pwr_state),
      .pwr_ack           (pwr_ack),
      .grp_chn_pwr_req   (grp_chn_pwr_req),
      .chn_grp_pwr_state (chn_grp_pwr_state),
      .irq               (irq)
  );

  // apply sequencer
  lbn_grp_tset u_grp_tset (
      .clk                (clk),
      .rst_n              (core_rst_n),
      .grg_gts_apply      (grg_gts_apply),
      .grg_gts_apply_set  (grg_gts_apply_set),
      .grg_gts_set_timing (grg_gts_set_timing),
      .grg_gts_set_freq   (grg_gts_set_freq),
      .grg_gts_accept_max (grg_gts_accept_max),
      .grg_gts_lock_max   (grg_gts_lock_max),
      .gts_grg_busy       (gts_grg_busy),
      .gts_grg_active     (gts_grg_active),
      .gts_grg_switch     (gts_grg_switch),
      .gts_grg_done       (gts_grg_done),
      .gts_grg_refused    (gts_grg_refused),
      .gts_grg_lock_late  (gts_grg_lock_late),
      .gts_grg_clk_ack    (gts_grg_clk_ack),
      .gts_grg_clk_freq   (gts_grg_clk_freq),
      .grp_chn_timing     (grp_chn_timing),
      .grp_chn_tset_req   (grp_chn_tset_req),
      .grp_chn_tset_switch(grp_chn_tset_switch),
      .grp_chn_tset_load  (grp_chn_tset_load),
      .grp_chn_clk_ready  (grp_chn_clk_ready),
      .chn_grp_tset_ack   (chn_grp_tset_ack),
      .gts_dfi_init_start (gts_dfi_init_start),
      .gts_dfi_frequency  (gts_dfi_frequency),
      .dfi_init_complete  (dfi_init_complete),
      .gts_clk_req        (clk_req),
      .gts_clk_req_freq   (clk_req_freq),
      .clk_ack            (clk_ack),
      .clk_freq           (clk_freq)
  );

  // The PHYs see the group's frequency request beside each channel's own initialization.
  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : gen_dfi_frequency
    assign dfi_init_start[channel] = chn_dfi_init_start[channel] || gts_dfi_init_start;
    assign dfi_frequency[channel]  = gts_dfi_frequency;
  end

  // channels
  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : gen_channel
    lbn_channel #(
        .ECC_EN     (ECC_EN),
        .GUARD_EN   (GUARD_EN),
        .RFM_EN     (RFM_EN),
        .COUNTERS_EN(COUNTERS_EN),
        .ROW_SIG_W  (ROW_SIG_W)
    ) u_channel (
        .clk                (clk),
        .rst_n              (core_rst_n),
        .up_req_valid       (up_req_valid[channel]),
        .up_req_ready       (up_req_ready[channel]),
        .up_req             (up_req[channel]),
        .up_wdata_valid     (up_wdata_valid[channel]),
        .up_wdata_ready     (up_wdata_ready[channel]),
        .up_wdata           (up_wdata[channel]),
        .up_rdata_valid     (up_rdata_valid[channel]),
        .up_rdata_ready     (up_rdata_ready[channel]),
        .up_rdata           (up_rdata[channel]),
        .up_wrsp_valid      (up_wrsp_valid[channel]),
        .up_wrsp_ready      (up_wrsp_ready[channel]),
        .up_wrsp_tag        (up_wrsp_tag[channel]),
        .up_rd_credit       (up_rd_credit[channel]),
        .up_wr_credit       (up_wr_credit[channel]),
        .up_init_busy       (up_init_busy[channel]),
        .dfi_row_cmd_p0     (dfi_row_cmd_p0[channel]),
        .dfi_row_cmd_p1     (dfi_row_cmd_p1[channel]),
        .dfi_col_cmd_p0     (dfi_col_cmd_p0[channel]),
        .dfi_col_cmd_p1     (dfi_col_cmd_p1[channel]),
        .dfi_wrdata_en      (dfi_wrdata_en[channel]),
        .dfi_wrdata         (dfi_wrdata[channel]),
        .dfi_wrdata_ecc     (dfi_wrdata_ecc[channel]),
        .dfi_wrdata_mask    (dfi_wrdata_mask[channel]),
        .dfi_rddata_en      (dfi_rddata_en[channel]),
        .dfi_rddata_valid   (dfi_rddata_valid[channel]),
        .dfi_rddata         (dfi_rddata[channel]),
        .dfi_rddata_ecc     (dfi_rddata_ecc[channel]),
        .dfi_reset_n        (dfi_reset_n[channel]),
        .dfi_init_start     (chn_dfi_init_start[channel]),
        .dfi_init_complete  (dfi_init_complete[channel]),
        .dfi_phymstr_req    (dfi_phymstr_req[channel]),
        .dfi_phymstr_ack    (dfi_phymstr_ack[channel]),
        .dfi_temp_rate      (dfi_temp_rate[channel]),
        .grp_chn_timing     (grp_chn_timing),
        .grp_chn_cfg        (grp_chn_cfg),
        .grp_chn_fill_rows  (grp_chn_fill_rows),
        .grp_chn_tset_req   (grp_chn_tset_req),
        .chn_grp_tset_ack   (chn_grp_tset_ack[channel]),
        .grp_chn_tset_load  (grp_chn_tset_load),
        .grp_chn_tset_switch(grp_chn_tset_switch),
        .grp_chn_clk_ready  (grp_chn_clk_ready),
        .grp_chn_pwr_req    (grp_chn_pwr_req),
        .chn_grp_pwr_state  (chn_grp_pwr_state[channel]),
        .grp_chn_reg_valid  (grp_chn_reg_valid[channel]),
        .grp_chn_reg_write  (grp_chn_reg_write),
        .grp_chn_reg_addr   (grp_chn_reg_addr),
        .grp_chn_reg_wdata  (grp_chn_reg_wdata),
        .chn_grp_reg_rdata  (chn_grp_reg_rdata[channel]),
        .chn_grp_irq        (chn_grp_irq[channel])
    );
  end

endmodule
