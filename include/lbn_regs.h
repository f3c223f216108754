#ifndef LBN_REGS_H
#define LBN_REGS_H

/* Leoben-MC channel group registers, 32-bit, on a 16-bit APB byte address. */

#define LBN_NUM_CHANNELS 8u

/* group registers */
#define LBN_ID                  0x0000u
#define LBN_REF_CTRL            0x0010u
#define LBN_RFM_CTRL            0x0014u
#define LBN_SCHED_CTRL          0x0018u
#define LBN_WQ_CTRL             0x001Cu
#define LBN_PD_CTRL             0x0020u
#define LBN_SR_IDLE             0x0024u
#define LBN_SCRUB_CTRL          0x0028u
#define LBN_DFI_CTRL            0x002Cu
#define LBN_FILL_ROWS           0x0030u
#define LBN_QOS_CTRL            0x0034u
#define LBN_TSET_CTRL           0x0040u
#define LBN_TSET_STATUS         0x0044u
#define LBN_FREQ_CTRL           0x0048u
#define LBN_PSTATE_REQ          0x0050u
#define LBN_PSTATE_STATUS       0x0054u
#define LBN_IRQ_STATUS          0x0060u
#define LBN_IRQ_ENABLE          0x0064u
#define LBN_TSET_A              0x0080u
#define LBN_TSET_B              0x00C0u

/* timing-set registers, offsets from LBN_TSET_A or LBN_TSET_B */
#define LBN_TSET(set)           (LBN_TSET_A + (set) * 0x40u)
#define LBN_TIM0                0x00u
#define LBN_TIM1                0x04u
#define LBN_TIM2                0x08u
#define LBN_TIM3                0x0Cu
#define LBN_TIM4                0x10u
#define LBN_TIM5                0x14u
#define LBN_TIM6                0x18u
#define LBN_TIM7                0x1Cu
#define LBN_TIM8                0x20u

/* channel register windows */
#define LBN_CHN(n)              (0x1000u + (n) * 0x100u)
#define LBN_CHN_IRQ_STATUS      0x00u
#define LBN_CHN_IRQ_ENABLE      0x04u
#define LBN_CHN_ECC_FIRST       0x08u
#define LBN_CHN_ECC_LAST        0x0Cu
#define LBN_CHN_ECC_COUNT       0x10u
#define LBN_CHN_PROTO_LOG       0x14u
#define LBN_CHN_LOG_CTRL        0x18u
#define LBN_CHN_SCRUB_ADDR      0x1Cu
#define LBN_CHN_CNT_CTRL        0x20u
#define LBN_CHN_CNT_ACT         0x24u
#define LBN_CHN_CNT_RD_LINE     0x28u
#define LBN_CHN_CNT_WR_LINE     0x2Cu
#define LBN_CHN_CNT_RD_BEAT     0x30u
#define LBN_CHN_CNT_WR_BEAT     0x34u
#define LBN_CHN_CNT_REF         0x38u
#define LBN_CHN_CNT_RFM         0x3Cu
#define LBN_CHN_CNT_CYCLE       0x40u
#define LBN_CHN_CNT_OCC_LO      0x48u
#define LBN_CHN_CNT_OCC_HI      0x4Cu

/* reset values, default build with every option */
#define LBN_ID_RESET            0x0001080Fu
#define LBN_REF_CTRL_RESET      0x00002883u
#define LBN_RFM_CTRL_RESET      0x00506001u
#define LBN_SCHED_CTRL_RESET    0x08100410u
#define LBN_WQ_CTRL_RESET       0x02000818u
#define LBN_PD_CTRL_RESET       0x00400001u
#define LBN_SR_IDLE_RESET       0x00002000u
#define LBN_SCRUB_CTRL_RESET    0x10000000u
#define LBN_DFI_CTRL_RESET      0x40000000u
#define LBN_FILL_ROWS_RESET     0x00010000u
#define LBN_QOS_CTRL_RESET      0x00000401u
#define LBN_TSET_CTRL_RESET     0x00000000u
#define LBN_TSET_STATUS_RESET   0x00000000u
#define LBN_FREQ_CTRL_RESET     0x10000100u
#define LBN_PSTATE_REQ_RESET    0x00000000u
#define LBN_PSTATE_STATUS_RESET 0x00000100u
#define LBN_IRQ_STATUS_RESET    0x00000000u
#define LBN_IRQ_ENABLE_RESET    0x0000FF0Cu
#define LBN_TIM0_RESET          0x020F1B29u
#define LBN_TIM1_RESET          0x060F010Fu
#define LBN_TIM2_RESET          0x0403090Fu
#define LBN_TIM3_RESET          0x09080112u
#define LBN_TIM4_RESET          0x10040707u
#define LBN_TIM5_RESET          0x015600FCu
#define LBN_TIM6_RESET          0x015F00B4u
#define LBN_TIM7_RESET          0x0DB601B6u
#define LBN_TIM8_RESET          0x00000000u
#define LBN_CHN_IRQ_STATUS_RESET    0x00000000u
#define LBN_CHN_IRQ_ENABLE_RESET    0x00000000u
#define LBN_CHN_ECC_FIRST_RESET     0x00000000u
#define LBN_CHN_ECC_LAST_RESET      0x00000000u
#define LBN_CHN_ECC_COUNT_RESET     0x00000000u
#define LBN_CHN_PROTO_LOG_RESET     0x00000000u
#define LBN_CHN_LOG_CTRL_RESET      0x00000000u
#define LBN_CHN_SCRUB_ADDR_RESET    0x00000000u
#define LBN_CHN_CNT_CTRL_RESET      0x00000001u

/* ID */
#define LBN_ID_ECC_EN_SHIFT          0
#define LBN_ID_ECC_EN_MASK           0x00000001u
#define LBN_ID_GUARD_EN_SHIFT        1
#define LBN_ID_GUARD_EN_MASK         0x00000002u
#define LBN_ID_RFM_EN_SHIFT          2
#define LBN_ID_RFM_EN_MASK           0x00000004u
#define LBN_ID_COUNTERS_EN_SHIFT     3
#define LBN_ID_COUNTERS_EN_MASK      0x00000008u
#define LBN_ID_CHANNELS_SHIFT        8
#define LBN_ID_CHANNELS_MASK         0x00000F00u
#define LBN_ID_VERSION_SHIFT         16
#define LBN_ID_VERSION_MASK          0xFFFF0000u

/* REF_CTRL */
#define LBN_REF_CTRL_REF_EN_SHIFT            0
#define LBN_REF_CTRL_REF_EN_MASK             0x00000001u
#define LBN_REF_CTRL_REF_PB_EN_SHIFT         1
#define LBN_REF_CTRL_REF_PB_EN_MASK          0x00000002u
#define LBN_REF_CTRL_POSTPONE_MAX_SHIFT      4
#define LBN_REF_CTRL_POSTPONE_MAX_MASK       0x000000F0u
#define LBN_REF_CTRL_PULLIN_MAX_SHIFT        8
#define LBN_REF_CTRL_PULLIN_MAX_MASK         0x00000F00u
#define LBN_REF_CTRL_EARLY_DEBT_SHIFT        12
#define LBN_REF_CTRL_EARLY_DEBT_MASK         0x0000F000u

/* RFM_CTRL */
#define LBN_RFM_CTRL_RFM_EN_SHIFT            0
#define LBN_RFM_CTRL_RFM_EN_MASK             0x00000001u
#define LBN_RFM_CTRL_THRESHOLD_SHIFT         8
#define LBN_RFM_CTRL_THRESHOLD_MASK          0x0000FF00u
#define LBN_RFM_CTRL_REF_DECREMENT_SHIFT     16
#define LBN_RFM_CTRL_REF_DECREMENT_MASK      0x00FF0000u

/* SCHED_CTRL */
#define LBN_SCHED_CTRL_PAGE_IDLE_CLOSE_SHIFT 0
#define LBN_SCHED_CTRL_PAGE_IDLE_CLOSE_MASK  0x000000FFu
#define LBN_SCHED_CTRL_STREAK_MAX_SHIFT      8
#define LBN_SCHED_CTRL_STREAK_MAX_MASK       0x00000F00u
#define LBN_SCHED_CTRL_DRAIN_MAX_SHIFT       16
#define LBN_SCHED_CTRL_DRAIN_MAX_MASK        0x003F0000u
#define LBN_SCHED_CTRL_TURN_MAX_SHIFT        24
#define LBN_SCHED_CTRL_TURN_MAX_MASK         0x1F000000u

/* WQ_CTRL */
#define LBN_WQ_CTRL_HIGH_MARK_SHIFT          0
#define LBN_WQ_CTRL_HIGH_MARK_MASK           0x0000003Fu
#define LBN_WQ_CTRL_LOW_MARK_SHIFT           8
#define LBN_WQ_CTRL_LOW_MARK_MASK            0x00003F00u
#define LBN_WQ_CTRL_AGE_MAX_SHIFT            16
#define LBN_WQ_CTRL_AGE_MAX_MASK             0x03FF0000u

/* PD_CTRL */
#define LBN_PD_CTRL_PD_EN_SHIFT              0
#define LBN_PD_CTRL_PD_EN_MASK               0x00000001u
#define LBN_PD_CTRL_SR_EN_SHIFT              1
#define LBN_PD_CTRL_SR_EN_MASK               0x00000002u
#define LBN_PD_CTRL_PD_IDLE_SHIFT            16
#define LBN_PD_CTRL_PD_IDLE_MASK             0x03FF0000u

/* SR_IDLE */
#define LBN_SR_IDLE_SR_IDLE_SHIFT            0
#define LBN_SR_IDLE_SR_IDLE_MASK             0x0000FFFFu

/* SCRUB_CTRL */
#define LBN_SCRUB_CTRL_SCRUB_EN_SHIFT        0
#define LBN_SCRUB_CTRL_SCRUB_EN_MASK         0x00000001u
#define LBN_SCRUB_CTRL_INTERVAL_SHIFT        16
#define LBN_SCRUB_CTRL_INTERVAL_MASK         0xFFFF0000u

/* DFI_CTRL */
#define LBN_DFI_CTRL_RD_TIMEOUT_SHIFT        24
#define LBN_DFI_CTRL_RD_TIMEOUT_MASK         0xFF000000u

/* FILL_ROWS */
#define LBN_FILL_ROWS_ROWS_SHIFT             0
#define LBN_FILL_ROWS_ROWS_MASK              0x0001FFFFu

/* QOS_CTRL */
#define LBN_QOS_CTRL_PRIO_EN_SHIFT           0
#define LBN_QOS_CTRL_PRIO_EN_MASK            0x00000001u
#define LBN_QOS_CTRL_RUN_MAX_SHIFT           8
#define LBN_QOS_CTRL_RUN_MAX_MASK            0x00000F00u

/* TSET_CTRL, TSET_STATUS, FREQ_CTRL */
#define LBN_TSET_CTRL_SELECT_SHIFT           0
#define LBN_TSET_CTRL_SELECT_MASK            0x00000001u
#define LBN_TSET_CTRL_APPLY_SHIFT            8
#define LBN_TSET_CTRL_APPLY_MASK             0x00000100u
#define LBN_TSET_STATUS_ACTIVE_SHIFT         0
#define LBN_TSET_STATUS_ACTIVE_MASK          0x00000001u
#define LBN_TSET_STATUS_BUSY_SHIFT           8
#define LBN_TSET_STATUS_BUSY_MASK            0x00000100u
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
#define LBN_FREQ_CTRL_ACCEPT_MAX_SHIFT       0
#define LBN_FREQ_CTRL_ACCEPT_MAX_MASK        0x0000FFFFu
#define LBN_FREQ_CTRL_LOCK_MAX_SHIFT         16
#define LBN_FREQ_CTRL_LOCK_MAX_MASK          0xFFFF0000u

/* TIM0 to TIM8 */
#define LBN_TIM0_T_RC_SHIFT          0
#define LBN_TIM0_T_RC_MASK           0x000000FFu
#define LBN_TIM0_T_RAS_SHIFT         8
#define LBN_TIM0_T_RAS_MASK          0x0000FF00u
#define LBN_TIM0_T_RP_SHIFT          16
#define LBN_TIM0_T_RP_MASK           0x00FF0000u
#define LBN_TIM0_T_RRD_SHIFT         24
#define LBN_TIM0_T_RRD_MASK          0xFF000000u
#define LBN_TIM1_T_FAW_SHIFT         0
#define LBN_TIM1_T_FAW_MASK          0x000000FFu
#define LBN_TIM1_T_CCD_SHIFT         8
#define LBN_TIM1_T_CCD_MASK          0x0000FF00u
#define LBN_TIM1_T_RCD_RD_SHIFT      16
#define LBN_TIM1_T_RCD_RD_MASK       0x00FF0000u
#define LBN_TIM1_T_RCD_WR_SHIFT      24
#define LBN_TIM1_T_RCD_WR_MASK       0xFF000000u
#define LBN_TIM2_T_RL_SHIFT          0
#define LBN_TIM2_T_RL_MASK           0x000000FFu
#define LBN_TIM2_T_WL_SHIFT          8
#define LBN_TIM2_T_WL_MASK           0x0000FF00u
#define LBN_TIM2_T_WTR_SHIFT         16
#define LBN_TIM2_T_WTR_MASK          0x00FF0000u
#define LBN_TIM2_T_RTP_SHIFT         24
#define LBN_TIM2_T_RTP_MASK          0xFF000000u
#define LBN_TIM3_T_WR_SHIFT          0
#define LBN_TIM3_T_WR_MASK           0x000000FFu
#define LBN_TIM3_T_RTRS_SHIFT        8
#define LBN_TIM3_T_RTRS_MASK         0x0000FF00u
#define LBN_TIM3_T_RREFD_SHIFT       16
#define LBN_TIM3_T_RREFD_MASK        0x00FF0000u
#define LBN_TIM3_T_MRD_SHIFT         24
#define LBN_TIM3_T_MRD_MASK          0xFF000000u
#define LBN_TIM4_T_XP_SHIFT          0
#define LBN_TIM4_T_XP_MASK           0x000000FFu
#define LBN_TIM4_T_RDDATA_EN_SHIFT   8
#define LBN_TIM4_T_RDDATA_EN_MASK    0x00001F00u
#define LBN_TIM4_T_WRDATA_SHIFT      16
#define LBN_TIM4_T_WRDATA_MASK       0x001F0000u
#define LBN_TIM4_T_RDLAT_MAX_SHIFT   24
#define LBN_TIM4_T_RDLAT_MAX_MASK    0x1F000000u
#define LBN_TIM5_T_RFC_PB_SHIFT      0
#define LBN_TIM5_T_RFC_PB_MASK       0x000003FFu
#define LBN_TIM5_T_RFC_AB_SHIFT      16
#define LBN_TIM5_T_RFC_AB_MASK       0x03FF0000u
#define LBN_TIM6_T_RFM_PB_SHIFT      0
#define LBN_TIM6_T_RFM_PB_MASK       0x000003FFu
#define LBN_TIM6_T_XS_SHIFT          16
#define LBN_TIM6_T_XS_MASK           0x03FF0000u
#define LBN_TIM7_T_REFI_PB_SHIFT     0
#define LBN_TIM7_T_REFI_PB_MASK      0x00000FFFu
#define LBN_TIM7_T_REFI_SHIFT        16
#define LBN_TIM7_T_REFI_MASK         0x0FFF0000u
#define LBN_TIM8_FREQ_SHIFT          0
#define LBN_TIM8_FREQ_MASK           0x0000001Fu

/* PSTATE_REQ, PSTATE_STATUS; states: 0 active, 1 power-down, 2 self-refresh */
#define LBN_PSTATE_ACTIVE            0u
#define LBN_PSTATE_POWER_DOWN        1u
#define LBN_PSTATE_SELF_REF          2u
#define LBN_PSTATE_REQ_STATE_SHIFT       0
#define LBN_PSTATE_REQ_STATE_MASK        0x00000003u
#define LBN_PSTATE_STATUS_STATE_SHIFT    0
#define LBN_PSTATE_STATUS_STATE_MASK     0x00000003u
#define LBN_PSTATE_STATUS_ACK_SHIFT      8
#define LBN_PSTATE_STATUS_ACK_MASK       0x00000100u
#define LBN_PSTATE_STATUS_TARGET_SHIFT   16
#define LBN_PSTATE_STATUS_TARGET_MASK    0x00030000u

/* IRQ_STATUS, IRQ_ENABLE */
#define LBN_IRQ_TSET_DONE_SHIFT      0
#define LBN_IRQ_TSET_DONE_MASK       0x00000001u
#define LBN_IRQ_PSTATE_DONE_SHIFT    1
#define LBN_IRQ_PSTATE_DONE_MASK     0x00000002u
#define LBN_IRQ_TSET_REFUSED_SHIFT   2
#define LBN_IRQ_TSET_REFUSED_MASK    0x00000004u
#define LBN_IRQ_TSET_LOCK_LATE_SHIFT 3
#define LBN_IRQ_TSET_LOCK_LATE_MASK  0x00000008u
#define LBN_IRQ_CHANNEL_SHIFT        8
#define LBN_IRQ_CHANNEL_MASK         0x0000FF00u

/* CHN_IRQ_STATUS, CHN_IRQ_ENABLE */
#define LBN_CHN_IRQ_ECC_SBE_SHIFT    0
#define LBN_CHN_IRQ_ECC_SBE_MASK     0x00000001u
#define LBN_CHN_IRQ_ECC_DBE_SHIFT    1
#define LBN_CHN_IRQ_ECC_DBE_MASK     0x00000002u
#define LBN_CHN_IRQ_RD_FAULT_SHIFT   2
#define LBN_CHN_IRQ_RD_FAULT_MASK    0x00000004u
#define LBN_CHN_IRQ_PROTO_ERR_SHIFT  3
#define LBN_CHN_IRQ_PROTO_ERR_MASK   0x00000008u
#define LBN_CHN_IRQ_SCRUB_FIX_SHIFT  4
#define LBN_CHN_IRQ_SCRUB_FIX_MASK   0x00000010u

/* CHN_ECC_FIRST, CHN_ECC_LAST */
#define LBN_CHN_ECC_ADDR_SHIFT       0
#define LBN_CHN_ECC_ADDR_MASK        0x001FFFFFu
#define LBN_CHN_ECC_DBE_SHIFT        30
#define LBN_CHN_ECC_DBE_MASK         0x40000000u
#define LBN_CHN_ECC_VALID_SHIFT      31
#define LBN_CHN_ECC_VALID_MASK       0x80000000u

/* CHN_ECC_COUNT */
#define LBN_CHN_ECC_COUNT_SBE_SHIFT  0
#define LBN_CHN_ECC_COUNT_SBE_MASK   0x0000FFFFu
#define LBN_CHN_ECC_COUNT_DBE_SHIFT  16
#define LBN_CHN_ECC_COUNT_DBE_MASK   0xFFFF0000u

/* CHN_PROTO_LOG */
#define LBN_CHN_PROTO_LOG_TAG_SHIFT      0
#define LBN_CHN_PROTO_LOG_TAG_MASK       0x0000003Fu
#define LBN_CHN_PROTO_LOG_VALID_SHIFT    31
#define LBN_CHN_PROTO_LOG_VALID_MASK     0x80000000u

/* CHN_LOG_CTRL */
#define LBN_CHN_LOG_CTRL_CLEAR_SHIFT     0
#define LBN_CHN_LOG_CTRL_CLEAR_MASK      0x00000001u

/* CHN_CNT_CTRL */
#define LBN_CHN_CNT_CTRL_ENABLE_SHIFT    0
#define LBN_CHN_CNT_CTRL_ENABLE_MASK     0x00000001u
#define LBN_CHN_CNT_CTRL_CLEAR_SHIFT     1
#define LBN_CHN_CNT_CTRL_CLEAR_MASK      0x00000002u

/* CHN_SCRUB_ADDR, next patrol line address: row 20:5, bank 4:2, column 1:0 */
#define LBN_CHN_SCRUB_ADDR_ADDR_SHIFT    0
#define LBN_CHN_SCRUB_ADDR_ADDR_MASK     0x001FFFFFu

/* counter widths: CHN_CNT_CYCLE and the event counters 32 bits, CHN_CNT_OCC 38 bits,
   whose bits 37:32 are CHN_CNT_OCC_HI bits 5:0 */
#define LBN_CHN_CNT_OCC_HI_MASK          0x0000003Fu

#endif
