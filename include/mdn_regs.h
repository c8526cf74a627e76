#ifndef MDN_REGS_H
#define MDN_REGS_H

/* identification and control */
#define MDN_REG_ID                 0x000u
#define MDN_REG_VERSION            0x004u
#define MDN_REG_BUILD              0x008u
#define MDN_REG_INIT_CTRL          0x010u
#define MDN_REG_INIT_STATUS        0x014u
#define MDN_REG_STATUS             0x020u
#define MDN_REG_PWR_STATUS         0x024u
#define MDN_REG_MARK               0x030u
#define MDN_REG_INT_RAW            0x040u
#define MDN_REG_INT_ENABLE         0x044u
#define MDN_REG_INT_STATUS         0x048u

#define MDN_REG_ID_RESET           0x4D444E35u
#define MDN_REG_VERSION_RESET      0x00010000u
#define MDN_REG_BUILD_RESET        0x02482020u
#define MDN_REG_INIT_CTRL_RESET    0x00000000u
#define MDN_REG_INIT_STATUS_RESET  0x00000000u
#define MDN_REG_STATUS_RESET       0x00000000u
#define MDN_REG_PWR_STATUS_RESET   0x00030000u
#define MDN_REG_MARK_RESET         0x00000000u
#define MDN_REG_INT_RAW_RESET      0x00000000u
#define MDN_REG_INT_ENABLE_RESET   0x00000000u
#define MDN_REG_INT_STATUS_RESET   0x00000000u

#define MDN_INIT_CTRL_START        (1u << 0)
#define MDN_INIT_STATE_CONFIG      0u
#define MDN_INIT_STATE_RUNNING     1u
#define MDN_INIT_STATE_DONE        2u
#define MDN_STATUS_FATAL_MASK      0x3u
#define MDN_STATUS_BUSY            (1u << 2)

#define MDN_PWR_POWER_DOWN_SHIFT   0
#define MDN_PWR_SELF_REFRESH_SHIFT 4
#define MDN_PWR_PHY_LP_SHIFT       8
#define MDN_PWR_Q_STATE_SHIFT      12
#define MDN_PWR_Q_STATE_MASK       (0x7u << 12)
#define MDN_PWR_QREQN              (1u << 16)
#define MDN_PWR_QACCEPTN           (1u << 17)
#define MDN_PWR_QDENY              (1u << 18)
#define MDN_PWR_QACTIVE            (1u << 19)

/* failed-device marks, one byte per subchannel and rank */
#define MDN_MARK_SHIFT(s, r)       (8u * (2u * (s) + (r)))
#define MDN_MARK_DEV_MASK          0xFu
#define MDN_MARK_VALID             0x80u

/* interrupt sources */
#define MDN_INT_LOG                (1u << 0)
#define MDN_INT_LOG_OVERFLOW       (1u << 1)
#define MDN_INT_DEV_MARKED         (1u << 2)
#define MDN_INT_FATAL(s)           (1u << (8 + (s)))
#define MDN_INT_WLAST(p)           (1u << (16 + (p)))

/* timing, all static */
#define MDN_REG_TIM_ROW            0x100u
#define MDN_REG_TIM_ACT            0x104u
#define MDN_REG_TIM_CCD            0x108u
#define MDN_REG_TIM_RECOV          0x10Cu
#define MDN_REG_TIM_BUS            0x110u
#define MDN_REG_TIM_PWR            0x114u
#define MDN_REG_TIM_LAT            0x118u
#define MDN_REG_TIM_RFC            0x11Cu
#define MDN_REG_TIM_RFM            0x120u
#define MDN_REG_TIM_LONG           0x124u
#define MDN_REG_TIM_REFI           0x128u

#define MDN_REG_TIM_ROW_RESET      0x1E140A0Au
#define MDN_REG_TIM_ACT_RESET      0x00080203u
#define MDN_REG_TIM_CCD_RESET      0x00020C03u
#define MDN_REG_TIM_RECOV_RESET    0x0D121E05u
#define MDN_REG_TIM_BUS_RESET      0x03030304u
#define MDN_REG_TIM_PWR_RESET      0x03090505u
#define MDN_REG_TIM_LAT_RESET      0x00120A0Au
#define MDN_REG_TIM_RFC_RESET      0x004E00B1u
#define MDN_REG_TIM_RFM_RESET      0x004E00B1u
#define MDN_REG_TIM_LONG_RESET     0x025800B7u
#define MDN_REG_TIM_REFI_RESET     0x02000924u

#define MDN_TIM_TRCD_SHIFT         0
#define MDN_TIM_TRP_SHIFT          8
#define MDN_TIM_TRAS_SHIFT         16
#define MDN_TIM_TRC_SHIFT          24
#define MDN_TIM_TRRD_L_SHIFT       0
#define MDN_TIM_TRRD_S_SHIFT       8
#define MDN_TIM_TFAW_SHIFT         16
#define MDN_TIM_TCCD_L_SHIFT       0
#define MDN_TIM_TCCD_L_WR_SHIFT    8
#define MDN_TIM_TCCD_S_SHIFT       16
#define MDN_TIM_TRTP_SHIFT         0
#define MDN_TIM_TWR_SHIFT          8
#define MDN_TIM_TWTR_L_SHIFT       16
#define MDN_TIM_TWTR_S_SHIFT       24
#define MDN_TIM_TRTW_SHIFT         0
#define MDN_TIM_TRDRD_RANK_SHIFT   8
#define MDN_TIM_TWRWR_RANK_SHIFT   16
#define MDN_TIM_TWRRD_RANK_SHIFT   24
#define MDN_TIM_TXP_SHIFT          0
#define MDN_TIM_TPD_SHIFT          8
#define MDN_TIM_TMRD_SHIFT         16
#define MDN_TIM_TMRW_SHIFT         24
#define MDN_TIM_TWL_SHIFT          0
#define MDN_TIM_TRL_SHIFT          8
#define MDN_TIM_TZQLAT_SHIFT       16
#define MDN_TIM_SHORT_MASK         0xFFu
#define MDN_TIM_TRFC_SHIFT         0
#define MDN_TIM_TRFCSB_SHIFT       16
#define MDN_TIM_TRFM_SHIFT         0
#define MDN_TIM_TRFMSB_SHIFT       16
#define MDN_TIM_TXS_SHIFT          0
#define MDN_TIM_TZQCAL_SHIFT       16
#define MDN_TIM_TREFI_SHIFT        0
#define MDN_TIM_TRD_TIMEOUT_SHIFT  16
#define MDN_TIM_LONG_MASK          0xFFFu

/* address map and capacity, all static */
#define MDN_REG_MAP_BG             0x140u
#define MDN_REG_MAP_BA             0x144u
#define MDN_REG_MAP_COL0           0x148u
#define MDN_REG_MAP_COL1           0x14Cu
#define MDN_REG_MAP_ROW0           0x150u
#define MDN_REG_MAP_ROW1           0x154u
#define MDN_REG_MAP_ROW2           0x158u
#define MDN_REG_MAP_ROW3           0x15Cu
#define MDN_REG_MAP_ROW4           0x160u
#define MDN_REG_MAP_CTRL           0x164u
#define MDN_REG_MAP_CAP            0x168u

#define MDN_REG_MAP_BG_RESET       0x00020100u
#define MDN_REG_MAP_BA_RESET       0x0D0C0403u
#define MDN_REG_MAP_COL0_RESET     0x08070605u
#define MDN_REG_MAP_COL1_RESET     0x000B0A09u
#define MDN_REG_MAP_ROW0_RESET     0x11100F0Eu
#define MDN_REG_MAP_ROW1_RESET     0x15141312u
#define MDN_REG_MAP_ROW2_RESET     0x19181716u
#define MDN_REG_MAP_ROW3_RESET     0x1D1C1B1Au
#define MDN_REG_MAP_ROW4_RESET     0x00003F3Fu
#define MDN_REG_MAP_CTRL_RESET     0x00000001u
#define MDN_REG_MAP_CAP_RESET      0x00000400u

#define MDN_MAP_SEL_SHIFT(i)       (8u * ((i) % 4u))
#define MDN_MAP_SEL_MASK           0x3Fu
#define MDN_MAP_SUBCH_SEL_SHIFT    16
#define MDN_MAP_RANK_SEL_SHIFT     24
#define MDN_MAP_TWO_RANKS          (1u << 0)
#define MDN_MAP_XOR_EN             (1u << 1)
#define MDN_MAP_CAPACITY_MASK      0x7FFFu

/* static modes and init */
#define MDN_REG_ECC_MODE           0x180u
#define MDN_REG_REF_CTRL           0x184u
#define MDN_REG_INIT_CFG           0x188u
#define MDN_REG_INIT_HOLD          0x18Cu
#define MDN_REG_INIT_WAIT          0x190u

#define MDN_REG_ECC_MODE_RESET     0x00000002u
#define MDN_REG_REF_CTRL_RESET     0x00000401u
#define MDN_REG_INIT_CFG_RESET     0x00000100u
#define MDN_REG_INIT_HOLD_RESET    0x0001D4C0u
#define MDN_REG_INIT_WAIT_RESET    0x000927C0u

#define MDN_ECC_MODE_OFF           0u
#define MDN_ECC_MODE_DETECT        1u
#define MDN_ECC_MODE_CORRECT       2u
#define MDN_REF_SB_MODE            (1u << 0)
#define MDN_REF_LIMIT_SHIFT        8
#define MDN_REF_LIMIT_MASK         (0xFu << 8)
#define MDN_INIT_MRW_COUNT_MASK    0x7Fu
#define MDN_INIT_ZQ_EN             (1u << 8)
#define MDN_INIT_DELAY_MASK        0xFFFFFu

/* dynamic scheduling, maintenance and power */
#define MDN_REG_SCHED_PAGE         0x1C0u
#define MDN_REG_SCHED_WM           0x1C4u
#define MDN_REG_SCHED_AGE          0x1C8u
#define MDN_REG_SCHED_QOS          0x1CCu
#define MDN_REG_RH_CTRL            0x1D0u
#define MDN_REG_RH_RAA             0x1D4u
#define MDN_REG_SCRUB_CTRL         0x1D8u
#define MDN_REG_SCRUB_INT          0x1DCu
#define MDN_REG_DEV_THR            0x1E0u
#define MDN_REG_PWR_CTRL           0x1E4u
#define MDN_REG_PWR_SR_IDLE        0x1E8u

#define MDN_REG_SCHED_PAGE_RESET   0x00002002u
#define MDN_REG_SCHED_WM_RESET     0x0008021Eu
#define MDN_REG_SCHED_AGE_RESET    0x00000400u
#define MDN_REG_SCHED_QOS_RESET    0x00000C84u
#define MDN_REG_RH_CTRL_RESET      0x01000002u
#define MDN_REG_RH_RAA_RESET       0x00400140u
#define MDN_REG_SCRUB_CTRL_RESET   0x00000001u
#define MDN_REG_SCRUB_INT_RESET    0x0000BB80u
#define MDN_REG_DEV_THR_RESET      0x00000010u
#define MDN_REG_PWR_CTRL_RESET     0x00400003u
#define MDN_REG_PWR_SR_IDLE_RESET  0x000927C0u

#define MDN_PAGE_OPEN              0u
#define MDN_PAGE_CLOSED            1u
#define MDN_PAGE_TIMEOUT           2u
#define MDN_PAGE_TIMEOUT_SHIFT     8
#define MDN_WM_HIGH_SHIFT          0
#define MDN_WM_LOW_SHIFT           8
#define MDN_WM_BATCH_MIN_SHIFT     16
#define MDN_WM_MASK                0x3Fu
#define MDN_QOS_THR_SHIFT(i)       (4u * (i))
#define MDN_RH_RESP_MASK           0x3u
#define MDN_RH_PROB_SHIFT          16
#define MDN_RH_RAA_THR_SHIFT       0
#define MDN_RH_RAA_DEC_SHIFT       16
#define MDN_RH_RAA_MASK            0x3FFu
#define MDN_SCRUB_EN               (1u << 0)
#define MDN_PWR_PD_EN              (1u << 0)
#define MDN_PWR_SR_EN              (1u << 1)
#define MDN_PWR_PD_IDLE_SHIFT      16

/* device error counters, three words per subchannel and rank */
#define MDN_REG_DEV_CNT(s, r, w)   (0x200u + 0x10u * (2u * (s) + (r)) + 4u * (w))
#define MDN_REG_DEV_CNT_RESET      0x00000000u
#define MDN_DEV_CNT_SHIFT(d)       (8u * ((d) % 4u))
#define MDN_DEV_CNT_WORD(d)        ((d) / 4u)

/* error log */
#define MDN_REG_ERRLOG_HEAD0       0x300u
#define MDN_REG_ERRLOG_HEAD1       0x304u
#define MDN_REG_ERRLOG_HEAD2       0x308u
#define MDN_REG_ERRLOG_POP         0x30Cu
#define MDN_REG_ERRLOG_STATUS      0x310u
#define MDN_REG_ERRLOG_OVF         0x314u
#define MDN_REG_ERRLOG_RESET       0x00000000u

#define MDN_ERRLOG_KIND_MASK       0x3u
#define MDN_ERRLOG_SRC_SHIFT       4
#define MDN_ERRLOG_SUBCH_SHIFT     8
#define MDN_ERRLOG_RANK_SHIFT      12
#define MDN_ERRLOG_DEV_SHIFT       16
#define MDN_ERRLOG_CW_SHIFT        24
#define MDN_ERRLOG_VALID           (1u << 31)
#define MDN_ERRLOG_ROW_MASK        0x3FFFFu
#define MDN_ERRLOG_COL_MASK        0x7Fu
#define MDN_ERRLOG_BANK_SHIFT      8
#define MDN_ERRLOG_BG_SHIFT        12
#define MDN_ERRLOG_SYND_S2_SHIFT   16
#define MDN_ERRLOG_SYND_S1_SHIFT   24
#define MDN_ERRLOG_POP_ONE         (1u << 0)
#define MDN_ERRLOG_DEPTH           8u

/* event counters */
#define MDN_REG_EVT_SUBCH(s, f)    (0x400u + 0x40u * (s) + 4u * (f))
#define MDN_REG_EVT_PORT(p, f)     (0x480u + 0x20u * (p) + 4u * (f))
#define MDN_REG_EVT_RESET          0x00000000u
#define MDN_EVT_RD_CAS             0u
#define MDN_EVT_WR_CAS             1u
#define MDN_EVT_ACT                2u
#define MDN_EVT_PRE                3u
#define MDN_EVT_REFRESH            4u
#define MDN_EVT_RFM                5u
#define MDN_EVT_CORRECTED          6u
#define MDN_EVT_UNCORRECTABLE      7u
#define MDN_EVT_RD_TIMEOUT         8u
#define MDN_EVT_TURNAROUND         9u
#define MDN_EVT_FWD                10u
#define MDN_EVT_MERGE              11u
#define MDN_EVT_RH_DROP            12u
#define MDN_EVT_SUBCH_NUM          13u
#define MDN_EVT_RD_LINE            0u
#define MDN_EVT_WR_LINE            1u
#define MDN_EVT_DECERR             2u
#define MDN_EVT_WLAST_MISMATCH     3u
#define MDN_EVT_PORT_NUM           4u

/* mode-register write list */
#define MDN_REG_MRW_LIST(i)        (0x800u + 4u * (i))
#define MDN_REG_MRW_LIST_RESET     0xC0000000u
#define MDN_MRW_LIST_DEPTH         64u
#define MDN_MRW_KIND_SHIFT         30
#define MDN_MRW_KIND_MRW           0u
#define MDN_MRW_KIND_MPC           1u
#define MDN_MRW_KIND_WAIT          2u
#define MDN_MRW_KIND_END           3u
#define MDN_MRW_PAYLOAD_MASK       0xFFFFu
#define MDN_MRW_ENTRY(kind, payload) \
  (((unsigned)(kind) << MDN_MRW_KIND_SHIFT) | ((unsigned)(payload) & MDN_MRW_PAYLOAD_MASK))

#endif
