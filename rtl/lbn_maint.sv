module lbn_maint
  import lbn_pkg::*;
#(
    parameter bit ECC_EN = 1'b1,
    parameter bit RFM_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // group settings and handshakes
    input  timing_t           grp_chn_timing,
    input  ctrl_cfg_t         grp_chn_cfg,
    input  logic       [16:0] grp_chn_fill_rows,
    input  logic              grp_chn_tset_req,
    input  logic              grp_chn_tset_load,
    input  logic              grp_chn_tset_switch,
    input  logic              grp_chn_clk_ready,
    output logic              chn_grp_tset_ack,
    input  pwr_state_e        grp_chn_pwr_req,
    output pwr_state_e        chn_grp_pwr_state,

    // dfi control
    output logic       dfi_reset_n,
    output logic       dfi_init_start,
    input  logic       dfi_init_complete,
    input  logic       dfi_phymstr_req,
    output logic       dfi_phymstr_ack,
    input  temp_rate_e dfi_temp_rate,

    // upstream and queues
    output logic                 up_init_busy,
    input  logic                 up_req_valid,
    input  logic                 ing_mnt_busy,
    output logic                 mnt_ing_busy,
    input  logic                 txq_mnt_empty,
    input  logic [NUM_BANKS-1:0] txq_bke_pend_hit,
    input  logic [NUM_BANKS-1:0] txq_bke_pend_miss,
    output logic                 mnt_txq_stop,

    // datapath
    input  logic       dp_mnt_scrub_valid,
    output logic       mnt_dp_scrub_ready,
    input  line_addr_t dp_mnt_scrub_addr,
    output logic       mnt_dp_scrub_hold,
    input  logic       dp_mnt_busy,
    output logic       mnt_dp_rd_restart,

    // bank engine
    output logic                      mnt_bke_adm_valid,
    input  logic                      bke_mnt_adm_ready,
    output bq_entry_t                 mnt_bke_adm,
    output logic                      mnt_bke_cmd_valid,
    input  logic                      bke_mnt_cmd_ready,
    output mnt_cmd_t                  mnt_bke_cmd,
    output logic      [NUM_BANKS-1:0] mnt_bke_ref_req,
    output logic      [NUM_BANKS-1:0] mnt_bke_ref_urgent,
    output logic      [NUM_BANKS-1:0] mnt_bke_rfm_req,
    output logic                      mnt_bke_refab_req,
    output logic                      mnt_bke_close_all,
    output logic                      mnt_bke_hold,
    input  logic                      bke_mnt_refpb_done,
    input  bank_t                     bke_mnt_refpb_bank,
    input  logic                      bke_mnt_refab_done,
    input  logic                      bke_mnt_rfm_done,
    input  bank_t                     bke_mnt_rfm_bank,
    input  logic                      bke_mnt_act,
    input  bank_t                     bke_mnt_act_bank,
    input  logic                      bke_mnt_idle,
    input  logic      [NUM_BANKS-1:0] bke_mnt_bank_qempty,
    input  logic      [NUM_BANKS-1:0] bke_mnt_bank_open
);

  logic                      ini_bke_cmd_valid;
  mnt_cmd_t                  ini_bke_cmd;
  logic                      ini_bke_adm_valid;
  bq_entry_t                 ini_bke_adm;
  logic                      ini_mnt_mrw_done;
  logic                      ini_mnt_done;
  logic                      ini_pwr_tset_busy;

  logic                      pwr_bke_cmd_valid;
  mnt_cmd_t                  pwr_bke_cmd;
  logic                      pwr_txq_stop;
  logic                      pwr_bke_close_all;
  logic                      pwr_bke_hold;
  logic                      pwr_ref_pay;
  logic                      pwr_ref_freeze;
  logic                      pwr_ref_sr_exit;
  logic                      pwr_ref_restart;
  logic                      pwr_ref_chan_idle;
  logic                      pwr_dp_scrub_hold;
  logic                      pwr_ini_tset_load;
  logic                      pwr_ini_mrw_en;

  logic                      ref_pwr_owed;
  logic                      ref_pwr_need;
  logic      [NUM_BANKS-1:0] bank_load;
  logic                      queues_empty;

  lbn_init_seq #(
      .ECC_EN(ECC_EN)
  ) u_init_seq (
      .clk              (clk),
      .rst_n            (rst_n),
      .grp_chn_timing   (grp_chn_timing),
      .grp_chn_fill_rows(grp_chn_fill_rows),
      .grp_chn_clk_ready(grp_chn_clk_ready),
      .pwr_ini_tset_load(pwr_ini_tset_load),
      .pwr_ini_mrw_en   (pwr_ini_mrw_en),
      .dfi_reset_n      (dfi_reset_n),
      .dfi_init_start   (dfi_init_start),
      .dfi_init_complete(dfi_init_complete),
      .ini_bke_cmd_valid(ini_bke_cmd_valid),
      .bke_ini_cmd_ready(bke_mnt_cmd_ready),
      .ini_bke_cmd      (ini_bke_cmd),
      .ini_bke_adm_valid(ini_bke_adm_valid),
      .bke_ini_adm_ready(bke_mnt_adm_ready),
      .ini_bke_adm      (ini_bke_adm),
      .bke_mnt_idle     (bke_mnt_idle),
      .ini_mnt_mrw_done (ini_mnt_mrw_done),
      .ini_mnt_done     (ini_mnt_done),
      .ini_pwr_tset_busy(ini_pwr_tset_busy)
  );

  lbn_power u_power (
      .clk                (clk),
      .rst_n              (rst_n),
      .grp_chn_timing     (grp_chn_timing),
      .grp_chn_cfg        (grp_chn_cfg),
      .grp_chn_pwr_req    (grp_chn_pwr_req),
      .grp_chn_tset_req   (grp_chn_tset_req),
      .grp_chn_tset_load  (grp_chn_tset_load),
      .grp_chn_tset_switch(grp_chn_tset_switch),
      .dfi_phymstr_req    (dfi_phymstr_req),
      .ini_pwr_done       (ini_mnt_done),
      .ini_pwr_tset_busy  (ini_pwr_tset_busy),
      .up_req_valid       (up_req_valid),
      .ing_mnt_busy       (ing_mnt_busy),
      .txq_mnt_empty      (txq_mnt_empty),
      .bke_mnt_idle       (bke_mnt_idle),
      .dp_mnt_busy        (dp_mnt_busy),
      .dp_mnt_scrub_valid (dp_mnt_scrub_valid),
      .ref_pwr_owed       (ref_pwr_owed),
      .ref_pwr_need       (ref_pwr_need),
      .pwr_bke_cmd_valid  (pwr_bke_cmd_valid),
      .bke_pwr_cmd_ready  (bke_mnt_cmd_ready),
      .pwr_bke_cmd        (pwr_bke_cmd),
      .pwr_txq_stop       (pwr_txq_stop),
      .pwr_bke_close_all  (pwr_bke_close_all),
      .pwr_bke_hold       (pwr_bke_hold),
      .pwr_ref_pay        (pwr_ref_pay),
      .pwr_ref_freeze     (pwr_ref_freeze),
      .pwr_ref_sr_exit    (pwr_ref_sr_exit),
      .pwr_ref_restart    (pwr_ref_restart),
      .pwr_ref_chan_idle  (pwr_ref_chan_idle),
      .pwr_dp_scrub_hold  (pwr_dp_scrub_hold),
      .pwr_ini_tset_load  (pwr_ini_tset_load),
      .pwr_ini_mrw_en     (pwr_ini_mrw_en),
      .dfi_phymstr_ack    (dfi_phymstr_ack),
      .chn_grp_tset_ack   (chn_grp_tset_ack),
      .chn_grp_pwr_state  (chn_grp_pwr_state)
  );

  // a bank is loaded while its bank queue or either transaction queue holds work for it
  assign bank_load = ~bke_mnt_bank_qempty | txq_bke_pend_hit | txq_bke_pend_miss;
  assign queues_empty = &bke_mnt_bank_qempty;

  lbn_refresh #(
      .RFM_EN(RFM_EN)
  ) u_refresh (
      .clk                 (clk),
      .rst_n               (rst_n),
      .grp_chn_timing      (grp_chn_timing),
      .grp_chn_cfg         (grp_chn_cfg),
      .dfi_temp_rate       (dfi_temp_rate),
      .ini_ref_run         (ini_mnt_mrw_done),
      .pwr_ref_pay         (pwr_ref_pay),
      .pwr_ref_freeze      (pwr_ref_freeze),
      .pwr_ref_sr_exit     (pwr_ref_sr_exit),
      .pwr_ref_restart     (pwr_ref_restart),
      .pwr_ref_chan_idle   (pwr_ref_chan_idle),
      .mnt_ref_bank_load   (bank_load),
      .mnt_ref_bank_hit    (txq_bke_pend_hit),
      .mnt_ref_bank_open   (bke_mnt_bank_open),
      .mnt_ref_queues_empty(queues_empty),
      .ref_pwr_owed        (ref_pwr_owed),
      .ref_pwr_need        (ref_pwr_need),
      .ref_bke_req         (mnt_bke_ref_req),
      .ref_bke_urgent      (mnt_bke_ref_urgent),
      .ref_bke_rfm_req     (mnt_bke_rfm_req),
      .ref_bke_refab_req   (mnt_bke_refab_req),
      .bke_ref_refpb_done  (bke_mnt_refpb_done),
      .bke_ref_refpb_bank  (bke_mnt_refpb_bank),
      .bke_ref_refab_done  (bke_mnt_refab_done),
      .bke_ref_rfm_done    (bke_mnt_rfm_done),
      .bke_ref_rfm_bank    (bke_mnt_rfm_bank),
      .bke_ref_act         (bke_mnt_act),
      .bke_ref_act_bank    (bke_mnt_act_bank)
  );

  // Command port. Mode-register writes of an update or a switch are presented
  // only in a state without power commands, so the two never meet.
  assign mnt_bke_cmd_valid = ini_bke_cmd_valid || (ini_mnt_done && pwr_bke_cmd_valid);
  assign mnt_bke_cmd = ini_bke_cmd_valid ? ini_bke_cmd : pwr_bke_cmd;

  // admission port, fill writes during initialization and patrol-scrub reads in normal operation
  always_comb begin
    mnt_bke_adm_valid  = ini_bke_adm_valid;
    mnt_bke_adm        = ini_bke_adm;
    mnt_dp_scrub_ready = 1'b0;
    if (ini_mnt_done) begin
      mnt_bke_adm_valid  = dp_mnt_scrub_valid && !pwr_txq_stop;
      mnt_bke_adm        = '0;
      mnt_bke_adm.kind   = TXN_SCRUB;
      mnt_bke_adm.addr   = dp_mnt_scrub_addr;
      mnt_dp_scrub_ready = bke_mnt_adm_ready && !pwr_txq_stop;
    end
  end

  assign mnt_dp_scrub_hold = pwr_dp_scrub_hold;
  assign mnt_dp_rd_restart = dfi_phymstr_ack || chn_grp_tset_ack;
  assign mnt_txq_stop      = pwr_txq_stop;
  assign mnt_bke_close_all = pwr_bke_close_all;
  assign mnt_bke_hold      = pwr_bke_hold || !ini_mnt_mrw_done;
  assign mnt_ing_busy      = !ini_mnt_done;
  assign up_init_busy      = !ini_mnt_done;

endmodule
