#include <stdint.h>
#include "../../../include/lbn_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Register and field tables built from the software header, so the testbench fails
   whenever the header and the RTL disagree. */

enum {
  REG_CHANNEL = 1,  /* offset within each channel window */
  REG_VOLATILE = 2, /* changes on its own, reset value not compared */
  REG_COUNTER = 4,  /* reads zero without the counters */
  REG_ECC = 8,      /* reads zero without ECC */
  REG_TSET = 16,    /* offset within each timing set */
  REG_LIVE = 32     /* reflects inputs, reset value holds with idle channels */
};

typedef struct {
  uint32_t offset;
  uint32_t reset;
  uint32_t rw;
  uint32_t w1c;
  uint32_t flags;
} reg_info_t;

#define CHN_IRQ_ALL                                                                \
  (LBN_CHN_IRQ_ECC_SBE_MASK | LBN_CHN_IRQ_ECC_DBE_MASK | LBN_CHN_IRQ_RD_FAULT_MASK | \
   LBN_CHN_IRQ_PROTO_ERR_MASK | LBN_CHN_IRQ_SCRUB_FIX_MASK)
#define CHN_IRQ_NO_ECC (LBN_CHN_IRQ_RD_FAULT_MASK | LBN_CHN_IRQ_PROTO_ERR_MASK)

static const reg_info_t regs[] = {
    {LBN_ID, LBN_ID_RESET, 0, 0, 0},
    {LBN_REF_CTRL, LBN_REF_CTRL_RESET,
     LBN_REF_CTRL_REF_EN_MASK | LBN_REF_CTRL_REF_PB_EN_MASK | LBN_REF_CTRL_POSTPONE_MAX_MASK |
         LBN_REF_CTRL_PULLIN_MAX_MASK | LBN_REF_CTRL_EARLY_DEBT_MASK,
     0, 0},
    {LBN_RFM_CTRL, LBN_RFM_CTRL_RESET,
     LBN_RFM_CTRL_RFM_EN_MASK | LBN_RFM_CTRL_THRESHOLD_MASK | LBN_RFM_CTRL_REF_DECREMENT_MASK, 0,
     0},
    {LBN_SCHED_CTRL, LBN_SCHED_CTRL_RESET,
     LBN_SCHED_CTRL_PAGE_IDLE_CLOSE_MASK | LBN_SCHED_CTRL_STREAK_MAX_MASK |
         LBN_SCHED_CTRL_DRAIN_MAX_MASK | LBN_SCHED_CTRL_TURN_MAX_MASK,
     0, 0},
    {LBN_WQ_CTRL, LBN_WQ_CTRL_RESET,
     LBN_WQ_CTRL_HIGH_MARK_MASK | LBN_WQ_CTRL_LOW_MARK_MASK | LBN_WQ_CTRL_AGE_MAX_MASK, 0, 0},
    {LBN_PD_CTRL, LBN_PD_CTRL_RESET,
     LBN_PD_CTRL_PD_EN_MASK | LBN_PD_CTRL_SR_EN_MASK | LBN_PD_CTRL_PD_IDLE_MASK, 0, 0},
    {LBN_SR_IDLE, LBN_SR_IDLE_RESET, LBN_SR_IDLE_SR_IDLE_MASK, 0, 0},
    {LBN_SCRUB_CTRL, LBN_SCRUB_CTRL_RESET,
     LBN_SCRUB_CTRL_SCRUB_EN_MASK | LBN_SCRUB_CTRL_INTERVAL_MASK, 0, 0},
    {LBN_DFI_CTRL, LBN_DFI_CTRL_RESET, LBN_DFI_CTRL_RD_TIMEOUT_MASK, 0, 0},
    {LBN_FILL_ROWS, LBN_FILL_ROWS_RESET, LBN_FILL_ROWS_ROWS_MASK, 0, 0},
    {LBN_QOS_CTRL, LBN_QOS_CTRL_RESET, LBN_QOS_CTRL_PRIO_EN_MASK | LBN_QOS_CTRL_RUN_MAX_MASK, 0, 0},
    {LBN_TSET_CTRL, LBN_TSET_CTRL_RESET, LBN_TSET_CTRL_SELECT_MASK, 0, 0},
    {LBN_TSET_STATUS, LBN_TSET_STATUS_RESET, 0, 0, REG_LIVE},
    {LBN_FREQ_CTRL, LBN_FREQ_CTRL_RESET,
     LBN_FREQ_CTRL_ACCEPT_MAX_MASK | LBN_FREQ_CTRL_LOCK_MAX_MASK, 0, 0},
    {LBN_PSTATE_REQ, LBN_PSTATE_REQ_RESET, LBN_PSTATE_REQ_STATE_MASK, 0, 0},
    {LBN_PSTATE_STATUS, LBN_PSTATE_STATUS_RESET, 0, 0, REG_LIVE},
    {LBN_IRQ_STATUS, LBN_IRQ_STATUS_RESET, 0,
     LBN_IRQ_TSET_DONE_MASK | LBN_IRQ_PSTATE_DONE_MASK | LBN_IRQ_TSET_REFUSED_MASK |
         LBN_IRQ_TSET_LOCK_LATE_MASK,
     REG_LIVE},
    {LBN_IRQ_ENABLE, LBN_IRQ_ENABLE_RESET,
     LBN_IRQ_TSET_DONE_MASK | LBN_IRQ_PSTATE_DONE_MASK | LBN_IRQ_TSET_REFUSED_MASK |
         LBN_IRQ_TSET_LOCK_LATE_MASK | LBN_IRQ_CHANNEL_MASK,
     0, 0},
    {LBN_TIM0, LBN_TIM0_RESET, 0xFFFFFFFFu, 0, REG_TSET},
    {LBN_TIM1, LBN_TIM1_RESET, 0xFFFFFFFFu, 0, REG_TSET},
    {LBN_TIM2, LBN_TIM2_RESET, 0xFFFFFFFFu, 0, REG_TSET},
    {LBN_TIM3, LBN_TIM3_RESET, 0xFFFFFFFFu, 0, REG_TSET},
    {LBN_TIM4, LBN_TIM4_RESET,
     LBN_TIM4_T_XP_MASK | LBN_TIM4_T_RDDATA_EN_MASK | LBN_TIM4_T_WRDATA_MASK |
         LBN_TIM4_T_RDLAT_MAX_MASK,
     0, REG_TSET},
    {LBN_TIM5, LBN_TIM5_RESET, LBN_TIM5_T_RFC_PB_MASK | LBN_TIM5_T_RFC_AB_MASK, 0, REG_TSET},
    {LBN_TIM6, LBN_TIM6_RESET, LBN_TIM6_T_RFM_PB_MASK | LBN_TIM6_T_XS_MASK, 0, REG_TSET},
    {LBN_TIM7, LBN_TIM7_RESET, LBN_TIM7_T_REFI_PB_MASK | LBN_TIM7_T_REFI_MASK, 0, REG_TSET},
    {LBN_TIM8, LBN_TIM8_RESET, LBN_TIM8_FREQ_MASK, 0, REG_TSET},
    {LBN_CHN_IRQ_STATUS, LBN_CHN_IRQ_STATUS_RESET, 0, CHN_IRQ_ALL, REG_CHANNEL},
    {LBN_CHN_IRQ_ENABLE, LBN_CHN_IRQ_ENABLE_RESET, CHN_IRQ_ALL, 0, REG_CHANNEL},
    {LBN_CHN_ECC_FIRST, LBN_CHN_ECC_FIRST_RESET, 0, 0, REG_CHANNEL | REG_ECC},
    {LBN_CHN_ECC_LAST, LBN_CHN_ECC_LAST_RESET, 0, 0, REG_CHANNEL | REG_ECC},
    {LBN_CHN_ECC_COUNT, LBN_CHN_ECC_COUNT_RESET, 0, 0, REG_CHANNEL | REG_ECC},
    {LBN_CHN_PROTO_LOG, LBN_CHN_PROTO_LOG_RESET, 0, 0, REG_CHANNEL},
    {LBN_CHN_LOG_CTRL, LBN_CHN_LOG_CTRL_RESET, 0, 0, REG_CHANNEL},
    {LBN_CHN_SCRUB_ADDR, LBN_CHN_SCRUB_ADDR_RESET, LBN_CHN_SCRUB_ADDR_ADDR_MASK, 0,
     REG_CHANNEL | REG_ECC | REG_LIVE},
    {LBN_CHN_CNT_CTRL, LBN_CHN_CNT_CTRL_RESET, LBN_CHN_CNT_CTRL_ENABLE_MASK, 0,
     REG_CHANNEL | REG_COUNTER},
    {LBN_CHN_CNT_ACT, 0, 0, 0, REG_CHANNEL | REG_COUNTER},
    {LBN_CHN_CNT_RD_LINE, 0, 0, 0, REG_CHANNEL | REG_COUNTER},
    {LBN_CHN_CNT_WR_LINE, 0, 0, 0, REG_CHANNEL | REG_COUNTER},
    {LBN_CHN_CNT_RD_BEAT, 0, 0, 0, REG_CHANNEL | REG_COUNTER},
    {LBN_CHN_CNT_WR_BEAT, 0, 0, 0, REG_CHANNEL | REG_COUNTER},
    {LBN_CHN_CNT_REF, 0, 0, 0, REG_CHANNEL | REG_COUNTER},
    {LBN_CHN_CNT_RFM, 0, 0, 0, REG_CHANNEL | REG_COUNTER},
    {LBN_CHN_CNT_CYCLE, 0, 0, 0, REG_CHANNEL | REG_COUNTER | REG_VOLATILE},
    {LBN_CHN_CNT_OCC_LO, 0, 0, 0, REG_CHANNEL | REG_COUNTER},
    {LBN_CHN_CNT_OCC_HI, 0, 0, 0, REG_CHANNEL | REG_COUNTER},
};

int lbn_reg_count(void) { return (int)(sizeof(regs) / sizeof(regs[0])); }

void lbn_reg_info(int index, int ecc_en, int guard_en, int rfm_en, int counters_en, int *offset,
                  int *reset, int *rw, int *w1c, int *flags) {
  reg_info_t info = regs[index];

  if (info.offset == LBN_ID && !(info.flags & (REG_CHANNEL | REG_TSET))) {
    info.reset &= ~(LBN_ID_ECC_EN_MASK | LBN_ID_GUARD_EN_MASK | LBN_ID_RFM_EN_MASK |
                    LBN_ID_COUNTERS_EN_MASK);
    info.reset |= (ecc_en ? LBN_ID_ECC_EN_MASK : 0) | (guard_en ? LBN_ID_GUARD_EN_MASK : 0) |
                  (rfm_en ? LBN_ID_RFM_EN_MASK : 0) | (counters_en ? LBN_ID_COUNTERS_EN_MASK : 0);
  }
  if ((info.flags & REG_COUNTER) && !counters_en) {
    info.reset = 0;
    info.rw = 0;
    info.flags &= ~REG_VOLATILE;
  }
  if ((info.flags & REG_ECC) && !ecc_en) {
    info.reset = 0;
    info.rw = 0;
  }
  if ((info.flags & REG_CHANNEL) && !ecc_en) {
    info.rw &= (info.offset == LBN_CHN_IRQ_ENABLE) ? CHN_IRQ_NO_ECC : ~0u;
    info.w1c &= CHN_IRQ_NO_ECC;
  }

  *offset = (int)info.offset;
  *reset = (int)info.reset;
  *rw = (int)info.rw;
  *w1c = (int)info.w1c;
  *flags = (int)info.flags;
}

/* fields that drive the channels, named after their lbn_pkg struct members */
typedef struct {
  const char *name;
  uint32_t offset;
  uint32_t shift;
  uint32_t mask;
} field_info_t;

#define FIELD(name, reg, field) {name, reg, reg##_##field##_SHIFT, reg##_##field##_MASK}
#define TIM(name, reg, field) {name, LBN_##reg, LBN_##reg##_##field##_SHIFT, LBN_##reg##_##field##_MASK}

static const field_info_t cfg_fields[] = {
    FIELD("ref_en", LBN_REF_CTRL, REF_EN),
    FIELD("ref_pb_en", LBN_REF_CTRL, REF_PB_EN),
    FIELD("ref_postpone_max", LBN_REF_CTRL, POSTPONE_MAX),
    FIELD("ref_pullin_max", LBN_REF_CTRL, PULLIN_MAX),
    FIELD("ref_early_debt", LBN_REF_CTRL, EARLY_DEBT),
    FIELD("rfm_en", LBN_RFM_CTRL, RFM_EN),
    FIELD("rfm_threshold", LBN_RFM_CTRL, THRESHOLD),
    FIELD("rfm_ref_decrement", LBN_RFM_CTRL, REF_DECREMENT),
    FIELD("page_idle_close", LBN_SCHED_CTRL, PAGE_IDLE_CLOSE),
    FIELD("streak_max", LBN_SCHED_CTRL, STREAK_MAX),
    FIELD("drain_max", LBN_SCHED_CTRL, DRAIN_MAX),
    FIELD("turn_max", LBN_SCHED_CTRL, TURN_MAX),
    FIELD("wq_high_mark", LBN_WQ_CTRL, HIGH_MARK),
    FIELD("wq_low_mark", LBN_WQ_CTRL, LOW_MARK),
    FIELD("wq_age_max", LBN_WQ_CTRL, AGE_MAX),
    FIELD("pd_en", LBN_PD_CTRL, PD_EN),
    FIELD("pd_idle", LBN_PD_CTRL, PD_IDLE),
    FIELD("sr_en", LBN_PD_CTRL, SR_EN),
    FIELD("sr_idle", LBN_SR_IDLE, SR_IDLE),
    FIELD("scrub_en", LBN_SCRUB_CTRL, SCRUB_EN),
    FIELD("scrub_interval", LBN_SCRUB_CTRL, INTERVAL),
    FIELD("rd_timeout", LBN_DFI_CTRL, RD_TIMEOUT),
    FIELD("qos_en", LBN_QOS_CTRL, PRIO_EN),
    FIELD("qos_run_max", LBN_QOS_CTRL, RUN_MAX),
    FIELD("fill_rows", LBN_FILL_ROWS, ROWS),
};

static const field_info_t tim_fields[] = {
    TIM("t_rc", TIM0, T_RC),          TIM("t_ras", TIM0, T_RAS),
    TIM("t_rp", TIM0, T_RP),          TIM("t_rrd", TIM0, T_RRD),
    TIM("t_faw", TIM1, T_FAW),        TIM("t_ccd", TIM1, T_CCD),
    TIM("t_rcd_rd", TIM1, T_RCD_RD),  TIM("t_rcd_wr", TIM1, T_RCD_WR),
    TIM("t_rl", TIM2, T_RL),          TIM("t_wl", TIM2, T_WL),
    TIM("t_wtr", TIM2, T_WTR),        TIM("t_rtp", TIM2, T_RTP),
    TIM("t_wr", TIM3, T_WR),          TIM("t_rtrs", TIM3, T_RTRS),
    TIM("t_rrefd", TIM3, T_RREFD),    TIM("t_mrd", TIM3, T_MRD),
    TIM("t_xp", TIM4, T_XP),          TIM("t_rfc_pb", TIM5, T_RFC_PB),
    TIM("t_rfc_ab", TIM5, T_RFC_AB),  TIM("t_rfm_pb", TIM6, T_RFM_PB),
    TIM("t_xs", TIM6, T_XS),          TIM("t_refi_pb", TIM7, T_REFI_PB),
    TIM("t_refi", TIM7, T_REFI),
    TIM("dfi_t_rddata_en", TIM4, T_RDDATA_EN),
    TIM("dfi_t_wrdata", TIM4, T_WRDATA),
    TIM("dfi_t_rdlat_max", TIM4, T_RDLAT_MAX),
};

int lbn_cfg_field_count(void) { return (int)(sizeof(cfg_fields) / sizeof(cfg_fields[0])); }

int lbn_tim_field_count(void) { return (int)(sizeof(tim_fields) / sizeof(tim_fields[0])); }

static void field_out(const field_info_t *field, const char **name, int *offset, int *shift,
                      int *mask) {
  *name = field->name;
  *offset = (int)field->offset;
  *shift = (int)field->shift;
  *mask = (int)field->mask;
}

void lbn_cfg_field(int index, const char **name, int *offset, int *shift, int *mask) {
  field_out(&cfg_fields[index], name, offset, shift, mask);
}

void lbn_tim_field(int index, const char **name, int *offset, int *shift, int *mask) {
  field_out(&tim_fields[index], name, offset, shift, mask);
}

/* addresses used by the testbench */
int lbn_addr_tset(int set, int reg) { return (int)(LBN_TSET(set) + reg); }
int lbn_addr_chn(int channel, int reg) { return (int)(LBN_CHN(channel) + reg); }

/* named constants used by the directed tests */
typedef struct {
  const char *name;
  uint32_t value;
} const_info_t;

#define CONST(x) {#x, x}

static const const_info_t consts[] = {
    CONST(LBN_ID),
    CONST(LBN_SR_IDLE),
    CONST(LBN_SCRUB_CTRL),
    CONST(LBN_DFI_CTRL),
    CONST(LBN_FILL_ROWS),
    CONST(LBN_QOS_CTRL),
    CONST(LBN_TSET_CTRL),
    CONST(LBN_TSET_STATUS),
    CONST(LBN_PSTATE_REQ),
    CONST(LBN_PSTATE_STATUS),
    CONST(LBN_IRQ_STATUS),
    CONST(LBN_PD_CTRL),
    CONST(LBN_PD_CTRL_RESET),
    CONST(LBN_PD_CTRL_PD_EN_MASK),
    CONST(LBN_PD_CTRL_SR_EN_MASK),
    CONST(LBN_IRQ_ENABLE),
    CONST(LBN_IRQ_ENABLE_RESET),
    CONST(LBN_TSET_A),
    CONST(LBN_TSET_B),
    CONST(LBN_TIM0),
    CONST(LBN_TIM7),
    CONST(LBN_TIM8),
    CONST(LBN_CHN_IRQ_STATUS),
    CONST(LBN_CHN_IRQ_ENABLE),
    CONST(LBN_CHN_ECC_FIRST),
    CONST(LBN_CHN_ECC_LAST),
    CONST(LBN_CHN_ECC_COUNT),
    CONST(LBN_CHN_PROTO_LOG),
    CONST(LBN_CHN_LOG_CTRL),
    CONST(LBN_CHN_CNT_CTRL),
    CONST(LBN_CHN_CNT_ACT),
    CONST(LBN_CHN_CNT_RD_LINE),
    CONST(LBN_CHN_CNT_WR_LINE),
    CONST(LBN_CHN_CNT_RD_BEAT),
    CONST(LBN_CHN_CNT_WR_BEAT),
    CONST(LBN_CHN_CNT_REF),
    CONST(LBN_CHN_CNT_RFM),
    CONST(LBN_CHN_CNT_CYCLE),
    CONST(LBN_CHN_CNT_OCC_LO),
    CONST(LBN_CHN_CNT_OCC_HI),
    CONST(LBN_TSET_CTRL_SELECT_MASK),
    CONST(LBN_TSET_CTRL_APPLY_MASK),
    CONST(LBN_TSET_STATUS_ACTIVE_MASK),
    CONST(LBN_TSET_STATUS_BUSY_MASK),
    CONST(LBN_TSET_STATUS_CLK_READY_MASK),
    CONST(LBN_PSTATE_STATUS_STATE_SHIFT),
    CONST(LBN_PSTATE_STATUS_STATE_MASK),
    CONST(LBN_PSTATE_STATUS_ACK_MASK),
    CONST(LBN_PSTATE_STATUS_TARGET_SHIFT),
    CONST(LBN_PSTATE_STATUS_TARGET_MASK),
    CONST(LBN_IRQ_TSET_DONE_MASK),
    CONST(LBN_IRQ_PSTATE_DONE_MASK),
    CONST(LBN_IRQ_CHANNEL_SHIFT),
    CONST(LBN_IRQ_CHANNEL_MASK),
    CONST(LBN_CHN_IRQ_ECC_SBE_MASK),
    CONST(LBN_CHN_IRQ_ECC_DBE_MASK),
    CONST(LBN_CHN_IRQ_RD_FAULT_MASK),
    CONST(LBN_CHN_IRQ_PROTO_ERR_MASK),
    CONST(LBN_CHN_IRQ_SCRUB_FIX_MASK),
    CONST(LBN_CHN_ECC_ADDR_MASK),
    CONST(LBN_CHN_ECC_DBE_MASK),
    CONST(LBN_CHN_ECC_VALID_MASK),
    CONST(LBN_CHN_ECC_COUNT_SBE_SHIFT),
    CONST(LBN_CHN_ECC_COUNT_DBE_SHIFT),
    CONST(LBN_CHN_PROTO_LOG_TAG_MASK),
    CONST(LBN_CHN_PROTO_LOG_VALID_MASK),
    CONST(LBN_CHN_LOG_CTRL_CLEAR_MASK),
    CONST(LBN_CHN_CNT_CTRL_ENABLE_MASK),
    CONST(LBN_CHN_CNT_CTRL_CLEAR_MASK),
    CONST(LBN_CHN_CNT_OCC_HI_MASK),
    CONST(LBN_CHN_SCRUB_ADDR),
    CONST(LBN_CHN_SCRUB_ADDR_ADDR_MASK),
};

int lbn_const(const char *name, int *value) {
  for (unsigned index = 0; index < sizeof(consts) / sizeof(consts[0]); index++) {
    const char *a = consts[index].name;
    const char *b = name;
    while (*a && *a == *b) {
      a++;
      b++;
    }
    if (*a == *b) {
      *value = (int)consts[index].value;
      return 1;
    }
  }
  return 0;
}

#ifdef __cplusplus
}
#endif
