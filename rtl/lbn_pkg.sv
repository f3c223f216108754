package lbn_pkg;

  // group and channel sizes
  localparam int unsigned NUM_CHANNELS = 8;
  localparam int unsigned NUM_BANKS = 8;
  localparam int unsigned BANK_W = 3;
  localparam int unsigned ROW_W = 16;
  localparam int unsigned LCOL_W = 2;
  localparam int unsigned ACOL_W = 4;
  localparam int unsigned LINE_ADDR_W = ROW_W + BANK_W + LCOL_W;
  localparam int unsigned TAG_W = 6;
  localparam int unsigned NUM_TAGS = 64;

  // data widths
  localparam int unsigned BEAT_W = 512;
  localparam int unsigned BEAT_BYTES = BEAT_W / 8;
  localparam int unsigned BEATS_PER_LINE = 2;
  localparam int unsigned ATOMS_PER_LINE = 4;
  localparam int unsigned ATOM_W = 256;
  localparam int unsigned WORD_W = 64;
  localparam int unsigned WORDS_PER_BEAT = BEAT_W / WORD_W;
  localparam int unsigned CHECK_W = 8;
  localparam int unsigned ECC_BEAT_W = WORDS_PER_BEAT * CHECK_W;

  // queues and buffers
  localparam int unsigned RQ_DEPTH = 32;
  localparam int unsigned WQ_DEPTH = 32;
  localparam int unsigned QIDX_W = 5;
  localparam int unsigned WB_LINES = 32;
  localparam int unsigned WB_IDX_W = 5;
  localparam int unsigned WB_SCRUB_LINE = WB_LINES - 1;
  localparam int unsigned UP_WR_CREDITS = WB_LINES - 1;
  localparam int unsigned UP_RD_CREDITS = RQ_DEPTH;
  localparam int unsigned BQ_DEPTH = 2;
  localparam int unsigned PIN_MAX = 3;

  // refresh and maintenance
  localparam int unsigned REF_DEBT_W = 5;
  localparam int unsigned REF_DEBT_MAX = 8;
  localparam int unsigned RFM_CNT_W = 8;

  // registers
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned CREG_ADDR_W = 8;

  typedef logic [ROW_W-1:0] row_t;
  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [LCOL_W-1:0] lcol_t;
  typedef logic [ACOL_W-1:0] acol_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [QIDX_W-1:0] qidx_t;
  typedef logic [WB_IDX_W-1:0] wbidx_t;
  typedef logic [BEAT_W-1:0] beat_t;
  typedef logic [BEAT_BYTES-1:0] bmask_t;
  typedef logic [ECC_BEAT_W-1:0] ecc_beat_t;

  typedef struct packed {
    row_t  row;
    bank_t bank;
    lcol_t col;
  } line_addr_t;

  // upstream request, write data, read data
  typedef struct packed {
    logic       write;
    logic       critical;
    line_addr_t addr;
    tag_t       tag;
  } up_req_t;

  typedef struct packed {
    beat_t  data;
    bmask_t mask;
  } up_wdata_t;

  typedef struct packed {
    beat_t data;
    tag_t  tag;
    logic  beat;
    logic  error;
  } up_rdata_t;

  // row bus commands
  typedef enum logic [3:0] {
    ROW_NOP   = 4'd0,
    ROW_ACT   = 4'd1,
    ROW_PRE   = 4'd2,
    ROW_PREA  = 4'd3,
    ROW_REFPB = 4'd4,
    ROW_REFAB = 4'd5,
    ROW_RFMPB = 4'd6,
    ROW_MRW   = 4'd7,
    ROW_PDE   = 4'd8,
    ROW_PDX   = 4'd9,
    ROW_SRE   = 4'd10,
    ROW_SRX   = 4'd11
  } row_op_e;

  // mode-register writes carry the address in row[15:8] and the value in row[7:0]
  typedef struct packed {
    row_op_e op;
    bank_t   bank;
    row_t    row;
  } row_cmd_t;

  // column bus commands
  typedef enum logic [2:0] {
    COL_NOP = 3'd0,
    COL_RD  = 3'd1,
    COL_RDA = 3'd2,
    COL_WR  = 3'd3,
    COL_WRA = 3'd4
  } col_op_e;

  typedef struct packed {
    col_op_e op;
    bank_t   bank;
    acol_t   col;
  } col_cmd_t;

  // mode-register addresses
  localparam logic [7:0] MR_RL = 8'h01;
  localparam logic [7:0] MR_WL = 8'h02;
  localparam logic [7:0] MR_WR = 8'h03;
  localparam logic [7:0] MR_DATA = 8'h04;
  localparam logic [7:0] MR_REF = 8'h05;

  // MR_DATA value bits
  localparam int unsigned MR_DATA_DM_BIT = 0;
  localparam int unsigned MR_DATA_ECC_BIT = 1;

  // temperature status from the PHY
  typedef enum logic [1:0] {
    TEMP_RATE_HALF = 2'd0,
    TEMP_RATE_1X   = 2'd1,
    TEMP_RATE_2X   = 2'd2,
    TEMP_RATE_4X   = 2'd3
  } temp_rate_e;

  // power states
  typedef enum logic [1:0] {
    PWR_ACTIVE     = 2'd0,
    PWR_POWER_DOWN = 2'd1,
    PWR_SELF_REF   = 2'd2
  } pwr_state_e;

  // frequency code of a timing set, sent to the PHYs and the clock source
  localparam int unsigned FREQ_W = 5;
  typedef logic [FREQ_W-1:0] freq_t;
  localparam freq_t FREQ_DEFAULT = '0;

  // device timing set, in DRAM clocks
  typedef struct packed {
    logic [7:0]  t_rc;
    logic [7:0]  t_ras;
    logic [7:0]  t_rp;
    logic [7:0]  t_rrd;
    logic [7:0]  t_faw;
    logic [7:0]  t_ccd;
    logic [7:0]  t_rcd_rd;
    logic [7:0]  t_rcd_wr;
    logic [7:0]  t_rl;
    logic [7:0]  t_wl;
    logic [7:0]  t_wtr;
    logic [7:0]  t_rtp;
    logic [7:0]  t_wr;
    logic [7:0]  t_rtrs;
    logic [7:0]  t_rrefd;
    logic [7:0]  t_mrd;
    logic [7:0]  t_xp;
    logic [9:0]  t_rfc_pb;
    logic [9:0]  t_rfc_ab;
    logic [9:0]  t_rfm_pb;
    logic [9:0]  t_xs;
    logic [11:0] t_refi_pb;
    logic [11:0] t_refi;
    logic [4:0]  dfi_t_rddata_en;
    logic [4:0]  dfi_t_wrdata;
    logic [4:0]  dfi_t_rdlat_max;
  } timing_t;

  localparam timing_t TIMING_DEFAULT = '{
      t_rc: 8'd41,
      t_ras: 8'd27,
      t_rp: 8'd15,
      t_rrd: 8'd2,
      t_faw: 8'd15,
      t_ccd: 8'd1,
      t_rcd_rd: 8'd15,
      t_rcd_wr: 8'd6,
      t_rl: 8'd15,
      t_wl: 8'd9,
      t_wtr: 8'd3,
      t_rtp: 8'd4,
      t_wr: 8'd18,
      t_rtrs: 8'd1,
      t_rrefd: 8'd8,
      t_mrd: 8'd9,
      t_xp: 8'd7,
      t_rfc_pb: 10'd252,
      t_rfc_ab: 10'd342,
      t_rfm_pb: 10'd180,
      t_xs: 10'd351,
      t_refi_pb: 12'd438,
      t_refi: 12'd3510,
      dfi_t_rddata_en: 5'd7,
      dfi_t_wrdata: 5'd4,
      dfi_t_rdlat_max: 5'd16
  };

  // controller settings shared by all channels, in controller cycles unless noted
  typedef struct packed {
    logic        ref_en;
    logic        ref_pb_en;
    logic [3:0]  ref_postpone_max;
    logic [3:0]  ref_pullin_max;
    logic [3:0]  ref_early_debt;
    logic        rfm_en;
    logic [7:0]  rfm_threshold;
    logic [7:0]  rfm_ref_decrement;
    logic [7:0]  page_idle_close;
    logic [5:0]  wq_high_mark;
    logic [5:0]  wq_low_mark;
    logic [9:0]  wq_age_max;
    logic [5:0]  drain_max;
    logic [3:0]  streak_max;
    logic [4:0]  turn_max;
    logic        qos_en;
    logic [3:0]  qos_run_max;
    logic        pd_en;
    logic [9:0]  pd_idle;
    logic        sr_en;
    logic [15:0] sr_idle;
    logic        scrub_en;
    logic [15:0] scrub_interval;
    logic [7:0]  rd_timeout;
  } ctrl_cfg_t;

  localparam ctrl_cfg_t CTRL_CFG_DEFAULT = '{
      ref_en: 1'b1,
      ref_pb_en: 1'b1,
      ref_postpone_max: 4'd8,
      ref_pullin_max: 4'd8,
      ref_early_debt: 4'd2,
      rfm_en: 1'b1,
      rfm_threshold: 8'd96,
      rfm_ref_decrement: 8'd80,
      page_idle_close: 8'd16,
      wq_high_mark: 6'd24,
      wq_low_mark: 6'd8,
      wq_age_max: 10'd512,
      drain_max: 6'd16,
      streak_max: 4'd4,
      turn_max: 5'd8,
      qos_en: 1'b1,
      qos_run_max: 4'd4,
      pd_en: 1'b1,
      pd_idle: 10'd64,
      sr_en: 1'b0,
      sr_idle: 16'd8192,
      scrub_en: 1'b0,
      scrub_interval: 16'd4096,
      rd_timeout: 8'd64
  };

  // request after decode, stage 1
  typedef struct packed {
    logic       write;
    logic       critical;
    line_addr_t addr;
    tag_t       tag;
    logic       scrub;
  } ing_req_t;

  // hazard decision for the request in stage 1
  typedef enum logic [2:0] {
    HZ_HOLD        = 3'd0,
    HZ_READ_NEW    = 3'd1,
    HZ_READ_LINK   = 3'd2,
    HZ_READ_FWD    = 3'd3,
    HZ_WRITE_NEW   = 3'd4,
    HZ_WRITE_MERGE = 3'd5
  } hz_action_e;

  // transaction-queue insert
  typedef struct packed {
    logic       write;
    logic       critical;
    line_addr_t addr;
    tag_t       tag;
    wbidx_t     wr_line;
    logic       dep_valid;
    wbidx_t     dep_idx;
    logic       link_valid;
    wbidx_t     link_idx;
    logic       scrub;
  } txq_ins_t;

  // transaction handed to a bank queue
  typedef enum logic [2:0] {
    TXN_READ  = 3'd0,
    TXN_WRITE = 3'd1,
    TXN_RMW   = 3'd2,
    TXN_SCRUB = 3'd3,
    TXN_FILL  = 3'd4
  } txn_kind_e;

  typedef struct packed {
    txn_kind_e  kind;
    line_addr_t addr;
    tag_t       tag;
    wbidx_t     wr_line;
    logic       link_valid;
    wbidx_t     link_idx;
    logic       critical;
  } bq_entry_t;

  // issued-read FIFO entry, pushed with the first RD of a line
  typedef struct packed {
    txn_kind_e  kind;
    line_addr_t addr;
    tag_t       tag;
    wbidx_t     wr_line;
    logic       link_valid;
    wbidx_t     link_idx;
    logic       start_p1;
  } rd_issue_t;

  // completion FIFO entry
  typedef struct packed {
    tag_t   tag;
    logic   from_wbuf;
    logic   link_valid;
    wbidx_t line;
    logic   error;
  } rd_done_t;

  // maintenance command request to the scheduler
  typedef struct packed {
    row_op_e op;
    bank_t   bank;
    row_t    arg;
  } mnt_cmd_t;

  // events counted and logged by the channel registers
  typedef struct packed {
    logic       act;
    logic       rd_line;
    logic       wr_line;
    logic       rd_beat_busy;
    logic       wr_beat_busy;
    logic       ref_pb;
    logic       ref_ab;
    logic       rfm;
    logic       ecc_sbe;
    logic       ecc_dbe;
    line_addr_t ecc_addr;
    logic       scrub_fix;
    logic       rd_fault;
    logic       proto_err;
    tag_t       proto_tag;
    logic [5:0] rq_count;
    logic [5:0] wq_count;
  } chan_evt_t;

  // Age order of the bank heads: order[i][j] for i < j is set when bank i's
  // head is older.
  typedef logic [NUM_BANKS-1:0][NUM_BANKS-1:0] bank_order_t;

  function automatic logic bank_older(input bank_order_t order, input int first, input int second);
    return (first < second) ? order[first][second] : !order[second][first];
  endfunction

  function automatic logic [NUM_BANKS-1:0] bank_oldest(input logic [NUM_BANKS-1:0] request,
                                                       input bank_order_t order);
    logic [NUM_BANKS-1:0] pick;
    pick = request;
    for (int first = 0; first < NUM_BANKS; first++) begin
      for (int second = 0; second < NUM_BANKS; second++) begin
        if (first != second && request[second] && !bank_older(order, first, second))
          pick[first] = 1'b0;
      end
    end
    return pick;
  endfunction

endpackage
