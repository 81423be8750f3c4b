/* Reference model of zr_csr */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "zr_model_int.h"

/* Register addresses */
enum {
  REG_ID = 0x000,
  REG_CONFIG = 0x004,
  REG_CMD = 0x010,
  REG_CMT_CTRL = 0x014,
  REG_CMT_IDX_LO = 0x018,
  REG_CMT_IDX_HI = 0x01C,
  REG_STATUS = 0x020,
  REG_INDEX_LO = 0x024,
  REG_INDEX_HI = 0x028,
  REG_INT_STATUS = 0x030,
  REG_INT_ENABLE = 0x034,
  REG_MODE = 0x100,
  REG_FE_CTRL = 0x110,
  REG_FE_GAIN_X = 0x114,
  REG_FE_GAIN_Y = 0x118,
  REG_FE_SKEW = 0x11C,
  REG_TR_CTRL = 0x120,
  REG_TR_SYN = 0x124,
  REG_ERR_CMA_BEATS = 0x130,
  REG_ERR_QAM_THR_HI = 0x14C,
  REG_ERR_AMP = 0x150,
  REG_ERR_AMP_TGT = 0x154,
  REG_ERR_LADDER = 0x158,
  REG_UPD_CTRL = 0x160,
  REG_UPD_SPIKE = 0x164,
  REG_UPD_LADDER = 0x168,
  REG_FOE_CTRL = 0x170,
  REG_CPR_CTRL = 0x180,
  REG_DMAP_CTRL = 0x190,
  REG_CNT_TAP_SAT = 0x200,
  REG_CNT_TR_SAT = 0x204,
  REG_CNT_SLIP = 0x208,
  REG_SLIP_IDX_LO = 0x210,
  REG_SLIP_IDX_HI = 0x214,
  REG_FE_POW = 0x218,
  REG_TR_FINE = 0x21C,
  REG_FOE_FREQ = 0x220,
  REG_SNAP_SEQ = 0x224,
  REG_TAP_EPOCH = 0x228,
  REG_CNT_FE_SAT = 0x22C,
  REG_MON_SNR_X = 0x230,
  REG_MON_SNR_Y = 0x234,
  REG_MON_ERR_POW_X = 0x238,
  REG_MON_ERR_POW_Y = 0x23C,
  REG_MON_SIG_POW_X = 0x240,
  REG_MON_SIG_POW_Y = 0x244,
  REG_MON_LLR_SCALE = 0x248,
  REG_MON_ACT = 0x24C,
  REG_MON_SNR_SEQ = 0x250,
  REG_CNT64_BASE = 0x260,
  REG_CNT64_END = 0x280,
  REG_TAP_BASE = 0x800,
  REG_TAP_END = 0xA00
};

#define ZR_ID 0x5A520100u

/* 64-bit event counters, in address order */
enum { CNT64_SYM, CNT64_LOS, CNT64_REACQ, CNT64_SING };

/* Command and status bits */
#define CMD_REACQ 0x1u
#define CMD_SNAP 0x2u
#define CMD_CNT_CLR 0x4u
#define CMT_ARM 0x1u
#define CMT_CANCEL 0x2u
#define CMT_PRE 0x4u
#define CMT_NEXT 0x8u
#define ST_ARMED 0x001u
#define ST_MARKED 0x002u
#define ST_LOCKED 0x004u
#define ST_DONE 0x008u
#define ST_ARM_REFUSED 0x010u
#define ST_CANCEL_REFUSED 0x020u
#define ST_PRE 0x040u
#define ST_RDE 0x100u
#define ST_EQ_LOCK 0x200u
#define ST_CAR_LOCK 0x400u
#define ST_TIM_LOCK 0x800u
#define ST_LOS 0x1000u
#define ST_SING_HOLD 0x2000u
#define INT_CMT_DONE 0x01u
#define INT_CMT_FAIL 0x02u
#define INT_TAP_SAT 0x04u
#define INT_TR_SAT 0x08u
#define INT_SLIP 0x10u
#define INT_FE_SAT 0x2000u
#define INT_LOCK 0x20u
#define INT_UNLOCK 0x40u
#define INT_LOS 0x80u
#define INT_LOS_END 0x100u
#define INT_SING 0x200u
#define INT_SNR 0x400u
#define INT_MASK (0x7FFu | INT_FE_SAT)

/* Shadowed registers, their writable bits and reset values */
enum {
  SH_MODE,
  SH_FE_CTRL,
  SH_FE_GAIN_X,
  SH_FE_GAIN_Y,
  SH_FE_SKEW,
  SH_TR_CTRL,
  SH_TR_SYN,
  SH_CMA_BEATS,
  SH_CMA_R2,
  SH_QPSK_R2,
  SH_QAM_R2A,
  SH_QAM_R2B,
  SH_QAM_R2C,
  SH_QAM_THR_LO,
  SH_QAM_THR_HI,
  SH_UPD_CTRL,
  SH_UPD_SPIKE,
  SH_FOE_CTRL,
  SH_CPR_CTRL,
  SH_DMAP_CTRL,
  SH_MON_CTRL,
  SH_MON_LOS_THR,
  SH_MON_LOS_BEATS,
  SH_MON_LOCK,
  SH_MON_SING,
  SH_MON_LLR,
  SH_CMT_IDX_LO,
  SH_CMT_IDX_HI,
  SH_ERR_AMP,
  SH_ERR_AMP_TGT,
  SH_ERR_LADDER,
  SH_UPD_LADDER,
  SH_COUNT
};

static const struct {
  uint32_t addr;
  uint32_t mask;
} shadow_regs[SH_COUNT] = {
    {REG_MODE, 0x00000001u},      {REG_FE_CTRL, 0xFFFFFF07u},
    {REG_FE_GAIN_X, 0xFFFFFFFFu}, {REG_FE_GAIN_Y, 0xFFFFFFFFu},
    {REG_FE_SKEW, 0x00007F7Fu},
    {REG_TR_CTRL, 0x771F1F01u},   {REG_TR_SYN, 0x0000FFFFu},
    {0x130, 0x0000FFFFu},         {0x134, 0x0000FFFFu},
    {0x138, 0x0000FFFFu},         {0x13C, 0x0000FFFFu},
    {0x140, 0x0000FFFFu},         {0x144, 0x0000FFFFu},
    {0x148, 0x0000FFFFu},         {0x14C, 0x0000FFFFu},
    {REG_UPD_CTRL, 0x0F0F0F03u},  {REG_UPD_SPIKE, 0x0000FFFFu},
    {REG_FOE_CTRL, 0x000F0F01u},  {REG_CPR_CTRL, 0x0000FF01u},
    {REG_DMAP_CTRL, 0x000001FFu}, {0x1A0, 0x00FF030Fu},
    {0x1A4, 0xFFFFFFFFu},         {0x1A8, 0xFFFFFFFFu},
    {0x1AC, 0xFFFFFFFFu},         {0x1B0, 0xFFFF00FFu},
    {0x1B4, 0x000000FFu},         {REG_CMT_IDX_LO, 0xFFFFFFFFu},
    {REG_CMT_IDX_HI, 0xFFFFFFFFu},
    {REG_ERR_AMP, 0x0000000Fu},   {REG_ERR_AMP_TGT, 0xFFFFFFFFu},
    {REG_ERR_LADDER, 0x0000FFFFu}, {REG_UPD_LADDER, 0x0000000Fu},
};

/* A transfer accepted in the access phase, applied at its edge */
typedef struct {
  int valid;
  int write;
  int refused;
  uint32_t addr;
  uint32_t wdata;
  uint32_t strb;
} csr_xfer;

struct zr_csr {
  int lanes;
  int upd_lanes;
  uint32_t shadow[SH_COUNT];
  uint32_t int_status;
  uint32_t int_enable;
  int armed;
  int marked;
  int done;
  int arm_refused;
  int cancel_refused;
  int pre;
  uint64_t cmt_s;
  int cmt_placed;
  int scmt_placed;
  int flight;
  int drain_seen;
  int reacq_pending;
  uint32_t index_hi;
  uint32_t slip_hi;
  uint32_t cnt_tap_sat;
  uint32_t cnt_tr_sat;
  uint32_t cnt_slip;
  int car_last;
  int car_acquired;
  uint32_t fe_pow;
  uint32_t cnt_fe_sat;
  uint64_t cnt64[4];
  uint32_t cnt64_hi[4];
  int mon_last[2];
  int reacq_last;
  int64_t next_beat;
  const zr_upd *upd;
  csr_xfer xfer;
  zr_csr_out out;
};

zr_csr *zr_csr_new(int lanes) {
  zr_csr *u = calloc(1, sizeof(*u));
  u->lanes = lanes;
  u->upd_lanes = ZR_UPD_LANES_L(lanes);
  return u;
}

void zr_csr_free(zr_csr *u) { free(u); }

void zr_csr_attach_upd(zr_csr *u, const zr_upd *upd) { u->upd = upd; }

static int shadow_index(uint32_t addr) {
  for (int i = 0; i < SH_COUNT; i++)
    if (shadow_regs[i].addr == addr) return i;
  return -1;
}

static uint32_t field(uint32_t word, int lsb, int width) {
  return (word >> lsb) & ((1u << width) - 1);
}

/* Drive the csr_* settings from the shadow bank */
static void drive_cfg(const zr_csr *u, zr_cfg *cfg) {
  const uint32_t *s = u->shadow;
  cfg->fmt = (int)field(s[SH_MODE], 0, 1);
  cfg->dc_en = (int)field(s[SH_FE_CTRL], 0, 1);
  cfg->dc_shift = (int)field(s[SH_FE_CTRL], 8, ZR_DC_SHIFT_W);
  cfg->gs_en = (int)field(s[SH_FE_CTRL], 1, 1);
  cfg->gs_frz = (int)field(s[SH_FE_CTRL], 2, 1);
  cfg->gs_blk = (int)field(s[SH_FE_CTRL], 12, ZR_GS_BLK_W);
  cfg->gs_step = (int)field(s[SH_FE_CTRL], 16, ZR_GS_STEP_W);
  cfg->gs_pwr = (int)field(s[SH_FE_CTRL], 20, ZR_GS_PWR_W);
  for (int c = 0; c < 4; c++)
    cfg->fe_gain[c] = (int)field(s[SH_FE_GAIN_X + c / 2], 16 * (c % 2), ZR_GAIN_W);
  for (int p = 0; p < 2; p++) {
    int skew = (int)field(s[SH_FE_SKEW], 8 * p, ZR_SKEW_W);
    cfg->fe_skew[p] = skew >= 1 << (ZR_SKEW_W - 1) ? skew - (1 << ZR_SKEW_W) : skew;
  }
  cfg->tr_en = (int)field(s[SH_TR_CTRL], 0, 1);
  cfg->tr_kp = (int)field(s[SH_TR_CTRL], 8, ZR_TR_KP_W);
  cfg->tr_ki = (int)field(s[SH_TR_CTRL], 16, ZR_TR_KI_W);
  cfg->tr_dly = (int)field(s[SH_TR_SYN], 0, ZR_TR_DLY_W);
  cfg->tr_ivl = (int)field(s[SH_TR_SYN], 8, ZR_TR_IVL_W);
  cfg->tr_gear_kp = (int)field(s[SH_TR_CTRL], 24, ZR_TR_GEAR_W);
  cfg->tr_gear_ki = (int)field(s[SH_TR_CTRL], 28, ZR_TR_GEAR_W);
  cfg->cma_beats = (int)field(s[SH_CMA_BEATS], 0, ZR_CMA_BEATS_W);
  cfg->cma_r2 = (int)field(s[SH_CMA_R2], 0, ZR_R2_W);
  cfg->qpsk_r2 = (int)field(s[SH_QPSK_R2], 0, ZR_R2_W);
  cfg->qam_r2a = (int)field(s[SH_QAM_R2A], 0, ZR_R2_W);
  cfg->qam_r2b = (int)field(s[SH_QAM_R2B], 0, ZR_R2_W);
  cfg->qam_r2c = (int)field(s[SH_QAM_R2C], 0, ZR_R2_W);
  cfg->qam_thr_lo = (int)field(s[SH_QAM_THR_LO], 0, ZR_R2_W);
  cfg->qam_thr_hi = (int)field(s[SH_QAM_THR_HI], 0, ZR_R2_W);
  cfg->upd_msel = (int)field(s[SH_UPD_CTRL], 0, ZR_MSEL_W);
  cfg->upd_step = (int)field(s[SH_UPD_CTRL], 8, ZR_STEP_W);
  cfg->upd_freeze = (int)field(s[SH_UPD_CTRL], 16, ZR_NFILT);
  cfg->upd_leak = (int)field(s[SH_UPD_CTRL], 24, ZR_LEAK_W);
  cfg->upd_spike = (int)field(s[SH_UPD_SPIKE], 0, ZR_TAP_W);
  cfg->amp_shift = (int)field(s[SH_ERR_AMP], 0, ZR_AMP_SHIFT_W);
  cfg->amp_qam = (int)field(s[SH_ERR_AMP_TGT], 0, ZR_AMP_TGT_W);
  cfg->amp_qpsk = (int)field(s[SH_ERR_AMP_TGT], 16, ZR_AMP_TGT_W);
  cfg->rung_beats = (int)field(s[SH_ERR_LADDER], 0, ZR_RUNG_BEATS_W);
  cfg->upd_start = (int)field(s[SH_UPD_LADDER], 0, ZR_STEP_W);
  cfg->foe_en = (int)field(s[SH_FOE_CTRL], 0, 1);
  cfg->foe_avg = (int)field(s[SH_FOE_CTRL], 8, ZR_FOE_AVG_W);
  cfg->foe_alpha = (int)field(s[SH_FOE_CTRL], 16, ZR_FOE_ALPHA_W);
  cfg->cpr_en = (int)field(s[SH_CPR_CTRL], 0, 1);
  cfg->slip_thr = (int)field(s[SH_CPR_CTRL], 8, ZR_SLIP_THR_W);
  cfg->llr_scale = (int)field(s[SH_DMAP_CTRL], 0, ZR_LLR_SCALE_W);
  cfg->llr_auto = (int)field(s[SH_DMAP_CTRL], 8, 1);
  cfg->mon_blk = (int)field(s[SH_MON_CTRL], 0, ZR_MON_BLK_W);
  cfg->mon_los_en = (int)field(s[SH_MON_CTRL], 8, 1);
  cfg->mon_sing_en = (int)field(s[SH_MON_CTRL], 9, 1);
  cfg->mon_lock_n = (int)field(s[SH_MON_CTRL], 16, ZR_MON_CNT_W);
  cfg->mon_unlock_n = (int)field(s[SH_MON_CTRL], 20, ZR_MON_CNT_W);
  cfg->mon_los_lo = (int)field(s[SH_MON_LOS_THR], 0, ZR_MON_THR_W);
  cfg->mon_los_hi = (int)field(s[SH_MON_LOS_THR], 16, ZR_MON_THR_W);
  cfg->mon_los_on = (int)field(s[SH_MON_LOS_BEATS], 0, ZR_MON_BEATS_W);
  cfg->mon_los_off = (int)field(s[SH_MON_LOS_BEATS], 16, ZR_MON_BEATS_W);
  cfg->mon_eq_thr = (int)field(s[SH_MON_LOCK], 0, ZR_MON_RATIO_W);
  cfg->mon_slip_max = (int)field(s[SH_MON_LOCK], 8, 8);
  cfg->mon_tr_thr = (int)field(s[SH_MON_LOCK], 16, 16);
  cfg->mon_sing_thr = (int)field(s[SH_MON_SING], 0, ZR_MON_RATIO_W);
  cfg->mon_sing_hold = (int)field(s[SH_MON_SING], 16, 16);
  cfg->mon_llr_gain = (int)field(s[SH_MON_LLR], 0, 8);
}

void zr_csr_reset(zr_csr *u, zr_csr_out *out) {
  const zr_upd *upd = u->upd;
  int lanes = u->lanes;
  memset(u, 0, sizeof(*u));
  u->lanes = lanes;
  u->upd_lanes = ZR_UPD_LANES_L(lanes);
  u->upd = upd;

  u->shadow[SH_MODE] = ZR_RST_FMT;
  u->shadow[SH_FE_CTRL] = ZR_RST_DC_EN | ZR_RST_GS_EN << 1 | ZR_RST_GS_FRZ << 2 |
                         ZR_RST_DC_SHIFT << 8 | ZR_RST_GS_BLK << 12 | ZR_RST_GS_STEP << 16 |
                         (uint32_t)ZR_RST_GS_PWR << 20;
  u->shadow[SH_FE_GAIN_X] = (uint32_t)ZR_RST_GAIN | (uint32_t)ZR_RST_GAIN << 16;
  u->shadow[SH_FE_GAIN_Y] = (uint32_t)ZR_RST_GAIN | (uint32_t)ZR_RST_GAIN << 16;
  u->shadow[SH_FE_SKEW] = (ZR_RST_SKEW & 0x7F) | (ZR_RST_SKEW & 0x7F) << 8;
  u->shadow[SH_TR_CTRL] = ZR_RST_TR_EN | ZR_RST_TR_KP << 8 | ZR_RST_TR_KI << 16 |
                          (uint32_t)ZR_RST_TR_GEAR_KP << 24 | (uint32_t)ZR_RST_TR_GEAR_KI << 28;
  u->shadow[SH_TR_SYN] = ZR_RST_TR_DLY | ZR_RST_TR_IVL << 8;
  u->shadow[SH_CMA_BEATS] = ZR_RST_CMA_BEATS;
  u->shadow[SH_CMA_R2] = ZR_RST_CMA_R2;
  u->shadow[SH_QPSK_R2] = ZR_RST_QPSK_R2;
  u->shadow[SH_QAM_R2A] = ZR_RST_QAM_R2A;
  u->shadow[SH_QAM_R2B] = ZR_RST_QAM_R2B;
  u->shadow[SH_QAM_R2C] = ZR_RST_QAM_R2C;
  u->shadow[SH_QAM_THR_LO] = ZR_RST_QAM_THR_LO;
  u->shadow[SH_QAM_THR_HI] = ZR_RST_QAM_THR_HI;
  u->shadow[SH_UPD_CTRL] = (uint32_t)ZR_RST_MSEL_L(lanes) | ZR_RST_STEP << 8 |
                           ZR_RST_FREEZE << 16 | ZR_RST_LEAK << 24;
  u->shadow[SH_UPD_SPIKE] = ZR_RST_SPIKE;
  u->shadow[SH_ERR_AMP] = ZR_RST_AMP_SHIFT;
  u->shadow[SH_ERR_AMP_TGT] = ZR_RST_AMP_QAM | (uint32_t)ZR_RST_AMP_QPSK << 16;
  u->shadow[SH_ERR_LADDER] = ZR_RST_RUNG_BEATS;
  u->shadow[SH_UPD_LADDER] = ZR_RST_START_STEP;
  u->shadow[SH_FOE_CTRL] = ZR_RST_FOE_EN | ZR_RST_FOE_AVG << 8 | ZR_RST_FOE_ALPHA << 16;
  u->shadow[SH_CPR_CTRL] = ZR_RST_CPR_EN | ZR_RST_SLIP_THR << 8;
  u->shadow[SH_DMAP_CTRL] = ZR_RST_LLR_SCALE | ZR_RST_LLR_AUTO << 8;
  u->shadow[SH_MON_CTRL] = ZR_RST_MON_BLK | ZR_RST_MON_LOS_EN << 8 | ZR_RST_MON_SING_EN << 9 |
                           ZR_RST_MON_LOCK_N << 16 | ZR_RST_MON_UNLOCK_N << 20;
  u->shadow[SH_MON_LOS_THR] = ZR_RST_MON_LOS_LO | (uint32_t)ZR_RST_MON_LOS_HI << 16;
  u->shadow[SH_MON_LOS_BEATS] = ZR_RST_MON_LOS_ON | (uint32_t)ZR_RST_MON_LOS_OFF << 16;
  u->shadow[SH_MON_LOCK] = ZR_RST_MON_EQ_THR | ZR_RST_MON_SLIP_MAX << 8 |
                           (uint32_t)ZR_RST_MON_TR_THR << 16;
  u->shadow[SH_MON_SING] = ZR_RST_MON_SING_THR | (uint32_t)ZR_RST_MON_SING_HOLD << 16;
  u->shadow[SH_MON_LLR] = ZR_RST_MON_LLR_GAIN;

  u->out.beat = -1;
  drive_cfg(u, &u->out.cfg);
  *out = u->out;
}

static int locked(const zr_csr *u) { return u->armed || u->marked; }

static uint64_t input_index(const zr_csr *u) { return (uint64_t)u->next_beat * (uint64_t)u->lanes; }

static uint64_t commit_index(const zr_csr *u) {
  return (uint64_t)u->shadow[SH_CMT_IDX_HI] << 32 | u->shadow[SH_CMT_IDX_LO];
}

/* Markers that the beat set at the coming edge would carry */
static void markers(const zr_csr *u, int *cmt, int *off, int *scmt, int *soff) {
  uint64_t ib = input_index(u);
  uint64_t lanes = (uint64_t)u->lanes;
  *cmt = *scmt = *off = *soff = 0;
  if (!locked(u)) return;
  uint64_t s = u->cmt_s;
  uint64_t p = 2 * s - 10 - ZR_SMP_LOOKBACK;
  if (!u->cmt_placed && s >= ib && s < ib + lanes) {
    *cmt = 1;
    *off = (int)(s - ib);
  }
  if (!u->scmt_placed && p >= 2 * ib && p < 2 * ib + 2 * lanes) {
    *scmt = 1;
    *soff = (int)(p - 2 * ib);
  }
}

static uint32_t status_word(const zr_csr *u, const zr_csr_in *in) {
  uint32_t st = 0;
  if (u->armed) st |= ST_ARMED;
  if (u->marked) st |= ST_MARKED;
  if (locked(u)) st |= ST_LOCKED;
  if (u->done) st |= ST_DONE;
  if (u->arm_refused) st |= ST_ARM_REFUSED;
  if (u->cancel_refused) st |= ST_CANCEL_REFUSED;
  if (u->pre && locked(u)) st |= ST_PRE;
  if (in->err_rde) st |= ST_RDE;
  if (in->mon.eq_lock) st |= ST_EQ_LOCK;
  if (in->mon.car_lock) st |= ST_CAR_LOCK;
  if (in->mon.tim_lock) st |= ST_TIM_LOCK;
  if (in->mon.los) st |= ST_LOS;
  if (in->mon.sing_hold) st |= ST_SING_HOLD;
  return st;
}

static int tap_word(uint32_t addr) {
  return addr >= REG_TAP_BASE && addr < REG_TAP_END ? (int)((addr - REG_TAP_BASE) >> 2) : -1;
}

/* Merge a write under its byte strobes */
static uint32_t merge(uint32_t old, uint32_t wdata, uint32_t strb, uint32_t mask) {
  uint32_t bytes = 0;
  for (int i = 0; i < 4; i++)
    if ((strb >> i) & 1) bytes |= 0xFFu << (8 * i);
  return ((old & ~bytes) | (wdata & bytes)) & mask;
}

static uint32_t read_reg(const zr_csr *u, const zr_csr_in *in, uint32_t addr, int *err) {
  *err = 0;
  int sh = shadow_index(addr);
  if (sh >= 0) return u->shadow[sh];
  int c = tap_word(addr);
  if (c >= 0) {
    if (c >= ZR_NCOEF) {
      *err = 1;
      return 0;
    }
    return zr_upd_snap_word(u->upd, c);
  }
  switch (addr) {
    case REG_ID:
      return ZR_ID;
    case REG_CONFIG:
      return (uint32_t)u->lanes | (uint32_t)u->upd_lanes << 8;
    case REG_CMD:
    case REG_CMT_CTRL:
      return 0;
    case REG_STATUS:
      return status_word(u, in);
    case REG_INDEX_LO:
      return (uint32_t)input_index(u);
    case REG_INDEX_HI:
      return u->index_hi;
    case REG_INT_STATUS:
      return u->int_status;
    case REG_INT_ENABLE:
      return u->int_enable;
    case REG_CNT_TAP_SAT:
      return u->cnt_tap_sat;
    case REG_CNT_TR_SAT:
      return u->cnt_tr_sat;
    case REG_CNT_SLIP:
      return u->cnt_slip;
    case REG_SLIP_IDX_LO:
      return (uint32_t)in->slip_idx;
    case REG_SLIP_IDX_HI:
      return u->slip_hi;
    case REG_FE_POW:
      return u->fe_pow;
    case REG_TR_FINE:
      return (uint32_t)in->tr_fine & 0xFFFFu;
    case REG_FOE_FREQ:
      return (uint32_t)in->foe_freq & 0xFFFFu;
    case REG_SNAP_SEQ:
      return (uint32_t)in->upd.snap_seq & 0xFFFFu;
    case REG_TAP_EPOCH:
      return (uint32_t)in->upd.epoch & ZR_EPOCH_MASK;
    case REG_CNT_FE_SAT:
      return u->cnt_fe_sat;
    case REG_MON_SNR_X:
      return (uint32_t)in->mon.snr[0] & 0xFFFFu;
    case REG_MON_SNR_Y:
      return (uint32_t)in->mon.snr[1] & 0xFFFFu;
    case REG_MON_ERR_POW_X:
      return in->mon.err_pow[0];
    case REG_MON_ERR_POW_Y:
      return in->mon.err_pow[1];
    case REG_MON_SIG_POW_X:
      return in->mon.sig_pow[0];
    case REG_MON_SIG_POW_Y:
      return in->mon.sig_pow[1];
    case REG_MON_LLR_SCALE:
      return (uint32_t)in->mon.llr_scale & 0xFFu;
    case REG_MON_ACT:
      return ((uint32_t)in->mon.tr_act & 0xFFFFu) | ((uint32_t)in->mon.blk_slips & 0xFFFFu) << 16;
    case REG_MON_SNR_SEQ:
      return (uint32_t)in->mon.snr_seq & 0xFFFFu;
    default:
      if (addr >= REG_CNT64_BASE && addr < REG_CNT64_END) {
        int n = (int)(addr - REG_CNT64_BASE) >> 3;
        return (addr & 4) ? u->cnt64_hi[n] : (uint32_t)u->cnt64[n];
      }
      *err = 1;
      return 0;
  }
}

/* Decide whether a write is refused, from the state in the access phase */
static int write_refused(const zr_csr *u, uint32_t addr, uint32_t wdata, uint32_t strb) {
  int sh = shadow_index(addr);
  if (sh >= 0) {
    if (locked(u)) return 1;
    if (sh == SH_UPD_CTRL) {
      uint32_t next = merge(u->shadow[sh], wdata, strb, shadow_regs[sh].mask);
      if ((1 << field(next, 0, ZR_MSEL_W)) > u->upd_lanes) return 1;
    }
    return 0;
  }
  int c = tap_word(addr);
  if (c >= 0) return c >= ZR_NCOEF || locked(u) || (strb & 0xF) != 0xF;
  switch (addr) {
    case REG_CMD:
    case REG_INT_STATUS:
    case REG_INT_ENABLE:
      return 0;
    case REG_CMT_CTRL: {
      if (!(strb & 1)) return 0;
      int arm = wdata & CMT_ARM, cancel = wdata & CMT_CANCEL;
      if (arm && cancel) return 1;
      if (arm) {
        if (locked(u)) return 1;
        if (wdata & CMT_NEXT) return 0;
        return commit_index(u) < input_index(u) + 3 * (uint64_t)u->lanes;
      }
      if (cancel) {
        int cmt, off, scmt, soff;
        markers(u, &cmt, &off, &scmt, &soff);
        return !u->armed || cmt || scmt;
      }
      return 0;
    }
    default:
      return 1;
  }
}

int zr_csr_apb(zr_csr *u, const zr_csr_in *in, int write, uint32_t addr,
               uint32_t wdata, uint32_t strb, uint32_t *rdata) {
  addr &= 0xFFCu;
  *rdata = 0;
  if (u->xfer.valid)
    fprintf(stderr, "zr_model: a second APB transfer before the same edge replaces the first\n");
  u->xfer.valid = 1;
  u->xfer.write = write;
  u->xfer.refused = 0;
  u->xfer.addr = addr;
  u->xfer.wdata = wdata;
  u->xfer.strb = strb & 0xF;
  if (!write) {
    int err;
    uint32_t v = read_reg(u, in, addr, &err);
    if (err) u->xfer.valid = 0;
    *rdata = err ? 0 : v;
    return err;
  }
  int err = write_refused(u, addr, wdata, strb & 0xF);

  /* Keep refused arms and cancels, which still set status bits */
  if (err && addr == REG_CMT_CTRL && (strb & 1) && !((wdata & CMT_ARM) && (wdata & CMT_CANCEL))) {
    u->xfer.refused = 1;
    return err;
  }
  if (err) u->xfer.valid = 0;
  return err;
}

static uint32_t sat_add(uint32_t acc, uint32_t x) {
  uint64_t s = (uint64_t)acc + x;
  return s > 0xFFFFFFFFu ? 0xFFFFFFFFu : (uint32_t)s;
}

/* Apply the transfer of this edge. Returns the interrupt bits it raises. */
static uint32_t apply_xfer(zr_csr *u, const zr_csr_in *in, zr_csr_out *out,
                           int *reacq, int *cnt_clr, uint32_t *int_clear) {
  csr_xfer *x = &u->xfer;
  uint32_t raise = 0;
  if (!x->valid) return 0;
  x->valid = 0;

  if (!x->write) {
    if (x->addr == REG_INDEX_LO) u->index_hi = (uint32_t)(input_index(u) >> 32);
    if (x->addr == REG_SLIP_IDX_LO) u->slip_hi = (uint32_t)(in->slip_idx >> 32);
    if (x->addr >= REG_CNT64_BASE && x->addr < REG_CNT64_END && !(x->addr & 4)) {
      int n = (int)(x->addr - REG_CNT64_BASE) >> 3;
      u->cnt64_hi[n] = (uint32_t)(u->cnt64[n] >> 32);
    }
    return 0;
  }

  /* Set the refusal status */
  if (x->refused) {
    if (x->wdata & CMT_ARM) {
      u->arm_refused = 1;
      raise |= INT_CMT_FAIL;
    } else {
      u->cancel_refused = 1;
    }
    return raise;
  }

  int sh = shadow_index(x->addr);
  if (sh >= 0) {
    u->shadow[sh] = merge(u->shadow[sh], x->wdata, x->strb, shadow_regs[sh].mask);
    return 0;
  }
  int c = tap_word(x->addr);
  if (c >= 0) {
    out->cmd.we = 1;
    out->cmd.addr = c;
    out->cmd.wdata = x->wdata;
    return 0;
  }
  switch (x->addr) {
    case REG_CMD:
      if (x->strb & 1) {
        if (x->wdata & CMD_REACQ) *reacq = 1;
        if (x->wdata & CMD_SNAP) out->cmd.snap = 1;
        if (x->wdata & CMD_CNT_CLR) *cnt_clr = 1;
      }
      break;
    case REG_INT_STATUS:
      *int_clear = merge(0, x->wdata, x->strb, INT_MASK);
      break;
    case REG_INT_ENABLE:
      u->int_enable = merge(u->int_enable, x->wdata, x->strb, INT_MASK);
      break;
    case REG_CMT_CTRL:
      if (!(x->strb & 1)) break;
      if (x->wdata & CMT_ARM) {
        if (x->wdata & CMT_NEXT) {
          uint64_t s = input_index(u) + 3 * (uint64_t)u->lanes;
          u->shadow[SH_CMT_IDX_LO] = (uint32_t)s;
          u->shadow[SH_CMT_IDX_HI] = (uint32_t)(s >> 32);
        }
        u->armed = 1;
        u->marked = 0;
        u->done = 0;
        u->arm_refused = 0;
        u->pre = (x->wdata & CMT_PRE) != 0;
        u->cmt_s = commit_index(u);
        u->cmt_placed = 0;
        u->scmt_placed = 0;
      } else if (x->wdata & CMT_CANCEL) {
        u->armed = 0;
        u->cancel_refused = 0;
        raise |= INT_CMT_FAIL;
      }
      break;
    default:
      break;
  }
  return raise;
}

void zr_csr_step(zr_csr *u, const zr_csr_in *in, zr_csr_out *out) {
  uint32_t raise = 0;
  uint32_t int_clear = 0;
  int reacq = 0, cnt_clr = 0;
  uint32_t irq_cause = u->int_status & u->int_enable;

  *out = u->out;
  out->cmd.snap = 0;
  out->cmd.we = 0;
  out->ready = 1;

  /* Complete the commit when its marker has left zr_dmap and it has been in
     flight for ZR_LAT_TOTAL cycles since its cmt beat */
  if (u->marked && u->cmt_placed) {
    if (u->flight > 0) u->flight--;
    if (in->dmap_sb.vld && in->dmap_sb.cmt) u->drain_seen = 1;
    if (u->drain_seen && u->flight == 0) {
      u->marked = 0;
      u->done = 1;
      raise |= INT_CMT_DONE;
    }
  }

  /* Mark the next input beat */
  zr_sb sb;
  memset(&sb, 0, sizeof(sb));
  sb.vld = 1;
  markers(u, &sb.cmt, &sb.off, &sb.scmt, &sb.soff);
  if (sb.cmt) {
    sb.pre = u->pre;
    u->cmt_placed = 1;
    u->flight = ZR_LAT_TOTAL_L(u->lanes) + 1;
    u->drain_seen = 0;
  }
  if (sb.scmt) u->scmt_placed = 1;
  if (sb.cmt || sb.scmt) {
    u->armed = 0;
    u->marked = 1;
  }
  if (u->reacq_pending && !sb.cmt) {
    sb.reacq = 1;
    u->reacq_pending = 0;
  }

  /* Count a reacquisition once, at the first beat of its run */
  if (sb.reacq && !u->reacq_last) u->cnt64[CNT64_REACQ]++;
  if (!sb.cmt) u->reacq_last = sb.reacq;

  /* Apply the host transfer */
  raise |= apply_xfer(u, in, out, &reacq, &cnt_clr, &int_clear);
  if (reacq || in->mon.los) u->reacq_pending = 1;

  out->sb = sb;
  out->beat = u->next_beat;
  u->next_beat++;

  /* Update counters and readouts */
  if (cnt_clr) {
    u->cnt_tap_sat = u->cnt_tr_sat = u->cnt_slip = 0;
    u->cnt_fe_sat = 0;
  } else {
    u->cnt_tap_sat = sat_add(u->cnt_tap_sat, (uint32_t)in->upd.sat_cnt);
    u->cnt_tr_sat = sat_add(u->cnt_tr_sat, in->tr_sat ? 1u : 0u);
    u->cnt_slip = sat_add(u->cnt_slip, u->car_acquired ? (uint32_t)in->slip_cnt : 0u);
    u->cnt_fe_sat = sat_add(u->cnt_fe_sat, (uint32_t)in->fe_sat);
  }
  if (in->fe_sb.vld) u->fe_pow = (uint32_t)in->fe_pow & 0xFFFFFFu;

  /* Count the monitor events */
  const zr_mon_out *mon = &in->mon;
  int locks = mon->eq_lock | mon->car_lock << 1 | mon->tim_lock << 2;
  if (in->dmap_sb.vld) u->cnt64[CNT64_SYM] += (uint64_t)u->lanes;
  if (mon->los && !u->mon_last[0]) u->cnt64[CNT64_LOS]++;
  if (mon->sing_req) u->cnt64[CNT64_SING]++;
  if (locks & ~u->mon_last[1]) raise |= INT_LOCK;
  if (~locks & u->mon_last[1]) raise |= INT_UNLOCK;
  if (mon->los && !u->mon_last[0]) raise |= INT_LOS;
  if (!mon->los && u->mon_last[0]) raise |= INT_LOS_END;
  if (mon->sing_req) raise |= INT_SING;
  if (mon->snr_stb) raise |= INT_SNR;
  u->mon_last[0] = mon->los;
  u->mon_last[1] = locks;

  /* Raise interrupts, events before clears */
  if (in->upd.sat_cnt) raise |= INT_TAP_SAT;
  if (in->tr_sat) raise |= INT_TR_SAT;
  if (in->slip_cnt && u->car_acquired) raise |= INT_SLIP;

  /* Hold the carrier acquired from a rising lock until a reacquisition reaches dmap_sb */
  if (in->dmap_sb.vld && in->dmap_sb.reacq)
    u->car_acquired = 0;
  else if (in->mon.car_lock && !u->car_last)
    u->car_acquired = 1;
  u->car_last = in->mon.car_lock;
  if (in->fe_sat) raise |= INT_FE_SAT;
  u->int_status = (u->int_status & ~int_clear) | raise;
  out->irq = irq_cause != 0;

  drive_cfg(u, &out->cfg);
  u->out = *out;
}
