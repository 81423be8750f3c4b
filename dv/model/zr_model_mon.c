/* Reference model of zr_mon */
#include <stdlib.h>
#include <string.h>

#include "zr_model_int.h"

/* Cycles from a restart on csr_sb to the singularity block stage, one
 * before zr_upd writes it to the tap register */
#define MON_EARLY_SING (ZR_LAT_FE + ZR_LAT_TR + ZR_LAT_WIN - ZR_LAT_DIST - 2)

/* Cycles from a stream's port to its block stage */
#define MON_STAGE_CPR 8
#define MON_STAGE_MIMO 8
#define MON_STAGE_TR 1

/* Cycles from the block stage of the last beat to each output */
#define MON_SING_EVAL 4
#define MON_DLY_TR 2
#define MON_DLY_POW 2
#define MON_DLY_LOCK 3
#define MON_DLY_SNR 16
#define MON_MAX_EVENTS 64
#define MON_MIN_BLK 6

typedef struct {
  int blk;
  int los_en;
  int sing_en;
  int lock_n;
  int unlock_n;
  int los_lo;
  int los_hi;
  int los_on;
  int los_off;
  int eq_thr;
  int slip_max;
  int tr_thr;
  int sing_thr;
  int sing_hold;
  int llr_gain;
} mon_cfg;

enum { EV_POW, EV_LOCK, EV_SNR, EV_TR_ACT, EV_TIM_LOCK };

/* An output change on its way, visible from cycle due */
typedef struct {
  uint64_t due;
  int kind;
  uint32_t err_pow[2];
  uint32_t sig_pow[2];
  int slips;
  int good[2];
  int snr[2];
  int value;
} mon_event;

typedef struct {
  int state;
  int run;
} mon_lock;

/* A block in progress on one stream */
typedef struct {
  int open;
  int beats;
  mon_cfg cfg;
  int64_t sum[4];
  int sat;
} mon_block;

/* Sums of one beat on its way to the block stage */
typedef struct {
  zr_sb sb;
  int64_t sum[4];
  int slips;
  int mu;
  int sat;
} mon_beat;

struct zr_mon {
  int lanes;
  uint64_t cyc;
  mon_cfg active;
  int fmt;

  int los;
  int los_run;

  mon_block snr_blk;
  mon_block tr_blk;
  mon_block sing_blk;
  mon_lock lock[3];

  zr_pipe cpr_pipe;
  zr_pipe tr_pipe;
  zr_pipe sing_pipe;
  int mu1;
  int mu2;
  int mu_hist;
  int hold;
  int sing_pending;
  uint64_t sing_due;
  int sing_singular;
  uint32_t early;
  int estimated;
  int gain_cmt;

  mon_event ev[MON_MAX_EVENTS];
  int nev;
  zr_mon_out out;
};

enum { LOCK_EQ, LOCK_CAR, LOCK_TIM };

zr_mon *zr_mon_new(int lanes) {
  zr_mon *u = calloc(1, sizeof(*u));
  u->lanes = lanes;
  zr_pipe_init(&u->cpr_pipe, sizeof(mon_beat), MON_STAGE_CPR);
  zr_pipe_init(&u->tr_pipe, sizeof(mon_beat), MON_STAGE_TR);
  zr_pipe_init(&u->sing_pipe, sizeof(mon_beat), MON_STAGE_MIMO);
  return u;
}

void zr_mon_free(zr_mon *u) {
  if (!u) return;
  zr_pipe_free(&u->cpr_pipe);
  zr_pipe_free(&u->tr_pipe);
  zr_pipe_free(&u->sing_pipe);
  free(u);
}

static void take_cfg(const zr_cfg *c, mon_cfg *m) {
  m->blk = c->mon_blk;
  m->los_en = c->mon_los_en;
  m->sing_en = c->mon_sing_en;
  m->lock_n = c->mon_lock_n;
  m->unlock_n = c->mon_unlock_n;
  m->los_lo = c->mon_los_lo;
  m->los_hi = c->mon_los_hi;
  m->los_on = c->mon_los_on;
  m->los_off = c->mon_los_off;
  m->eq_thr = c->mon_eq_thr;
  m->slip_max = c->mon_slip_max;
  m->tr_thr = c->mon_tr_thr;
  m->sing_thr = c->mon_sing_thr;
  m->sing_hold = c->mon_sing_hold;
  m->llr_gain = c->mon_llr_gain;
}

void zr_mon_reset(zr_mon *u, zr_mon_out *out) {
  int lanes = u->lanes;
  zr_pipe pipes[3] = {u->cpr_pipe, u->tr_pipe, u->sing_pipe};
  memset(u, 0, sizeof(*u));
  u->lanes = lanes;
  u->cpr_pipe = pipes[0];
  u->tr_pipe = pipes[1];
  u->sing_pipe = pipes[2];

  mon_beat idle;
  memset(&idle, 0, sizeof(idle));
  zr_pipe_clear(&u->cpr_pipe, &idle);
  zr_pipe_clear(&u->tr_pipe, &idle);
  zr_pipe_clear(&u->sing_pipe, &idle);

  u->active.blk = ZR_RST_MON_BLK;
  u->active.los_en = ZR_RST_MON_LOS_EN;
  u->active.sing_en = ZR_RST_MON_SING_EN;
  u->active.lock_n = ZR_RST_MON_LOCK_N;
  u->active.unlock_n = ZR_RST_MON_UNLOCK_N;
  u->active.los_lo = ZR_RST_MON_LOS_LO;
  u->active.los_hi = ZR_RST_MON_LOS_HI;
  u->active.los_on = ZR_RST_MON_LOS_ON;
  u->active.los_off = ZR_RST_MON_LOS_OFF;
  u->active.eq_thr = ZR_RST_MON_EQ_THR;
  u->active.slip_max = ZR_RST_MON_SLIP_MAX;
  u->active.tr_thr = ZR_RST_MON_TR_THR;
  u->active.sing_thr = ZR_RST_MON_SING_THR;
  u->active.sing_hold = ZR_RST_MON_SING_HOLD;
  u->active.llr_gain = ZR_RST_MON_LLR_GAIN;
  u->gain_cmt = ZR_RST_MON_LLR_GAIN;
  u->fmt = ZR_RST_FMT;
  u->hold = ZR_RST_MON_SING_HOLD;

  u->out.llr_scale = ZR_RST_LLR_SCALE;
  u->out.llr_scale_cmt = ZR_RST_LLR_SCALE;
  u->out.sing_hold = 1;
  *out = u->out;
}

static int at_least_one(int n) { return n ? n : 1; }

static int block_log(const mon_cfg *c) { return c->blk < MON_MIN_BLK ? MON_MIN_BLK : c->blk; }

static void block_open(mon_block *b, const mon_cfg *active) {
  memset(b, 0, sizeof(*b));
  b->open = 1;
  b->cfg = *active;
}

static void schedule(zr_mon *u, const mon_event *ev) {
  if (u->nev >= MON_MAX_EVENTS) {
    fprintf(stderr, "zr_model: zr_mon event queue full\n");
    return;
  }
  u->ev[u->nev++] = *ev;
}

/* Drop the lock evaluations of one kind that have not been applied */
static void drop_events(zr_mon *u, int kind) {
  int k = 0;
  for (int i = 0; i < u->nev; i++)
    if (u->ev[i].kind != kind) u->ev[k++] = u->ev[i];
  u->nev = k;
}

static void lock_eval(mon_lock *l, int good, const mon_cfg *c) {
  int lock_n = c->lock_n, unlock_n = c->unlock_n;
  if (!l->state) {
    l->run = good ? l->run + 1 : 0;
    if (l->run >= at_least_one(lock_n)) {
      l->state = 1;
      l->run = 0;
    }
  } else {
    l->run = good ? 0 : l->run + 1;
    if (l->run >= at_least_one(unlock_n)) {
      l->state = 0;
      l->run = 0;
    }
  }
}

static int clz32(uint32_t v) {
  int n = 0;
  while (!(v & 0x80000000u)) {
    v <<= 1;
    n++;
  }
  return n;
}

static uint32_t sat32(int64_t v) { return v > 0xFFFFFFFFll ? 0xFFFFFFFFu : (uint32_t)v; }

/* SNR in Q10.6 from the per-beat powers, through the serial reciprocal */
static int snr_q6(uint32_t pe, uint32_t ps) {
  if (pe == 0) return 65535;
  int n = clz32(pe);
  uint64_t en = (uint64_t)pe << n;
  uint64_t r = ((uint64_t)1 << 47) / en;
  if (r > 65535) r = 65535;
  uint64_t p = (uint64_t)ps * r;
  uint64_t snr = (p + ((uint64_t)1 << (40 - n))) >> (41 - n);
  return snr > 65535 ? 65535 : (int)snr;
}

/* LLR scale of a gain from the SNR of both polarizations */
static int llr_scale_of(int gain, const int snr[2]) {
  int64_t v = ((int64_t)gain * (snr[0] + snr[1]) + (1 << 14)) >> 15;
  return v > 255 ? 255 : (int)v;
}

/* Hard decision of one axis, as zr_dmap slices it */
static int decide(int v, int fmt) {
  if (fmt == ZR_FMT_QPSK) return v >= 0 ? 288 : -288;
  if (v >= 256) return 384;
  if (v >= 0) return 128;
  if (v > -256) return -128;
  return -384;
}

/* Sums of the beat on cpr_*, with the format of each lane */
static void cpr_beat(zr_mon *u, const zr_back_out *cpr, const zr_cfg *cfg, mon_beat *mb) {
  const zr_sb *sb = &cpr->cpr_sb;
  memset(mb, 0, sizeof(*mb));
  mb->sb = *sb;
  if (!sb->vld) return;
  for (int j = 0; j < u->lanes; j++) {
    int fmt = sb->cmt && j >= sb->off ? cfg->fmt : u->fmt;
    for (int pol = 0; pol < 2; pol++) {
      int i = cpr->cpr_v[pol][0][j], q = cpr->cpr_v[pol][1][j];
      int di = decide(i, fmt), dq = decide(q, fmt);
      mb->sum[pol] += (int64_t)(i - di) * (i - di) + (int64_t)(q - dq) * (q - dq);
      mb->sum[2 + pol] += (int64_t)di * di + (int64_t)dq * dq;
    }
  }
  mb->slips = cpr->slip_cnt;
}

/* SNR, power and carrier lock at the block stage of cpr_* */
static void snr_stage(zr_mon *u, const mon_beat *mb) {
  if (!mb->sb.vld) return;
  mon_block *b = &u->snr_blk;

  if (mb->sb.reacq) {
    b->open = 0;
    u->lock[LOCK_EQ].state = u->lock[LOCK_EQ].run = 0;
    u->lock[LOCK_CAR].state = u->lock[LOCK_CAR].run = 0;
    drop_events(u, EV_LOCK);
  }
  if (!b->open) block_open(b, &u->active);
  for (int k = 0; k < 4; k++) b->sum[k] += mb->sum[k];
  b->sat += mb->slips;
  if (++b->beats < (1 << block_log(&b->cfg))) return;

  /* Finish the block and send its results down the pipeline */
  int shift = block_log(&b->cfg);
  mon_event ev;
  memset(&ev, 0, sizeof(ev));
  for (int pol = 0; pol < 2; pol++) {
    ev.err_pow[pol] = sat32(b->sum[pol] >> shift);
    ev.sig_pow[pol] = sat32(b->sum[2 + pol] >> shift);
    ev.snr[pol] = snr_q6(ev.err_pow[pol], ev.sig_pow[pol]);
  }
  ev.slips = b->sat > 65535 ? 65535 : b->sat;
  ev.good[0] = 1;
  for (int pol = 0; pol < 2; pol++)
    if (!(256 * (int64_t)ev.err_pow[pol] < (int64_t)b->cfg.eq_thr * ev.sig_pow[pol])) ev.good[0] = 0;
  ev.good[1] = b->sat <= b->cfg.slip_max;

  ev.kind = EV_POW;
  ev.due = u->cyc + MON_DLY_POW;
  schedule(u, &ev);
  ev.kind = EV_LOCK;
  ev.due = u->cyc + MON_DLY_LOCK;
  schedule(u, &ev);
  ev.kind = EV_SNR;
  ev.due = u->cyc + MON_DLY_SNR;
  schedule(u, &ev);
  b->open = 0;
}

/* Timing activity and timing lock at the block stage of tr_* */
static void tr_stage(zr_mon *u, const mon_beat *mb) {
  if (!mb->sb.vld) return;
  mon_block *b = &u->tr_blk;

  if (mb->sb.reacq) {
    b->open = 0;
    u->mu_hist = 0;
    u->lock[LOCK_TIM].state = u->lock[LOCK_TIM].run = 0;
    drop_events(u, EV_TIM_LOCK);
  }
  if (!b->open) block_open(b, &u->active);

  /* Add the second difference of the fine phase, history across blocks */
  if (u->mu_hist >= 2) {
    int64_t term = (int64_t)mb->mu - 2 * (int64_t)u->mu1 + u->mu2;
    b->sum[0] += term < 0 ? -term : term;
  }
  u->mu2 = u->mu1;
  u->mu1 = mb->mu;
  if (u->mu_hist < 2) u->mu_hist++;
  b->sat |= mb->sat;
  if (++b->beats < (1 << block_log(&b->cfg))) return;

  mon_event ev;
  memset(&ev, 0, sizeof(ev));
  int64_t act = b->sum[0] >> block_log(&b->cfg);
  ev.value = act > 65535 ? 65535 : (int)act;
  ev.good[0] = ev.value <= b->cfg.tr_thr && !b->sat;
  ev.due = u->cyc + MON_DLY_TR;
  ev.kind = EV_TR_ACT;
  schedule(u, &ev);
  ev.kind = EV_TIM_LOCK;
  schedule(u, &ev);
  b->open = 0;
}

/* Cross and self products of the two equalizer outputs */
static void mimo_beat(zr_mon *u, const zr_sym_beat *beat, mon_beat *mb) {
  memset(mb, 0, sizeof(*mb));
  mb->sb = beat->sb;
  if (!beat->sb.vld) return;
  for (int j = 0; j < u->lanes; j++) {
    int64_t xi = beat->v[ZR_XI][j], xq = beat->v[ZR_XQ][j];
    int64_t yi = beat->v[ZR_YI][j], yq = beat->v[ZR_YQ][j];
    mb->sum[0] += xi * yi + xq * yq;
    mb->sum[1] += xq * yi - xi * yq;
    mb->sum[2] += xi * xi + xq * xq;
    mb->sum[3] += yi * yi + yq * yq;
  }
}

/* Singularity at the block stage of mimo_* */
static void sing_stage(zr_mon *u, const mon_beat *mb) {
  const zr_sb *sb = &mb->sb;
  mon_block *b = &u->sing_blk;
  int enter = 0;

  int early = (u->early >> MON_EARLY_SING) & 1;
  if (early || (sb->vld && (sb->reacq || (sb->cmt && sb->pre)))) {
    b->open = 0;
    u->sing_pending = 0;
    u->hold = u->active.sing_hold;
  } else if (sb->vld) {
    if (u->hold > 0) {
      u->hold--;
    } else {
      enter = 1;
    }
  }

  if (enter) {
    if (!b->open) block_open(b, &u->active);
    for (int k = 0; k < 4; k++) b->sum[k] += mb->sum[k];
    if (++b->beats >= (1 << block_log(&b->cfg))) {
      uint64_t both = (uint64_t)(b->sum[2] | b->sum[3]);
      int len = 0;
      while (both >> len) len++;
      int s = len > 16 ? len - 16 : 0;
      int64_t cr = b->sum[0] >> s, ci = b->sum[1] >> s;
      int64_t px = b->sum[2] >> s, py = b->sum[3] >> s;
      u->sing_pending = 1;
      u->sing_due = u->cyc + MON_SING_EVAL;
      u->sing_singular = b->cfg.sing_en && 256 * (cr * cr + ci * ci) > b->cfg.sing_thr * px * py;
      b->open = 0;
    }
  }

  /* Evaluate the finished block four cycles later */
  u->out.sing_req = 0;
  if (u->sing_pending && u->sing_due == u->cyc) {
    u->sing_pending = 0;
    if (u->sing_singular) {
      u->out.sing_req = 1;
      u->hold = u->active.sing_hold;
      b->open = 0;
    }
  }
  u->out.sing_hold = u->hold > 0;
}

/* Loss of signal on fe_*, with the active settings */
static void los_stream(zr_mon *u, const zr_mon_in *in) {
  const mon_cfg *c = &u->active;
  if (!c->los_en) {
    u->los = 0;
    u->los_run = 0;
    return;
  }
  if (!in->fe_sb.vld) return;
  int64_t pow = (uint32_t)in->fe_pow & 0xFFFFFF;
  if (!u->los) {
    if (pow < (int64_t)c->los_lo * u->lanes) {
      if (++u->los_run >= at_least_one(c->los_on)) {
        u->los = 1;
        u->los_run = 0;
      }
    } else {
      u->los_run = 0;
    }
  } else {
    if (pow > (int64_t)c->los_hi * u->lanes) {
      if (++u->los_run >= at_least_one(c->los_off)) {
        u->los = 0;
        u->los_run = 0;
      }
    } else {
      u->los_run = 0;
    }
  }
}

/* Apply the output changes that become visible in the next cycle */
static void apply_events(zr_mon *u) {
  uint64_t next = u->cyc + 1;
  int k = 0;
  u->out.snr_stb = 0;
  for (int i = 0; i < u->nev; i++) {
    mon_event *ev = &u->ev[i];
    if (ev->due != next) {
      u->ev[k++] = *ev;
      continue;
    }
    switch (ev->kind) {
      case EV_POW:
        for (int pol = 0; pol < 2; pol++) {
          u->out.err_pow[pol] = ev->err_pow[pol];
          u->out.sig_pow[pol] = ev->sig_pow[pol];
        }
        u->out.blk_slips = ev->slips;
        break;
      case EV_LOCK:
        lock_eval(&u->lock[LOCK_EQ], ev->good[0], &u->active);
        lock_eval(&u->lock[LOCK_CAR], ev->good[1], &u->active);
        break;
      case EV_SNR:
        u->out.snr[0] = ev->snr[0];
        u->out.snr[1] = ev->snr[1];
        u->out.snr_seq = (u->out.snr_seq + 1) & 0xFFFF;
        u->out.snr_stb = 1;
        break;
      case EV_TR_ACT:
        u->out.tr_act = ev->value;
        break;
      case EV_TIM_LOCK:
        lock_eval(&u->lock[LOCK_TIM], ev->good[0], &u->active);
        break;
      default:
        break;
    }
  }
  u->nev = k;
}

void zr_mon_step(zr_mon *u, const zr_mon_in *in, const zr_cfg *cfg, zr_mon_out *out) {
  /* Watch the input power */
  los_stream(u, in);

  /* Take each stream's beat to its block stage */
  mon_beat port, stage;
  memset(&port, 0, sizeof(port));
  port.sb = in->tr_sb;
  port.mu = (int16_t)in->tr_fine;
  port.sat = in->tr_sat != 0;
  zr_pipe_shift(&u->tr_pipe, &port, &stage);
  tr_stage(u, &stage);
  cpr_beat(u, in->cpr, cfg, &port);
  zr_pipe_shift(&u->cpr_pipe, &port, &stage);
  snr_stage(u, &stage);
  const zr_sb *early = &in->csr_sb;
  u->early = u->early << 1 | (early->vld && (early->reacq || (early->cmt && early->pre)));
  mimo_beat(u, in->mimo, &port);
  zr_pipe_shift(&u->sing_pipe, &port, &stage);
  sing_stage(u, &stage);

  /* Scale the SNR on the ports by the gain of the next cycle and the committed gain.
   * zr_mon_snr registers the committed gain, which the bank holds from the arm
   * of a commit to its completion. */
  const zr_sb *sb = &in->cpr->cpr_sb;
  int gain_cmt = u->gain_cmt;
  int gain_next = sb->vld && sb->cmt ? gain_cmt : u->active.llr_gain;
  u->gain_cmt = cfg->mon_llr_gain;
  u->estimated |= u->out.snr_stb;
  int scale = ZR_RST_LLR_SCALE, scale_cmt = ZR_RST_LLR_SCALE;
  if (u->estimated) {
    scale = llr_scale_of(gain_next, u->out.snr);
    scale_cmt = llr_scale_of(gain_cmt, u->out.snr);
  }

  apply_events(u);
  u->out.llr_scale = scale;
  u->out.llr_scale_cmt = scale_cmt;
  u->out.los = u->los;
  u->out.eq_lock = u->lock[LOCK_EQ].state;
  u->out.car_lock = u->lock[LOCK_CAR].state;
  u->out.tim_lock = u->lock[LOCK_TIM].state;

  /* Take the settings and the format behind the commit marker */
  if (sb->vld && sb->cmt) {
    take_cfg(cfg, &u->active);
    u->fmt = cfg->fmt;
  }

  u->cyc++;
  *out = u->out;
}
