#pragma once

#include <cstdint>
#include <utility>
#include <vector>

#include "lbn_regs.h"
#include "lbn_types.h"

// Frequency-switch registers. Each block stands aside once the register
// header defines its first name.
#ifndef LBN_FREQ_CTRL
#define LBN_FREQ_CTRL                        0x0048u
#define LBN_FREQ_CTRL_RESET                  0x10000100u
#define LBN_FREQ_CTRL_ACCEPT_MAX_SHIFT       0
#define LBN_FREQ_CTRL_ACCEPT_MAX_MASK        0x0000FFFFu
#define LBN_FREQ_CTRL_LOCK_MAX_SHIFT         16
#define LBN_FREQ_CTRL_LOCK_MAX_MASK          0xFFFF0000u
#endif

#ifndef LBN_TIM8
#define LBN_TIM8                             0x20u
#define LBN_TIM8_RESET                       0x00000000u
#define LBN_TIM8_FREQ_SHIFT                  0
#define LBN_TIM8_FREQ_MASK                   0x0000001Fu
#endif

#ifndef LBN_TSET_STATUS_SWITCH_MASK
#define LBN_TSET_STATUS_SWITCH_SHIFT         9
#define LBN_TSET_STATUS_SWITCH_MASK          0x00000200u
#define LBN_TSET_STATUS_REFUSED_SHIFT        16
#define LBN_TSET_STATUS_REFUSED_MASK         0x00010000u
#define LBN_TSET_STATUS_LOCK_LATE_SHIFT      17
#define LBN_TSET_STATUS_LOCK_LATE_MASK       0x00020000u
#define LBN_TSET_STATUS_CLK_READY_SHIFT      20
#define LBN_TSET_STATUS_CLK_READY_MASK       0x00100000u
#define LBN_TSET_STATUS_CLK_FREQ_SHIFT       24
#define LBN_TSET_STATUS_CLK_FREQ_MASK        0x1F000000u
#define LBN_TSET_STATUS_CLK_REQ_SHIFT        29
#define LBN_TSET_STATUS_CLK_REQ_MASK         0x20000000u
#define LBN_TSET_STATUS_CLK_ACK_SHIFT        30
#define LBN_TSET_STATUS_CLK_ACK_MASK         0x40000000u
#endif

#ifndef LBN_IRQ_TSET_REFUSED_MASK
#define LBN_IRQ_TSET_REFUSED_SHIFT           2
#define LBN_IRQ_TSET_REFUSED_MASK            0x00000004u
#define LBN_IRQ_TSET_LOCK_LATE_SHIFT         3
#define LBN_IRQ_TSET_LOCK_LATE_MASK          0x00000008u
#endif

namespace lbn::regmap {

inline uint32_t field(uint32_t value, unsigned shift, uint32_t mask) { return (value << shift) & mask; }

#define LBN_FIELD(value, name) field(static_cast<uint32_t>(value), name##_SHIFT, name##_MASK)

// group control registers holding a controller setting, as address and value
inline std::vector<std::pair<uint32_t, uint32_t>> ctrl_writes(const CtrlCfg& c) {
  return {
      {LBN_REF_CTRL, LBN_FIELD(c.ref_en, LBN_REF_CTRL_REF_EN) | LBN_FIELD(c.ref_pb_en, LBN_REF_CTRL_REF_PB_EN) |
                         LBN_FIELD(c.ref_postpone_max, LBN_REF_CTRL_POSTPONE_MAX) |
                         LBN_FIELD(c.ref_pullin_max, LBN_REF_CTRL_PULLIN_MAX) |
                         LBN_FIELD(c.ref_early_debt, LBN_REF_CTRL_EARLY_DEBT)},
      {LBN_RFM_CTRL, LBN_FIELD(c.rfm_en, LBN_RFM_CTRL_RFM_EN) | LBN_FIELD(c.rfm_threshold, LBN_RFM_CTRL_THRESHOLD) |
                         LBN_FIELD(c.rfm_ref_decrement, LBN_RFM_CTRL_REF_DECREMENT)},
      {LBN_SCHED_CTRL, LBN_FIELD(c.page_idle_close, LBN_SCHED_CTRL_PAGE_IDLE_CLOSE) |
                           LBN_FIELD(c.streak_max, LBN_SCHED_CTRL_STREAK_MAX) |
                           LBN_FIELD(c.drain_max, LBN_SCHED_CTRL_DRAIN_MAX) |
                           LBN_FIELD(c.turn_max, LBN_SCHED_CTRL_TURN_MAX)},
      {LBN_WQ_CTRL, LBN_FIELD(c.wq_high_mark, LBN_WQ_CTRL_HIGH_MARK) | LBN_FIELD(c.wq_low_mark, LBN_WQ_CTRL_LOW_MARK) |
                        LBN_FIELD(c.wq_age_max, LBN_WQ_CTRL_AGE_MAX)},
      {LBN_PD_CTRL, LBN_FIELD(c.pd_en, LBN_PD_CTRL_PD_EN) | LBN_FIELD(c.sr_en, LBN_PD_CTRL_SR_EN) |
                        LBN_FIELD(c.pd_idle, LBN_PD_CTRL_PD_IDLE)},
      {LBN_SR_IDLE, LBN_FIELD(c.sr_idle, LBN_SR_IDLE_SR_IDLE)},
      {LBN_SCRUB_CTRL, LBN_FIELD(c.scrub_en, LBN_SCRUB_CTRL_SCRUB_EN) |
                           LBN_FIELD(c.scrub_interval, LBN_SCRUB_CTRL_INTERVAL)},
      {LBN_DFI_CTRL, LBN_FIELD(c.rd_timeout, LBN_DFI_CTRL_RD_TIMEOUT)},
      {LBN_QOS_CTRL, LBN_FIELD(c.qos_en, LBN_QOS_CTRL_PRIO_EN) | LBN_FIELD(c.qos_run_max, LBN_QOS_CTRL_RUN_MAX)},
  };
}

// the eight registers of one timing set
inline std::vector<std::pair<uint32_t, uint32_t>> timing_writes(unsigned set, const Timing& t) {
  uint32_t base = LBN_TSET(set);
  return {
      {base + LBN_TIM0, LBN_FIELD(t.t_rc, LBN_TIM0_T_RC) | LBN_FIELD(t.t_ras, LBN_TIM0_T_RAS) |
                            LBN_FIELD(t.t_rp, LBN_TIM0_T_RP) | LBN_FIELD(t.t_rrd, LBN_TIM0_T_RRD)},
      {base + LBN_TIM1, LBN_FIELD(t.t_faw, LBN_TIM1_T_FAW) | LBN_FIELD(t.t_ccd, LBN_TIM1_T_CCD) |
                            LBN_FIELD(t.t_rcd_rd, LBN_TIM1_T_RCD_RD) | LBN_FIELD(t.t_rcd_wr, LBN_TIM1_T_RCD_WR)},
      {base + LBN_TIM2, LBN_FIELD(t.t_rl, LBN_TIM2_T_RL) | LBN_FIELD(t.t_wl, LBN_TIM2_T_WL) |
                            LBN_FIELD(t.t_wtr, LBN_TIM2_T_WTR) | LBN_FIELD(t.t_rtp, LBN_TIM2_T_RTP)},
      {base + LBN_TIM3, LBN_FIELD(t.t_wr, LBN_TIM3_T_WR) | LBN_FIELD(t.t_rtrs, LBN_TIM3_T_RTRS) |
                            LBN_FIELD(t.t_rrefd, LBN_TIM3_T_RREFD) | LBN_FIELD(t.t_mrd, LBN_TIM3_T_MRD)},
      {base + LBN_TIM4, LBN_FIELD(t.t_xp, LBN_TIM4_T_XP) | LBN_FIELD(t.dfi_t_rddata_en, LBN_TIM4_T_RDDATA_EN) |
                            LBN_FIELD(t.dfi_t_wrdata, LBN_TIM4_T_WRDATA) |
                            LBN_FIELD(t.dfi_t_rdlat_max, LBN_TIM4_T_RDLAT_MAX)},
      {base + LBN_TIM5, LBN_FIELD(t.t_rfc_pb, LBN_TIM5_T_RFC_PB) | LBN_FIELD(t.t_rfc_ab, LBN_TIM5_T_RFC_AB)},
      {base + LBN_TIM6, LBN_FIELD(t.t_rfm_pb, LBN_TIM6_T_RFM_PB) | LBN_FIELD(t.t_xs, LBN_TIM6_T_XS)},
      {base + LBN_TIM7, LBN_FIELD(t.t_refi_pb, LBN_TIM7_T_REFI_PB) | LBN_FIELD(t.t_refi, LBN_TIM7_T_REFI)},
  };
}

// frequency code of one timing set
inline std::pair<uint32_t, uint32_t> freq_write(unsigned set, unsigned code) {
  return {LBN_TSET(set) + LBN_TIM8, LBN_FIELD(code, LBN_TIM8_FREQ)};
}

inline uint32_t freq_ctrl_value(unsigned accept_max, unsigned lock_max) {
  return LBN_FIELD(accept_max, LBN_FREQ_CTRL_ACCEPT_MAX) | LBN_FIELD(lock_max, LBN_FREQ_CTRL_LOCK_MAX);
}

#undef LBN_FIELD

}  // namespace lbn::regmap
