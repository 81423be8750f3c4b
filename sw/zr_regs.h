/* Zaratite-DSP register map */
#ifndef ZR_REGS_H
#define ZR_REGS_H

/* Identification and configuration */
#define ZR_ID 0x000u
#define ZR_ID_VALUE 0x5A520100u
#define ZR_CONFIG 0x004u
#define ZR_CONFIG_LANES_SHIFT 0
#define ZR_CONFIG_LANES_MASK 0x000000FFu
#define ZR_CONFIG_UPD_LANES_SHIFT 8
#define ZR_CONFIG_UPD_LANES_MASK 0x0000FF00u

/* Commands */
#define ZR_CMD 0x010u
#define ZR_CMD_REACQ 0x00000001u
#define ZR_CMD_SNAP 0x00000002u
#define ZR_CMD_CNT_CLR 0x00000004u

/* Commit control and index */
#define ZR_CMT_CTRL 0x014u
#define ZR_CMT_CTRL_ARM 0x00000001u
#define ZR_CMT_CTRL_CANCEL 0x00000002u
#define ZR_CMT_CTRL_PRE 0x00000004u
#define ZR_CMT_CTRL_NEXT 0x00000008u
#define ZR_CMT_IDX_LO 0x018u
#define ZR_CMT_IDX_HI 0x01Cu

/* Status and input index */
#define ZR_STATUS 0x020u
#define ZR_STATUS_ARMED 0x00000001u
#define ZR_STATUS_MARKED 0x00000002u
#define ZR_STATUS_LOCKED 0x00000004u
#define ZR_STATUS_DONE 0x00000008u
#define ZR_STATUS_ARM_REFUSED 0x00000010u
#define ZR_STATUS_CANCEL_REFUSED 0x00000020u
#define ZR_STATUS_PRE 0x00000040u
#define ZR_STATUS_RDE 0x00000100u
#define ZR_STATUS_EQ_LOCK 0x00000200u
#define ZR_STATUS_CAR_LOCK 0x00000400u
#define ZR_STATUS_TIM_LOCK 0x00000800u
#define ZR_STATUS_LOS 0x00001000u
#define ZR_STATUS_SING_HOLD 0x00002000u
#define ZR_STATUS_RESET 0x00002000u
#define ZR_INDEX_LO 0x024u
#define ZR_INDEX_HI 0x028u

/* Interrupt */
#define ZR_INT_STATUS 0x030u
#define ZR_INT_ENABLE 0x034u
#define ZR_INT_CMT_DONE 0x00000001u
#define ZR_INT_CMT_FAIL 0x00000002u
#define ZR_INT_TAP_SAT 0x00000004u
#define ZR_INT_TR_SAT 0x00000008u
#define ZR_INT_SLIP 0x00000010u
#define ZR_INT_FE_SAT 0x00002000u
#define ZR_INT_LOCK 0x00000020u
#define ZR_INT_UNLOCK 0x00000040u
#define ZR_INT_LOS 0x00000080u
#define ZR_INT_LOS_END 0x00000100u
#define ZR_INT_SING 0x00000200u
#define ZR_INT_SNR 0x00000400u
#define ZR_INT_ALL 0x000027FFu

/* Shadowed settings */
#define ZR_MODE 0x100u
#define ZR_MODE_FMT_SHIFT 0
#define ZR_MODE_FMT_MASK 0x00000001u
#define ZR_MODE_RESET 0x00000001u

#define ZR_FE_CTRL 0x110u
#define ZR_FE_CTRL_DC_EN_SHIFT 0
#define ZR_FE_CTRL_DC_EN_MASK 0x00000001u
#define ZR_FE_CTRL_DC_SHIFT_SHIFT 8
#define ZR_FE_CTRL_DC_SHIFT_MASK 0x00000F00u
#define ZR_FE_CTRL_GS_EN_SHIFT 1
#define ZR_FE_CTRL_GS_EN_MASK 0x00000002u
#define ZR_FE_CTRL_GS_FRZ_SHIFT 2
#define ZR_FE_CTRL_GS_FRZ_MASK 0x00000004u
#define ZR_FE_CTRL_GS_BLK_SHIFT 12
#define ZR_FE_CTRL_GS_BLK_MASK 0x0000F000u
#define ZR_FE_CTRL_GS_STEP_SHIFT 16
#define ZR_FE_CTRL_GS_STEP_MASK 0x000F0000u
#define ZR_FE_CTRL_GS_PWR_SHIFT 20
#define ZR_FE_CTRL_GS_PWR_MASK 0xFFF00000u
#define ZR_FE_CTRL_RESET 0x190E4A01u

#define ZR_FE_GAIN_X 0x114u
#define ZR_FE_GAIN_Y 0x118u
#define ZR_FE_GAIN_I_SHIFT 0
#define ZR_FE_GAIN_I_MASK 0x0000FFFFu
#define ZR_FE_GAIN_Q_SHIFT 16
#define ZR_FE_GAIN_Q_MASK 0xFFFF0000u
#define ZR_FE_GAIN_ONE 0x4000u
#define ZR_FE_GAIN_RESET 0x40004000u

#define ZR_FE_SKEW 0x11Cu
#define ZR_FE_SKEW_X_SHIFT 0
#define ZR_FE_SKEW_X_MASK 0x0000007Fu
#define ZR_FE_SKEW_Y_SHIFT 8
#define ZR_FE_SKEW_Y_MASK 0x00007F00u
#define ZR_FE_SKEW_RESET 0x00000000u

#define ZR_TR_CTRL 0x120u
#define ZR_TR_CTRL_TR_EN_SHIFT 0
#define ZR_TR_CTRL_TR_EN_MASK 0x00000001u
#define ZR_TR_CTRL_KP_SHIFT 8
#define ZR_TR_CTRL_KP_MASK 0x00001F00u
#define ZR_TR_CTRL_KI_SHIFT 16
#define ZR_TR_CTRL_KI_MASK 0x001F0000u
#define ZR_TR_CTRL_GEAR_KP_SHIFT 24
#define ZR_TR_CTRL_GEAR_KP_MASK 0x07000000u
#define ZR_TR_CTRL_GEAR_KI_SHIFT 28
#define ZR_TR_CTRL_GEAR_KI_MASK 0x70000000u
#define ZR_TR_CTRL_RESET 0x740E0701u

#define ZR_TR_SYN 0x124u
#define ZR_TR_SYN_DLY_SHIFT 0
#define ZR_TR_SYN_DLY_MASK 0x000000FFu
#define ZR_TR_SYN_IVL_SHIFT 8
#define ZR_TR_SYN_IVL_MASK 0x0000FF00u
#define ZR_TR_SYN_RESET 0x00000408u

#define ZR_ERR_CMA_BEATS 0x130u
#define ZR_ERR_CMA_BEATS_RESET 0x00000800u
#define ZR_ERR_CMA_R2 0x134u
#define ZR_ERR_CMA_R2_RESET 0x000034CCu
#define ZR_ERR_QPSK_R2 0x138u
#define ZR_ERR_QPSK_R2_RESET 0x00002800u
#define ZR_ERR_QAM_R2A 0x13Cu
#define ZR_ERR_QAM_R2A_RESET 0x00000800u
#define ZR_ERR_QAM_R2B 0x140u
#define ZR_ERR_QAM_R2B_RESET 0x00002800u
#define ZR_ERR_QAM_R2C 0x144u
#define ZR_ERR_QAM_R2C_RESET 0x00004800u
#define ZR_ERR_QAM_THR_LO 0x148u
#define ZR_ERR_QAM_THR_LO_RESET 0x00001800u
#define ZR_ERR_QAM_THR_HI 0x14Cu
#define ZR_ERR_QAM_THR_HI_RESET 0x00003800u
#define ZR_ERR_VALUE_MASK 0x0000FFFFu

#define ZR_ERR_AMP 0x150u
#define ZR_ERR_AMP_SHIFT_SHIFT 0
#define ZR_ERR_AMP_SHIFT_MASK 0x0000000Fu
#define ZR_ERR_AMP_RESET 0x0000000Cu

#define ZR_ERR_AMP_TGT 0x154u
#define ZR_ERR_AMP_TGT_QAM_SHIFT 0
#define ZR_ERR_AMP_TGT_QAM_MASK 0x0000FFFFu
#define ZR_ERR_AMP_TGT_QPSK_SHIFT 16
#define ZR_ERR_AMP_TGT_QPSK_MASK 0xFFFF0000u
#define ZR_ERR_AMP_TGT_RESET 0x19001100u

#define ZR_ERR_LADDER 0x158u
#define ZR_ERR_LADDER_RUNG_BEATS_SHIFT 0
#define ZR_ERR_LADDER_RUNG_BEATS_MASK 0x0000FFFFu
#define ZR_ERR_LADDER_RESET 0x00000800u

#define ZR_UPD_CTRL 0x160u
#define ZR_UPD_CTRL_MSEL_SHIFT 0
#define ZR_UPD_CTRL_MSEL_MASK 0x00000003u
#define ZR_UPD_CTRL_STEP_SHIFT 8
#define ZR_UPD_CTRL_STEP_MASK 0x00000F00u
#define ZR_UPD_CTRL_FREEZE_SHIFT 16
#define ZR_UPD_CTRL_FREEZE_MASK 0x000F0000u
#define ZR_UPD_CTRL_LEAK_SHIFT 24
#define ZR_UPD_CTRL_LEAK_MASK 0x0F000000u

#define ZR_UPD_SPIKE 0x164u
#define ZR_UPD_SPIKE_MASK 0x0000FFFFu
#define ZR_UPD_SPIKE_RESET 0x00006000u

#define ZR_UPD_LADDER 0x168u
#define ZR_UPD_LADDER_START_SHIFT 0
#define ZR_UPD_LADDER_START_MASK 0x0000000Fu
#define ZR_UPD_LADDER_RESET 0x00000005u

#define ZR_FOE_CTRL 0x170u
#define ZR_FOE_CTRL_FOE_EN_SHIFT 0
#define ZR_FOE_CTRL_FOE_EN_MASK 0x00000001u
#define ZR_FOE_CTRL_AVG_SHIFT 8
#define ZR_FOE_CTRL_AVG_MASK 0x00000F00u
#define ZR_FOE_CTRL_ALPHA_SHIFT 16
#define ZR_FOE_CTRL_ALPHA_MASK 0x000F0000u
#define ZR_FOE_CTRL_RESET 0x000A0501u

#define ZR_CPR_CTRL 0x180u
#define ZR_CPR_CTRL_CPR_EN_SHIFT 0
#define ZR_CPR_CTRL_CPR_EN_MASK 0x00000001u
#define ZR_CPR_CTRL_SLIP_THR_SHIFT 8
#define ZR_CPR_CTRL_SLIP_THR_MASK 0x0000FF00u
#define ZR_CPR_CTRL_RESET 0x00002801u

#define ZR_DMAP_CTRL 0x190u
#define ZR_DMAP_CTRL_LLR_SCALE_SHIFT 0
#define ZR_DMAP_CTRL_LLR_SCALE_MASK 0x000000FFu
#define ZR_DMAP_CTRL_LLR_AUTO_SHIFT 8
#define ZR_DMAP_CTRL_LLR_AUTO_MASK 0x00000100u
#define ZR_DMAP_CTRL_RESET 0x00000120u

/* Monitor settings */
#define ZR_MON_CTRL 0x1A0u
#define ZR_MON_CTRL_BLK_SHIFT 0
#define ZR_MON_CTRL_BLK_MASK 0x0000000Fu
#define ZR_MON_CTRL_LOS_EN_SHIFT 8
#define ZR_MON_CTRL_LOS_EN_MASK 0x00000100u
#define ZR_MON_CTRL_SING_EN_SHIFT 9
#define ZR_MON_CTRL_SING_EN_MASK 0x00000200u
#define ZR_MON_CTRL_LOCK_N_SHIFT 16
#define ZR_MON_CTRL_LOCK_N_MASK 0x000F0000u
#define ZR_MON_CTRL_UNLOCK_N_SHIFT 20
#define ZR_MON_CTRL_UNLOCK_N_MASK 0x00F00000u
#define ZR_MON_CTRL_RESET 0x00330308u

#define ZR_MON_LOS_THR 0x1A4u
#define ZR_MON_LOS_THR_LO_SHIFT 0
#define ZR_MON_LOS_THR_LO_MASK 0x0000FFFFu
#define ZR_MON_LOS_THR_HI_SHIFT 16
#define ZR_MON_LOS_THR_HI_MASK 0xFFFF0000u
#define ZR_MON_LOS_THR_RESET 0x00800040u

#define ZR_MON_LOS_BEATS 0x1A8u
#define ZR_MON_LOS_BEATS_ON_SHIFT 0
#define ZR_MON_LOS_BEATS_ON_MASK 0x0000FFFFu
#define ZR_MON_LOS_BEATS_OFF_SHIFT 16
#define ZR_MON_LOS_BEATS_OFF_MASK 0xFFFF0000u
#define ZR_MON_LOS_BEATS_RESET 0x01000100u

#define ZR_MON_LOCK 0x1ACu
#define ZR_MON_LOCK_EQ_THR_SHIFT 0
#define ZR_MON_LOCK_EQ_THR_MASK 0x000000FFu
#define ZR_MON_LOCK_SLIP_MAX_SHIFT 8
#define ZR_MON_LOCK_SLIP_MAX_MASK 0x0000FF00u
#define ZR_MON_LOCK_TR_THR_SHIFT 16
#define ZR_MON_LOCK_TR_THR_MASK 0xFFFF0000u
#define ZR_MON_LOCK_RESET 0x0800001Au

#define ZR_MON_SING 0x1B0u
#define ZR_MON_SING_THR_SHIFT 0
#define ZR_MON_SING_THR_MASK 0x000000FFu
#define ZR_MON_SING_HOLD_SHIFT 16
#define ZR_MON_SING_HOLD_MASK 0xFFFF0000u
#define ZR_MON_SING_RESET 0x100000E6u

#define ZR_MON_LLR 0x1B4u
#define ZR_MON_LLR_GAIN_SHIFT 0
#define ZR_MON_LLR_GAIN_MASK 0x000000FFu
#define ZR_MON_LLR_RESET 0x00000080u

/* Counters */
#define ZR_CNT_TAP_SAT 0x200u
#define ZR_CNT_TR_SAT 0x204u
#define ZR_CNT_SLIP 0x208u

/* Monitor readouts */
#define ZR_SLIP_IDX_LO 0x210u
#define ZR_SLIP_IDX_HI 0x214u
#define ZR_FE_POW 0x218u
#define ZR_FE_POW_MASK 0x00FFFFFFu
#define ZR_TR_FINE 0x21Cu
#define ZR_TR_FINE_MASK 0x0000FFFFu
#define ZR_FOE_FREQ 0x220u
#define ZR_FOE_FREQ_MASK 0x0000FFFFu
#define ZR_SNAP_SEQ 0x224u
#define ZR_SNAP_SEQ_MASK 0x0000FFFFu
#define ZR_TAP_EPOCH 0x228u
#define ZR_TAP_EPOCH_MASK 0x0000001Fu
#define ZR_CNT_FE_SAT 0x22Cu

/* Monitor estimates */
#define ZR_MON_SNR_X 0x230u
#define ZR_MON_SNR_Y 0x234u
#define ZR_MON_SNR_MASK 0x0000FFFFu
#define ZR_MON_ERR_POW_X 0x238u
#define ZR_MON_ERR_POW_Y 0x23Cu
#define ZR_MON_SIG_POW_X 0x240u
#define ZR_MON_SIG_POW_Y 0x244u
#define ZR_MON_LLR_SCALE 0x248u
#define ZR_MON_LLR_SCALE_MASK 0x000000FFu
#define ZR_MON_LLR_SCALE_RESET 0x00000020u
#define ZR_MON_ACT 0x24Cu
#define ZR_MON_ACT_TR_SHIFT 0
#define ZR_MON_ACT_TR_MASK 0x0000FFFFu
#define ZR_MON_ACT_SLIPS_SHIFT 16
#define ZR_MON_ACT_SLIPS_MASK 0xFFFF0000u
#define ZR_MON_SNR_SEQ 0x250u
#define ZR_MON_SNR_SEQ_MASK 0x0000FFFFu

/* 64-bit event counters, high word latched by the low-word read */
#define ZR_CNT_SYM_LO 0x260u
#define ZR_CNT_SYM_HI 0x264u
#define ZR_CNT_LOS_LO 0x268u
#define ZR_CNT_LOS_HI 0x26Cu
#define ZR_CNT_REACQ_LO 0x270u
#define ZR_CNT_REACQ_HI 0x274u
#define ZR_CNT_SING_LO 0x278u
#define ZR_CNT_SING_HI 0x27Cu

/* Tap window: word c = 21 * filter + tap, Q0.15 {im, re} */
#define ZR_TAP_BASE 0x800u
#define ZR_TAP_WORDS 84
#define ZR_TAP_SPAN_WORDS 128
#define ZR_TAP_ADDR(c) (ZR_TAP_BASE + 4u * (unsigned)(c))
#define ZR_TAP_COEF(filter, tap) (21 * (filter) + (tap))
#define ZR_TAP_RE_SHIFT 0
#define ZR_TAP_RE_MASK 0x0000FFFFu
#define ZR_TAP_IM_SHIFT 16
#define ZR_TAP_IM_MASK 0xFFFF0000u
#define ZR_FILTER_XX 0
#define ZR_FILTER_XY 1
#define ZR_FILTER_YX 2
#define ZR_FILTER_YY 3

/* Values that depend on the lane count of the build */
#define ZR_UPD_LANES_OF(lanes) ((lanes) < 8 ? (lanes) : 8)
#define ZR_CONFIG_VALUE(lanes) \
  ((unsigned)(lanes) | ((unsigned)ZR_UPD_LANES_OF(lanes) << 8))
#define ZR_MSEL_RESET(lanes) \
  (ZR_UPD_LANES_OF(lanes) >= 8 ? 3u : ZR_UPD_LANES_OF(lanes) >= 4 ? 2u : 1u)
#define ZR_UPD_CTRL_RESET(lanes) (0x00000800u | ZR_MSEL_RESET(lanes))

/* Commit lead: an arm needs S >= I + ZR_CMT_LEAD_BEATS * lanes */
#define ZR_CMT_LEAD_BEATS 3

/* Access types and flags for the table below */
#define ZR_ACC_RO 0
#define ZR_ACC_RW 1
#define ZR_ACC_W1C 2
#define ZR_ACC_WO 3
#define ZR_FLAG_SHADOW 1
#define ZR_FLAG_LIVE 2

/*
 * Every register as X(name, address, access, flags, reset, bits), where bits
 * marks the implemented bits. A live register changes by itself (the running
 * input index or another unit's output), so a read does not show the reset
 * value given here.
 */
#define ZR_REG_LIST(X, lanes)                                                 \
  X(ID, ZR_ID, ZR_ACC_RO, 0, ZR_ID_VALUE, 0xFFFFFFFFu)                        \
  X(CONFIG, ZR_CONFIG, ZR_ACC_RO, 0, ZR_CONFIG_VALUE(lanes), 0x0000FFFFu)     \
  X(CMD, ZR_CMD, ZR_ACC_WO, 0, 0u, 0x00000007u)                               \
  X(CMT_CTRL, ZR_CMT_CTRL, ZR_ACC_WO, 0, 0u, 0x0000000Fu)                     \
  X(CMT_IDX_LO, ZR_CMT_IDX_LO, ZR_ACC_RW, ZR_FLAG_SHADOW, 0u, 0xFFFFFFFFu)    \
  X(CMT_IDX_HI, ZR_CMT_IDX_HI, ZR_ACC_RW, ZR_FLAG_SHADOW, 0u, 0xFFFFFFFFu)    \
  X(STATUS, ZR_STATUS, ZR_ACC_RO, 0, ZR_STATUS_RESET, 0x00003F7Fu)            \
  X(INDEX_LO, ZR_INDEX_LO, ZR_ACC_RO, ZR_FLAG_LIVE, 0u, 0xFFFFFFFFu)          \
  X(INDEX_HI, ZR_INDEX_HI, ZR_ACC_RO, 0, 0u, 0xFFFFFFFFu)                     \
  X(INT_STATUS, ZR_INT_STATUS, ZR_ACC_W1C, 0, 0u, ZR_INT_ALL)                 \
  X(INT_ENABLE, ZR_INT_ENABLE, ZR_ACC_RW, 0, 0u, ZR_INT_ALL)                  \
  X(MODE, ZR_MODE, ZR_ACC_RW, ZR_FLAG_SHADOW, ZR_MODE_RESET, 0x00000001u)     \
  X(FE_CTRL, ZR_FE_CTRL, ZR_ACC_RW,                                           \
    ZR_FLAG_SHADOW, ZR_FE_CTRL_RESET, 0xFFFFFF07u)                            \
  X(FE_GAIN_X, ZR_FE_GAIN_X, ZR_ACC_RW,                                       \
    ZR_FLAG_SHADOW, ZR_FE_GAIN_RESET, 0xFFFFFFFFu)                            \
  X(FE_GAIN_Y, ZR_FE_GAIN_Y, ZR_ACC_RW,                                       \
    ZR_FLAG_SHADOW, ZR_FE_GAIN_RESET, 0xFFFFFFFFu)                            \
  X(FE_SKEW, ZR_FE_SKEW, ZR_ACC_RW,                                           \
    ZR_FLAG_SHADOW, ZR_FE_SKEW_RESET, 0x00007F7Fu)                            \
  X(TR_CTRL, ZR_TR_CTRL, ZR_ACC_RW,                                           \
    ZR_FLAG_SHADOW, ZR_TR_CTRL_RESET, 0x771F1F01u)                            \
  X(TR_SYN, ZR_TR_SYN, ZR_ACC_RW,                                             \
    ZR_FLAG_SHADOW, ZR_TR_SYN_RESET, 0x0000FFFFu)                             \
  X(ERR_CMA_BEATS, ZR_ERR_CMA_BEATS, ZR_ACC_RW,                               \
    ZR_FLAG_SHADOW, ZR_ERR_CMA_BEATS_RESET, ZR_ERR_VALUE_MASK)                \
  X(ERR_CMA_R2, ZR_ERR_CMA_R2, ZR_ACC_RW,                                     \
    ZR_FLAG_SHADOW, ZR_ERR_CMA_R2_RESET, ZR_ERR_VALUE_MASK)                   \
  X(ERR_QPSK_R2, ZR_ERR_QPSK_R2, ZR_ACC_RW,                                   \
    ZR_FLAG_SHADOW, ZR_ERR_QPSK_R2_RESET, ZR_ERR_VALUE_MASK)                  \
  X(ERR_QAM_R2A, ZR_ERR_QAM_R2A, ZR_ACC_RW,                                   \
    ZR_FLAG_SHADOW, ZR_ERR_QAM_R2A_RESET, ZR_ERR_VALUE_MASK)                  \
  X(ERR_QAM_R2B, ZR_ERR_QAM_R2B, ZR_ACC_RW,                                   \
    ZR_FLAG_SHADOW, ZR_ERR_QAM_R2B_RESET, ZR_ERR_VALUE_MASK)                  \
  X(ERR_QAM_R2C, ZR_ERR_QAM_R2C, ZR_ACC_RW,                                   \
    ZR_FLAG_SHADOW, ZR_ERR_QAM_R2C_RESET, ZR_ERR_VALUE_MASK)                  \
  X(ERR_QAM_THR_LO, ZR_ERR_QAM_THR_LO, ZR_ACC_RW,                             \
    ZR_FLAG_SHADOW, ZR_ERR_QAM_THR_LO_RESET, ZR_ERR_VALUE_MASK)               \
  X(ERR_QAM_THR_HI, ZR_ERR_QAM_THR_HI, ZR_ACC_RW,                             \
    ZR_FLAG_SHADOW, ZR_ERR_QAM_THR_HI_RESET, ZR_ERR_VALUE_MASK)               \
  X(UPD_CTRL, ZR_UPD_CTRL, ZR_ACC_RW,                                         \
    ZR_FLAG_SHADOW, ZR_UPD_CTRL_RESET(lanes), 0x0F0F0F03u)                    \
  X(UPD_SPIKE, ZR_UPD_SPIKE, ZR_ACC_RW,                                       \
    ZR_FLAG_SHADOW, ZR_UPD_SPIKE_RESET, ZR_UPD_SPIKE_MASK)                    \
  X(ERR_AMP, ZR_ERR_AMP, ZR_ACC_RW,                                           \
    ZR_FLAG_SHADOW, ZR_ERR_AMP_RESET, ZR_ERR_AMP_SHIFT_MASK)                  \
  X(ERR_AMP_TGT, ZR_ERR_AMP_TGT, ZR_ACC_RW,                                   \
    ZR_FLAG_SHADOW, ZR_ERR_AMP_TGT_RESET, 0xFFFFFFFFu)                        \
  X(ERR_LADDER, ZR_ERR_LADDER, ZR_ACC_RW,                                     \
    ZR_FLAG_SHADOW, ZR_ERR_LADDER_RESET, ZR_ERR_LADDER_RUNG_BEATS_MASK)       \
  X(UPD_LADDER, ZR_UPD_LADDER, ZR_ACC_RW,                                     \
    ZR_FLAG_SHADOW, ZR_UPD_LADDER_RESET, ZR_UPD_LADDER_START_MASK)            \
  X(FOE_CTRL, ZR_FOE_CTRL, ZR_ACC_RW,                                         \
    ZR_FLAG_SHADOW, ZR_FOE_CTRL_RESET, 0x000F0F01u)                           \
  X(CPR_CTRL, ZR_CPR_CTRL, ZR_ACC_RW,                                         \
    ZR_FLAG_SHADOW, ZR_CPR_CTRL_RESET, 0x0000FF01u)                           \
  X(DMAP_CTRL, ZR_DMAP_CTRL, ZR_ACC_RW,                                       \
    ZR_FLAG_SHADOW, ZR_DMAP_CTRL_RESET, 0x000001FFu)                          \
  X(MON_CTRL, ZR_MON_CTRL, ZR_ACC_RW,                                         \
    ZR_FLAG_SHADOW, ZR_MON_CTRL_RESET, 0x00FF030Fu)                           \
  X(MON_LOS_THR, ZR_MON_LOS_THR, ZR_ACC_RW,                                   \
    ZR_FLAG_SHADOW, ZR_MON_LOS_THR_RESET, 0xFFFFFFFFu)                        \
  X(MON_LOS_BEATS, ZR_MON_LOS_BEATS, ZR_ACC_RW,                               \
    ZR_FLAG_SHADOW, ZR_MON_LOS_BEATS_RESET, 0xFFFFFFFFu)                      \
  X(MON_LOCK, ZR_MON_LOCK, ZR_ACC_RW,                                         \
    ZR_FLAG_SHADOW, ZR_MON_LOCK_RESET, 0xFFFFFFFFu)                           \
  X(MON_SING, ZR_MON_SING, ZR_ACC_RW,                                         \
    ZR_FLAG_SHADOW, ZR_MON_SING_RESET, 0xFFFF00FFu)                           \
  X(MON_LLR, ZR_MON_LLR, ZR_ACC_RW,                                           \
    ZR_FLAG_SHADOW, ZR_MON_LLR_RESET, 0x000000FFu)                            \
  X(CNT_TAP_SAT, ZR_CNT_TAP_SAT, ZR_ACC_RO, 0, 0u, 0xFFFFFFFFu)               \
  X(CNT_TR_SAT, ZR_CNT_TR_SAT, ZR_ACC_RO, 0, 0u, 0xFFFFFFFFu)                 \
  X(CNT_SLIP, ZR_CNT_SLIP, ZR_ACC_RO, 0, 0u, 0xFFFFFFFFu)                     \
  X(SLIP_IDX_LO, ZR_SLIP_IDX_LO, ZR_ACC_RO, ZR_FLAG_LIVE, 0u, 0xFFFFFFFFu)    \
  X(SLIP_IDX_HI, ZR_SLIP_IDX_HI, ZR_ACC_RO, 0, 0u, 0xFFFFFFFFu)               \
  X(FE_POW, ZR_FE_POW, ZR_ACC_RO, 0, 0u, ZR_FE_POW_MASK)                      \
  X(TR_FINE, ZR_TR_FINE, ZR_ACC_RO, ZR_FLAG_LIVE, 0u, ZR_TR_FINE_MASK)        \
  X(FOE_FREQ, ZR_FOE_FREQ, ZR_ACC_RO, ZR_FLAG_LIVE, 0u, ZR_FOE_FREQ_MASK)     \
  X(SNAP_SEQ, ZR_SNAP_SEQ, ZR_ACC_RO, ZR_FLAG_LIVE, 0u, ZR_SNAP_SEQ_MASK)     \
  X(TAP_EPOCH, ZR_TAP_EPOCH, ZR_ACC_RO, ZR_FLAG_LIVE, 0u, ZR_TAP_EPOCH_MASK) \
  X(CNT_FE_SAT, ZR_CNT_FE_SAT, ZR_ACC_RO, 0, 0u, 0xFFFFFFFFu) \
  X(MON_SNR_X, ZR_MON_SNR_X, ZR_ACC_RO, 0, 0u, ZR_MON_SNR_MASK)               \
  X(MON_SNR_Y, ZR_MON_SNR_Y, ZR_ACC_RO, 0, 0u, ZR_MON_SNR_MASK)               \
  X(MON_ERR_POW_X, ZR_MON_ERR_POW_X, ZR_ACC_RO, 0, 0u, 0xFFFFFFFFu)           \
  X(MON_ERR_POW_Y, ZR_MON_ERR_POW_Y, ZR_ACC_RO, 0, 0u, 0xFFFFFFFFu)           \
  X(MON_SIG_POW_X, ZR_MON_SIG_POW_X, ZR_ACC_RO, 0, 0u, 0xFFFFFFFFu)           \
  X(MON_SIG_POW_Y, ZR_MON_SIG_POW_Y, ZR_ACC_RO, 0, 0u, 0xFFFFFFFFu)           \
  X(MON_LLR_SCALE, ZR_MON_LLR_SCALE, ZR_ACC_RO, 0,                            \
    ZR_MON_LLR_SCALE_RESET, ZR_MON_LLR_SCALE_MASK)                            \
  X(MON_ACT, ZR_MON_ACT, ZR_ACC_RO, 0, 0u, 0xFFFFFFFFu)                       \
  X(MON_SNR_SEQ, ZR_MON_SNR_SEQ, ZR_ACC_RO, 0, 0u, ZR_MON_SNR_SEQ_MASK)       \
  X(CNT_SYM_LO, ZR_CNT_SYM_LO, ZR_ACC_RO, ZR_FLAG_LIVE, 0u, 0xFFFFFFFFu)      \
  X(CNT_SYM_HI, ZR_CNT_SYM_HI, ZR_ACC_RO, 0, 0u, 0xFFFFFFFFu)                 \
  X(CNT_LOS_LO, ZR_CNT_LOS_LO, ZR_ACC_RO, 0, 0u, 0xFFFFFFFFu)                 \
  X(CNT_LOS_HI, ZR_CNT_LOS_HI, ZR_ACC_RO, 0, 0u, 0xFFFFFFFFu)                 \
  X(CNT_REACQ_LO, ZR_CNT_REACQ_LO, ZR_ACC_RO, 0, 0u, 0xFFFFFFFFu)             \
  X(CNT_REACQ_HI, ZR_CNT_REACQ_HI, ZR_ACC_RO, 0, 0u, 0xFFFFFFFFu)             \
  X(CNT_SING_LO, ZR_CNT_SING_LO, ZR_ACC_RO, 0, 0u, 0xFFFFFFFFu)               \
  X(CNT_SING_HI, ZR_CNT_SING_HI, ZR_ACC_RO, 0, 0u, 0xFFFFFFFFu)

#endif
