/* Reference model of zr_foe, zr_cpr and zr_dmap */
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "zr_model_back.h"
#include "zr_params_gen.h"

#define BK_PI 3.14159265358979323846
#define BK_RING 64
#define BK_RING_MASK (BK_RING - 1)
#define BK_SUBS 4
#define BK_PHASES 32
#define BK_CORDIC_ITER 16
#define BK_FOE_TO_FREQ 32
#define BK_MAX_PEND 64
#define BK_FOE_GEAR_MAX 15
#define BK_FOE_FINE_GEAR 3
#define BK_FOE_LAG_SHIFT(lanes) ((lanes) >= 8 ? 2 : 1)
#define BK_FOE_RING_INNER 98304
#define BK_FOE_RING_OUTER 229376

/* Shape of the BPS metric and slip reference, as the localparams of zr_cpr */
#define BK_GROUP 4
#define BK_GROUPS (ZR_MAX_LANES / BK_GROUP)
#define BK_CPR_RING 64
#ifndef BK_CPR_METRIC_MASK
#define BK_CPR_METRIC_MASK 0xf
#endif
#ifndef BK_CPR_REF_SHIFT
#define BK_CPR_REF_SHIFT 5
#endif
#define BK_CPR_RATE_SHIFT 7
#define BK_CPR_SLIP_HOLD 64
#define BK_CPR_ERR_MAX 31
#define BK_CPR_RATE_W 20
#define BK_CPR_FIXED 11
#define BK_CPR_AHEAD(lanes) (ZR_LAT_CPR_L(lanes) - BK_CPR_FIXED)

typedef struct {
  int v[2][2][ZR_MAX_LANES];
  zr_sb sb;
} bk_beat;

typedef struct {
  bk_beat beat;
  int slip_cnt;
  uint64_t slip_idx;
} bk_cpr_port;

typedef struct {
  int vld;
  uint64_t idx;
  int hard[2][ZR_MAX_LANES];
  int llr[2][ZR_MAX_LANES][4];
  zr_sb sb;
} bk_fec_port;

/* A block result on its way through the CORDIC to F */
typedef struct {
  uint64_t due;
  int theta;
  int alpha;
  int fine;
} bk_pend;

/* A beat held by zr_cpr until the beats after it complete its windows */
typedef struct {
  bk_beat beat;
  int fmt[ZR_MAX_LANES];
  int en[ZR_MAX_LANES];
  int thr[BK_GROUPS];
  uint64_t count;
  int metric[2][BK_GROUPS][BK_PHASES];
} bk_cpr_beat;

typedef struct {
  int q;
  int tp;
  int first;
  int ref;
  int rate;
  int shift;
  int hold;
  int pend;
  int pend_vld;
} bk_unwrap;

struct zr_back {
  int lanes;
  uint64_t cyc;

  /* output ports by cycle */
  bk_beat foe_port[BK_RING];
  bk_cpr_port cpr_port[BK_RING];
  bk_fec_port fec_port[BK_RING];

  /* zr_foe */
  int foe_en;
  int foe_avg;
  int foe_alpha;
  int foe_fmt;
  int foe_load_next;
  int64_t foe_f;
  int64_t foe_p;
  int64_t blk_re;
  int64_t blk_im;
  int blk_count;
  int blk_en;
  int blk_alpha;
  int blk_fine;
  int foe_fine;
  bk_pend pend[BK_MAX_PEND];
  int npend;
  int gear;
  int gear_count;
  int foe_armed;
  int foe_reacq_hist;

  /* zr_cpr */
  int cpr_fmt;
  int cpr_en;
  int cpr_thr;
  bk_cpr_beat cpr_ring[BK_CPR_RING];
  bk_unwrap unwrap[2];
  uint64_t cpr_count;
  uint64_t slip_idx;

  /* zr_dmap */
  int dmap_fmt;
  int dmap_scale;
  int dmap_auto;
  int fec_vld;
  uint64_t fec_count;
};

/* Tables built once, as the chapters give them */
static int tab_ready;
static int tab_cos[256];
static int tab_sin[256];
static int tab_atan[BK_CORDIC_ITER];
static int tab_ct[BK_PHASES];
static int tab_st[BK_PHASES];

static void build_tables(void) {
  int u, i, t;
  if (tab_ready) return;
  for (u = 0; u < 256; u++) {
    tab_cos[u] = (int)floor(16384.0 * cos(2.0 * BK_PI * u / 1024.0) + 0.5);
    tab_sin[u] = (int)floor(16384.0 * sin(2.0 * BK_PI * u / 1024.0) + 0.5);
  }
  for (i = 0; i < BK_CORDIC_ITER; i++)
    tab_atan[i] = (int)floor(1048576.0 * atan(ldexp(1.0, -i)) / (2.0 * BK_PI) + 0.5);
  for (t = 0; t < BK_PHASES; t++) {
    tab_ct[t] = (tab_cos[8 * t] + 64) >> 7;
    tab_st[t] = (tab_sin[8 * t] + 64) >> 7;
  }
  tab_ready = 1;
}

/* Shift right arithmetically, whatever the compiler does with >> */
static int64_t asr(int64_t v, int n) {
  return v >= 0 ? (v >> n) : -((-v - 1) >> n) - 1;
}

static int64_t sat(int64_t v, int bits) {
  int64_t hi = ((int64_t)1 << (bits - 1)) - 1, lo = -hi - 1;
  return v > hi ? hi : v < lo ? lo : v;
}

/* Wrap to a two's complement number of the given width */
static int64_t wrap(int64_t v, int bits) {
  uint64_t mask = ((uint64_t)1 << bits) - 1, u = (uint64_t)v & mask;
  return (u >> (bits - 1)) ? (int64_t)u - ((int64_t)1 << bits) : (int64_t)u;
}

/* Look up cosine and sine of k / 1024 turn */
static void sincos_lookup(int k, int *c, int *s) {
  int u = k & 255;
  switch ((k >> 8) & 3) {
    case 0:
      *c = tab_cos[u];
      *s = tab_sin[u];
      break;
    case 1:
      *c = -tab_sin[u];
      *s = tab_cos[u];
      break;
    case 2:
      *c = -tab_cos[u];
      *s = -tab_sin[u];
      break;
    default:
      *c = tab_sin[u];
      *s = -tab_cos[u];
      break;
  }
}

/* Rotate a sample by -k / 1024 turn */
static void derotate(int a, int b, int k, int *re, int *im) {
  int c, s;
  sincos_lookup(k, &c, &s);
  *re = (int)sat(asr((int64_t)a * c + (int64_t)b * s + 8192, 14), ZR_SMP_W);
  *im = (int)sat(asr((int64_t)b * c - (int64_t)a * s + 8192, 14), ZR_SMP_W);
}

/* Angle of (x, y) in 2^-16 turn, as a 16-bit two's complement number */
static int cordic(int64_t x, int64_t y) {
  int64_t cx, cy, z;
  int i;
  if (x >= 0) {
    cx = 16 * x;
    cy = 16 * y;
    z = 0;
  } else {
    cx = -16 * x;
    cy = -16 * y;
    z = 1 << 19;
  }
  for (i = 0; i < BK_CORDIC_ITER; i++) {
    int64_t nx, ny;
    if (cy >= 0) {
      nx = cx + asr(cy, i);
      ny = cy - asr(cx, i);
      z += tab_atan[i];
    } else {
      nx = cx - asr(cy, i);
      ny = cy + asr(cx, i);
      z -= tab_atan[i];
    }
    cx = nx;
    cy = ny;
    z &= (1 << 20) - 1;
  }
  return (int)wrap(((z + 8) & ((1 << 20) - 1)) >> 4, 16);
}

zr_back *zr_back_new(int lanes) {
  zr_back *b;
  if (lanes < 4 || lanes > ZR_MAX_LANES || lanes % 4) return NULL;
  build_tables();
  b = (zr_back *)calloc(1, sizeof(*b));
  if (!b) return NULL;
  b->lanes = lanes;
  zr_back_reset(b);
  return b;
}

void zr_back_free(zr_back *b) { free(b); }

void zr_back_reset(zr_back *b) {
  int lanes = b->lanes;
  memset(b, 0, sizeof(*b));
  b->lanes = lanes;

  b->foe_en = ZR_RST_FOE_EN;
  b->foe_avg = ZR_RST_FOE_AVG;
  b->foe_alpha = ZR_RST_FOE_ALPHA;
  b->foe_fmt = ZR_RST_FMT;
  b->foe_armed = 1;

  b->cpr_fmt = ZR_RST_FMT;
  b->cpr_en = ZR_RST_CPR_EN;
  b->cpr_thr = ZR_RST_SLIP_THR;
  b->unwrap[0].first = 1;
  b->unwrap[1].first = 1;
  b->unwrap[0].hold = BK_CPR_SLIP_HOLD;
  b->unwrap[1].hold = BK_CPR_SLIP_HOLD;

  b->dmap_fmt = ZR_RST_FMT;
  b->dmap_scale = ZR_RST_LLR_SCALE;
  b->dmap_auto = ZR_RST_LLR_AUTO;
}

/* zr_foe: F as it stands from cycle cyc on */
static void foe_apply_due(zr_back *b, uint64_t cyc) {
  int i = 0;
  while (i < b->npend) {
    if (b->pend[i].due <= cyc) {
      /* Gear shift: the first updates after a restart weigh 1, 1/2, 1/2, 1/4 ... */
      int alpha = b->pend[i].alpha < b->gear ? b->pend[i].alpha : b->gear;
      int lag = b->pend[i].fine ? BK_FOE_LAG_SHIFT(b->lanes) : 0;
      int64_t diff = wrap((int64_t)b->pend[i].theta * 65536 - b->foe_f * (1 << lag), 32);
      b->foe_f = wrap(b->foe_f + asr(diff, alpha + lag), 32);
      if (b->gear < BK_FOE_GEAR_MAX && ++b->gear_count == (1 << b->gear)) {
        b->gear++;
        b->gear_count = 0;
        if (b->gear == BK_FOE_FINE_GEAR) b->foe_fine = 1;
      }
      b->pend[i] = b->pend[--b->npend];
    } else {
      i++;
    }
  }
}

/* zr_foe: z^2 and z^4 of one sample */
static void fourth_power(int a, int b, int64_t *re, int64_t *im) {
  int64_t p = sat(asr((int64_t)a * a - (int64_t)b * b + 32, 6), 16);
  int64_t q = sat(asr(2 * (int64_t)a * b + 32, 6), 16);
  *re = sat(asr(p * p - q * q + 2048, 12), 16);
  *im = sat(asr(2 * p * q + 2048, 12), 16);
}

/* zr_foe: a 16QAM symbol of the middle ring stays out of the pairs */
static int ring_kept(int a, int b, int fmt) {
  int64_t power = (int64_t)a * a + (int64_t)b * b;
  return fmt != ZR_FMT_16QAM || power < BK_FOE_RING_INNER || power >= BK_FOE_RING_OUTER;
}

static void foe_step(zr_back *b, const int z[2][2][ZR_MAX_LANES], const zr_sb *sb,
                     const zr_back_cfg *cfg, bk_beat *out) {
  int lanes = b->lanes, pol, j, i, regear, resume = 0;
  int64_t step, sum_re = 0, sum_im = 0;
  int fmt[ZR_MAX_LANES];

  /* Select the format per lane on the commit beat */
  for (j = 0; j < lanes; j++) fmt[j] = sb->cmt && j >= sb->off ? cfg->fmt : b->foe_fmt;
  if (sb->cmt) b->foe_fmt = cfg->fmt;

  /* Load the estimator settings at the first beat after the switch point */
  if (b->foe_load_next || (sb->scmt && sb->soff == 0)) {
    resume = cfg->foe_en && !b->foe_en;
    b->foe_en = cfg->foe_en;
    b->foe_avg = cfg->foe_avg;
    b->foe_alpha = cfg->foe_alpha;
    b->blk_count = 0;
    b->blk_re = 0;
    b->blk_im = 0;
  }
  b->foe_load_next = sb->scmt && sb->soff != 0;

  /*
   * Regear on the first valid RDE beat on err_* after a CMA beat, unless a
   * reacquisition on mimo_* has overtaken it
   */
  regear = b->foe_armed && cfg->err_vld && cfg->err_rde && !cfg->err_reacq && !b->foe_reacq_hist;
  regear = regear || resume;
  if (cfg->err_vld) b->foe_armed = !cfg->err_rde;
  b->foe_reacq_hist = ((b->foe_reacq_hist << 1) | sb->reacq) & ((1 << (ZR_LAT_ERR - 1)) - 1);

  /* Reacquisition and regear drop everything in flight and go back to coarse pairs */
  if (sb->reacq || regear) {
    b->npend = 0;
    b->blk_count = 0;
    b->blk_re = 0;
    b->blk_im = 0;
    b->foe_fine = 0;
  }

  /* Derotate with the NCO of this cycle */
  step = asr(b->foe_f, 10);
  out->sb = *sb;
  for (j = 0; j < lanes; j++) {
    int64_t phi = (b->foe_p + j * step) & 0xffffff;
    int k = sb->reacq ? 0 : (int)(((phi + 8192) & 0xffffff) >> 14);
    for (pol = 0; pol < 2; pol++)
      derotate(z[pol][0][j], z[pol][1][j], k, &out->v[pol][0][j], &out->v[pol][1][j]);
  }

  /* Accumulate the block and send a finished one to the CORDIC */
  if (sb->vld) {
    int lag = b->foe_fine ? 1 << BK_FOE_LAG_SHIFT(lanes) : 1;
    for (pol = 0; pol < 2; pol++) {
      for (i = 0; i + lag < lanes; i++) {
        int64_t ar, ai, cr, ci;
        if (!ring_kept(z[pol][0][i], z[pol][1][i], fmt[i]) ||
            !ring_kept(z[pol][0][i + lag], z[pol][1][i + lag], fmt[i + lag]))
          continue;
        fourth_power(z[pol][0][i + lag], z[pol][1][i + lag], &ar, &ai);
        fourth_power(z[pol][0][i], z[pol][1][i], &cr, &ci);
        sum_re += sat(asr(ar * cr + ai * ci + 512, 10), 20);
        sum_im += sat(asr(ai * cr - ar * ci + 512, 10), 20);
      }
    }

    /* A beat of the other pair set drops the partial block and starts a new one */
    if (b->blk_count != 0 && b->blk_fine != b->foe_fine) {
      b->blk_count = 0;
      b->blk_re = 0;
      b->blk_im = 0;
    }
    if (b->blk_count == 0) {
      b->blk_en = b->foe_en;
      b->blk_alpha = b->foe_alpha;
      b->blk_fine = b->foe_fine;
    }
    b->blk_re += sum_re;
    b->blk_im += sum_im;
    if (++b->blk_count == (1 << b->foe_avg)) {
      int theta = cordic(asr(b->blk_re, b->foe_avg), asr(b->blk_im, b->foe_avg));
      if (b->blk_en && b->npend < BK_MAX_PEND) {
        b->pend[b->npend].due = b->cyc + BK_FOE_TO_FREQ;
        b->pend[b->npend].theta = theta;
        b->pend[b->npend].alpha = b->blk_alpha;
        b->pend[b->npend].fine = b->blk_fine;
        b->npend++;
      }
      b->blk_count = 0;
      b->blk_re = 0;
      b->blk_im = 0;
    }
  }

  /* Advance the NCO and restart the gear */
  if (sb->reacq) {
    b->foe_f = 0;
    b->foe_p = 0;
  } else if (sb->vld) {
    b->foe_p = (b->foe_p + lanes * step) & 0xffffff;
  }
  if (sb->reacq || regear) {
    b->gear = 0;
    b->gear_count = 0;
  }
}

/* zr_cpr: distance of one axis to its nearest level, 6 fraction bits */
static int axis_error(int64_t v, int fmt) {
  int64_t e;
  if (fmt == ZR_FMT_16QAM) {
    if (v >= 64)
      e = v - 48;
    else if (v < -64)
      e = v + 48;
    else
      e = (v & 31) - 16;
  } else {
    e = v >= 0 ? v - 36 : v + 36;
  }
  return (int)(e > BK_CPR_ERR_MAX ? BK_CPR_ERR_MAX : e < -BK_CPR_ERR_MAX ? -BK_CPR_ERR_MAX : e);
}

/* zr_cpr: squared distance of one symbol at test phase t */
static int cpr_distance(int a, int b, int fmt, int t) {
  int64_t ar = sat(asr((int64_t)a + 4, 3), 9), br = sat(asr((int64_t)b + 4, 3), 9);
  int64_t u = asr(ar * tab_ct[t] + br * tab_st[t] + 64, 7);
  int64_t v = asr(br * tab_ct[t] - ar * tab_st[t] + 64, 7);
  int eu = axis_error(u, fmt), ev = axis_error(v, fmt);
  return eu * eu + ev * ev;
}

/* zr_cpr: metric D_t of every group of a beat */
static void cpr_metric(zr_back *b, bk_cpr_beat *cb) {
  int groups = b->lanes / BK_GROUP, pol, g, t, pos;
  memset(cb->metric, 0, sizeof(cb->metric));
  if (!cb->beat.sb.vld) return;
  for (pol = 0; pol < 2; pol++)
    for (g = 0; g < groups; g++)
      for (pos = 0; pos < BK_GROUP; pos++) {
        int j = g * BK_GROUP + pos;
        if (!((BK_CPR_METRIC_MASK >> pos) & 1)) continue;
        for (t = 0; t < BK_PHASES; t++)
          cb->metric[pol][g][t] +=
              cpr_distance(cb->beat.v[pol][0][j], cb->beat.v[pol][1][j], cb->fmt[j], t);
      }
}

/* zr_cpr: take a beat from foe_* with its settings and metric */
static void cpr_accept(zr_back *b, const bk_beat *in, const zr_back_cfg *cfg, bk_cpr_beat *cb) {
  int j, g;
  cb->beat = *in;

  /* Select format and enable per lane, then load the active copy */
  for (j = 0; j < b->lanes; j++) {
    int use_new = in->sb.cmt && j >= in->sb.off;
    cb->fmt[j] = use_new ? cfg->fmt : b->cpr_fmt;
    cb->en[j] = use_new ? cfg->cpr_en : b->cpr_en;
  }

  /* Select the slip threshold per group, new from the first group that starts at or after S */
  for (g = 0; g < b->lanes / BK_GROUP; g++)
    cb->thr[g] = in->sb.cmt && BK_GROUP * g >= in->sb.off ? cfg->slip_thr : b->cpr_thr;
  if (in->sb.cmt) {
    b->cpr_fmt = cfg->fmt;
    b->cpr_en = cfg->cpr_en;
    b->cpr_thr = cfg->slip_thr;
  }

  cb->count = b->cpr_count;
  if (in->sb.vld) b->cpr_count++;
  cpr_metric(b, cb);
}

/* Wrap to 7 bits, the unwrapped phase in 1/128 turn */
static int wrap7(int v) { return (int)wrap(v, 7); }

/*
 * zr_cpr: estimate, unwrap and correct beat c - ahead, whose window ends in
 * the beat that arrived in cycle c
 */
static void cpr_finish(zr_back *b, uint64_t c, bk_cpr_port *out) {
  int groups = b->lanes / BK_GROUP, ahead = BK_CPR_AHEAD(b->lanes), half = ZR_CPR_WIN_HALF;
  int pol, g, t, j, w, slips = 0, last_slip = -1;
  int64_t mid = (int64_t)c - ahead;
  const bk_cpr_beat *cb = &b->cpr_ring[(uint64_t)mid & (BK_CPR_RING - 1)];
  int theta[2][BK_GROUPS];

  out->beat.sb = cb->beat.sb;
  memset(theta, 0, sizeof(theta));

  /* Restart the unwrap on a reacquisition */
  if (cb->beat.sb.reacq)
    for (pol = 0; pol < 2; pol++) b->unwrap[pol].first = 1;

  for (pol = 0; pol < 2; pol++) {
    bk_unwrap *uw = &b->unwrap[pol];
    int best[BK_GROUPS], resid = 0, vld = mid >= 0 && cb->beat.sb.vld;

    if (vld) {
      int shift, rint;

      /* Sum the window and take the smallest phase with the smallest metric */
      for (g = 0; g < groups; g++) {
        int64_t bestm = -1;
        best[g] = 0;
        for (t = 0; t < BK_PHASES; t++) {
          int64_t m = 0;
          for (w = -half; w <= half; w++) {
            int64_t gg = mid * groups + g + w, beat = gg >= 0 ? gg / groups : -1;
            if (beat < 0) continue;
            m += b->cpr_ring[(uint64_t)beat & (BK_CPR_RING - 1)].metric[pol][gg % groups][t];
          }
          if (bestm < 0 || m < bestm) {
            bestm = m;
            best[g] = t;
          }
        }
      }

      /* Restart the reference on the first group after reset or reacquisition */
      if (uw->first) {
        uw->ref = best[0] << BK_CPR_REF_SHIFT;
        uw->rate = 0;
        uw->shift = 0;
        uw->hold = BK_CPR_SLIP_HOLD;
        uw->pend_vld = 0;
      }
      rint = ((uw->ref + (1 << (BK_CPR_REF_SHIFT - 1))) >> BK_CPR_REF_SHIFT) & 127;
      shift = uw->shift;

      for (g = 0; g < groups; g++) {
        int d;

        /* Unwrap against the previous group */
        if (uw->first) {
          uw->q = 0;
          uw->tp = best[g];
          uw->first = 0;
          theta[pol][g] = best[g];
          continue;
        }
        {
          int delta = best[g] - uw->tp;
          int carry = delta >= 16 ? -1 : delta <= -17 ? 1 : 0;
          uw->q = (uw->q + carry) & 3;
        }
        uw->tp = best[g];
        theta[pol][g] = 32 * uw->q + best[g];

        /* Compare with the slow reference, moved a quarter turn per step */
        uw->hold = uw->hold < BK_CPR_SLIP_HOLD ? uw->hold + 1 : BK_CPR_SLIP_HOLD;
        d = wrap7(theta[pol][g] - rint - 32 * shift);
        if (2 * abs(d) >= cb->thr[g]) {
          int dir = d < 0 ? -1 : 1;
          shift = (shift + dir) & 3;
          d = wrap7(d - 32 * dir);

          /* Count the first step of an event only */
          if (uw->hold == BK_CPR_SLIP_HOLD) {
            slips++;
            last_slip = g > last_slip ? g : last_slip;
          }
          uw->hold = 0;
        }
        resid += d;
      }
      uw->shift = shift;
    }

    /* Pull the reference and its rate by the groups of the beat before, one cycle late */
    if (uw->pend_vld) {
      int64_t ref = (int64_t)uw->ref + asr((int64_t)groups * uw->rate, BK_CPR_RATE_SHIFT) +
                    uw->pend;
      uw->ref = (int)(ref & ((128 << BK_CPR_REF_SHIFT) - 1));
      uw->rate = (int)wrap((int64_t)uw->rate + uw->pend, BK_CPR_RATE_W);
    }
    uw->pend_vld = vld;
    uw->pend = resid;
  }

  /* Rotate every lane by the unwrapped phase of its group */
  for (pol = 0; pol < 2; pol++) {
    for (j = 0; j < b->lanes; j++) {
      int k = cb->en[j] ? 8 * theta[pol][j / BK_GROUP] : 0;
      derotate(cb->beat.v[pol][0][j], cb->beat.v[pol][1][j], k, &out->beat.v[pol][0][j],
               &out->beat.v[pol][1][j]);
    }
  }

  if (last_slip >= 0)
    b->slip_idx = (uint64_t)b->lanes * cb->count + (uint64_t)(last_slip * BK_GROUP);
  out->slip_cnt = slips;
  out->slip_idx = b->slip_idx;
}

static int clamp_llr(int64_t v) { return v > 31 ? 31 : v < -31 ? -31 : (int)v; }

/* zr_dmap: hard bits and LLRs of one axis */
static void dmap_axis(int x, int fmt, int scale, int *hard, int *llr) {
  int64_t lam_sign, lam_amp;
  if (fmt == ZR_FMT_16QAM) {
    if (x > 256)
      lam_sign = 8 * (int64_t)x - 1024;
    else if (x < -256)
      lam_sign = 8 * (int64_t)x + 1024;
    else
      lam_sign = 4 * (int64_t)x;
    lam_amp = 4 * (int64_t)abs(x) - 1024;
    hard[0] = x < 0;
    hard[1] = x > -256 && x < 256;
  } else {
    lam_sign = 9 * (int64_t)x;
    lam_amp = 0;
    hard[0] = x < 0;
    hard[1] = 0;
  }
  llr[0] = clamp_llr(asr(lam_sign * scale + 1024, 11));
  llr[1] = clamp_llr(asr(lam_amp * scale + 1024, 11));
}

static void dmap_step(zr_back *b, const bk_beat *in, const zr_back_cfg *cfg, bk_fec_port *out) {
  int pol, j;
  for (j = 0; j < b->lanes; j++) {
    int use_new = in->sb.cmt && j >= in->sb.off;
    int fmt = use_new ? cfg->fmt : b->dmap_fmt;
    int scale = use_new ? cfg->llr_scale : b->dmap_scale;
    int automatic = use_new ? cfg->llr_auto : b->dmap_auto;
    if (automatic) scale = use_new ? cfg->mon_llr_scale_cmt : cfg->mon_llr_scale;
    for (pol = 0; pol < 2; pol++) {
      int hard[4], llr[4];
      dmap_axis(in->v[pol][0][j], fmt, scale, &hard[0], &llr[0]);
      dmap_axis(in->v[pol][1][j], fmt, scale, &hard[2], &llr[2]);
      out->hard[pol][j] = hard[0] | hard[1] << 1 | hard[2] << 2 | hard[3] << 3;
      memcpy(out->llr[pol][j], llr, sizeof(llr));
    }
  }
  if (in->sb.cmt) {
    b->dmap_fmt = cfg->fmt;
    b->dmap_scale = cfg->llr_scale;
    b->dmap_auto = cfg->llr_auto;
  }

  /* Valid rises with the first valid beat and the index counts valid beats */
  if (in->sb.vld) b->fec_vld = 1;
  out->vld = b->fec_vld;
  out->idx = (uint64_t)b->lanes * b->fec_count;
  if (in->sb.vld) b->fec_count++;
  out->sb = in->sb;
}

void zr_back_step(zr_back *b, const int z[2][2][ZR_MAX_LANES], const zr_sb *sb,
                  const zr_back_cfg *cfg, zr_back_out *out) {
  uint64_t c = b->cyc;
  const bk_fec_port *fec;
  const bk_cpr_port *cpr;

  /* zr_foe takes the beat on mimo_* */
  foe_step(b, z, sb, cfg, &b->foe_port[(c + ZR_LAT_FOE) & BK_RING_MASK]);

  /* zr_cpr takes the beat on foe_* and finishes the one before it */
  cpr_accept(b, &b->foe_port[c & BK_RING_MASK], cfg, &b->cpr_ring[c & (BK_CPR_RING - 1)]);
  cpr_finish(b, c, &b->cpr_port[(c + BK_CPR_FIXED) & BK_RING_MASK]);

  /* zr_dmap takes the beat on cpr_* */
  dmap_step(b, &b->cpr_port[c & BK_RING_MASK].beat, cfg, &b->fec_port[(c + ZR_LAT_DMAP) & BK_RING_MASK]);

  /* Report the ports of the next cycle */
  b->cyc = c + 1;
  foe_apply_due(b, b->cyc);
  fec = &b->fec_port[b->cyc & BK_RING_MASK];
  cpr = &b->cpr_port[b->cyc & BK_RING_MASK];
  memset(out, 0, sizeof(*out));
  out->fec_vld = fec->vld;
  out->fec_idx = fec->idx;
  memcpy(out->hard, fec->hard, sizeof(out->hard));
  memcpy(out->llr, fec->llr, sizeof(out->llr));
  out->dmap_sb = fec->sb;
  out->foe_freq = (int)(asr(b->foe_f, 16) & 0xffff);
  out->slip_cnt = cpr->slip_cnt;
  out->slip_idx = cpr->slip_idx;
  memcpy(out->cpr_v, cpr->beat.v, sizeof(out->cpr_v));
  out->cpr_sb = cpr->beat.sb;
}


#ifdef ZR_BACK_SELFTEST
#include <stdio.h>

#define ST_MAX_SYM (1 << 21)
#define ST_MAX_BEATS (1 << 16)

static int st_failures;

static void st_check(int ok, const char *what) {
  printf("back-selftest: %-62s %s\n", what, ok ? "ok" : "FAILED");
  fflush(stdout);
  if (!ok) st_failures++;
}

typedef struct {
  int lanes;
  zr_back *b;
  zr_back_cfg cfg;
  zr_back_out out;
  uint64_t nsym;
  int8_t level[2][2][ST_MAX_SYM];
  int8_t fmt[ST_MAX_SYM];
  int gen_fmt;
  int64_t switch_sym;
  int switch_fmt;
  double fstep;
  double phase[2];
  double noise;
  uint64_t rng;
  uint64_t check_from;
  int quadrant[2];
  long checked;
  long sym_errors;
  long llr_errors;
  long idx_errors;
  long turns;
  long fec_beats;
  uint64_t fec_expect;
} bench;

static double st_uniform(bench *t) {
  t->rng ^= t->rng << 13;
  t->rng ^= t->rng >> 7;
  t->rng ^= t->rng << 17;
  return (double)(t->rng >> 11) * (1.0 / 9007199254740992.0);
}

static double st_gauss(bench *t) {
  double u1 = 1.0 - st_uniform(t), u2 = st_uniform(t);
  return sqrt(-2.0 * log(u1)) * cos(2.0 * BK_PI * u2);
}

static bench *bench_new(int lanes, int fmt, double foffset_hz) {
  bench *t = (bench *)calloc(1, sizeof(bench));
  t->lanes = lanes;
  t->b = zr_back_new(lanes);
  t->cfg.fmt = fmt;
  /* start the estimator in the format of the source, as a commit at reset would */
  t->b->foe_fmt = fmt;
  t->cfg.foe_en = ZR_RST_FOE_EN;
  t->cfg.foe_avg = ZR_RST_FOE_AVG;
  t->cfg.foe_alpha = ZR_RST_FOE_ALPHA;
  t->cfg.cpr_en = ZR_RST_CPR_EN;
  t->cfg.slip_thr = ZR_RST_SLIP_THR;
  t->cfg.llr_scale = ZR_RST_LLR_SCALE;
  t->gen_fmt = fmt;
  t->switch_sym = -1;
  t->fstep = foffset_hz / 25e9;
  t->phase[0] = 0.37;
  t->phase[1] = -2.1;
  t->noise = 3.0;
  t->rng = 0x9e3779b97f4a7c15ULL ^ (uint64_t)lanes;
  t->quadrant[0] = t->quadrant[1] = -1;
  t->check_from = ~(uint64_t)0;
  return t;
}

static void bench_free(bench *t) {
  zr_back_free(t->b);
  free(t);
}

/* Decode the hard bits of one axis to a level */
static int st_level(int sign, int inner, int fmt) {
  int mag = fmt == ZR_FMT_16QAM ? (inner ? 1 : 3) : 1;
  return sign ? -mag : mag;
}

/* Find r with decision = transmitted * j^r, or -1 */
static int st_quadrant(int gi, int gq, int ti, int tq) {
  int r, tmp;
  for (r = 0; r < 4; r++) {
    if (gi == ti && gq == tq) return r;
    tmp = ti;
    ti = -tq;
    tq = tmp;
  }
  return -1;
}

/* Compare the FEC port with the transmitted symbols */
static void bench_check(bench *t) {
  const zr_back_out *o = &t->out;
  int pol, j, i;
  if (!o->dmap_sb.vld) return;
  if (!o->fec_vld || o->fec_idx != t->fec_expect) t->idx_errors++;
  t->fec_expect = o->fec_idx + (uint64_t)t->lanes;
  t->fec_beats++;
  for (pol = 0; pol < 2; pol++) {
    int wrong = 0, turn = -1;
    for (j = 0; j < t->lanes; j++) {
      uint64_t k = o->fec_idx + (uint64_t)j;
      int h = o->hard[pol][j], fmt, r;
      if (k >= t->nsym || k < t->check_from) continue;
      fmt = t->fmt[k];
      r = st_quadrant(st_level(h & 1, (h >> 1) & 1, fmt), st_level((h >> 2) & 1, (h >> 3) & 1, fmt),
                      t->level[pol][0][k], t->level[pol][1][k]);
      if (t->quadrant[pol] < 0) t->quadrant[pol] = r;
      if (r != t->quadrant[pol]) {
        wrong++;
        turn = r;
      }

      /* LLR signs follow the hard bits, and unused bits are zero */
      for (i = 0; i < 4; i++) {
        int bit = (h >> i) & 1, llr = o->llr[pol][j][i];
        if (fmt == ZR_FMT_QPSK && (i & 1))
          t->llr_errors += (bit != 0 || llr != 0);
        else
          t->llr_errors += bit ? (llr >= 0) : (llr <= 0);
      }
      t->checked++;
    }

    /* A whole beat in another quadrant is a turn of the output, not a bit error */
    if (wrong == t->lanes && turn >= 0) {
      t->turns++;
      t->quadrant[pol] = turn;
    } else {
      t->sym_errors += wrong;
    }
  }
}

/* Run one cycle with a generated beat */
static void bench_beat(bench *t, int vld, const zr_sb *marks) {
  int z[2][2][ZR_MAX_LANES];
  zr_sb sb;
  int pol, j;
  memset(z, 0, sizeof(z));
  memset(&sb, 0, sizeof(sb));
  if (marks) sb = *marks;
  sb.vld = vld;
  if (vld) {
    for (j = 0; j < t->lanes; j++) {
      uint64_t k = t->nsym++;
      int fmt = (t->switch_sym >= 0 && (int64_t)k >= t->switch_sym) ? t->switch_fmt : t->gen_fmt;
      double amp = fmt == ZR_FMT_16QAM ? 128.0 : 286.0;
      t->fmt[k] = (int8_t)fmt;
      for (pol = 0; pol < 2; pol++) {
        double ph = t->phase[pol] + 2.0 * BK_PI * t->fstep * (double)k, re, im;
        int li, lq;
        if (fmt == ZR_FMT_16QAM) {
          li = 2 * (int)(st_uniform(t) * 4.0) - 3;
          lq = 2 * (int)(st_uniform(t) * 4.0) - 3;
        } else {
          li = st_uniform(t) < 0.5 ? -1 : 1;
          lq = st_uniform(t) < 0.5 ? -1 : 1;
        }
        t->level[pol][0][k] = (int8_t)li;
        t->level[pol][1][k] = (int8_t)lq;
        re = amp * (li * cos(ph) - lq * sin(ph)) + t->noise * st_gauss(t);
        im = amp * (li * sin(ph) + lq * cos(ph)) + t->noise * st_gauss(t);
        z[pol][0][j] = (int)sat((int64_t)floor(re + 0.5), ZR_SMP_W);
        z[pol][1][j] = (int)sat((int64_t)floor(im + 0.5), ZR_SMP_W);
      }
    }
  }
  zr_back_step(t->b, (const int(*)[2][ZR_MAX_LANES])z, &sb, &t->cfg, &t->out);
  bench_check(t);
}

/* Commit the loop settings now, as a switch point at sample 0 of this beat */
static void bench_commit_loop(bench *t, int vld) {
  zr_sb mark;
  memset(&mark, 0, sizeof(mark));
  mark.scmt = 1;
  bench_beat(t, vld, &mark);
}

/* Commit every setting on this beat, as after an arm at reset */
static void bench_commit_all(bench *t) {
  zr_sb mark;
  memset(&mark, 0, sizeof(mark));
  mark.cmt = 1;
  mark.scmt = 1;
  bench_beat(t, 1, &mark);
}

/* Commit the symbol settings at lane offset off of this beat */
static void bench_commit_sym(bench *t, int off) {
  zr_sb mark;
  memset(&mark, 0, sizeof(mark));
  mark.cmt = 1;
  mark.off = off;
  bench_beat(t, 1, &mark);
}

static int st_signed16(int v) { return v >= 32768 ? v - 65536 : v; }

static void bench_report(bench *t, const char *what) {
  printf("back-selftest: %s: foe_freq %d, %ld symbols checked, %ld wrong, %ld turns, "
         "%ld LLR errors, %ld index errors\n",
         what, st_signed16(t->out.foe_freq), t->checked, t->sym_errors, t->turns,
         t->llr_errors, t->idx_errors);
}

/* Tables against the values printed in the chapters */
static void test_tables(void) {
  static const int ct_doc[BK_PHASES] = {128, 128, 127, 127, 126, 124, 122, 121, 118, 116, 113,
                                        110, 106, 103, 99,  95,  91,  86,  81,  76,  71,  66,
                                        60,  55,  49,  43,  37,  31,  25,  19,  13,  6};
  static const int atan_doc[BK_CORDIC_ITER] = {131072, 77376, 40884, 20753, 10417, 5213,
                                               2607,   1304,  652,   326,   163,   81,
                                               41,     20,    10,    5};
  int ok = 1, t, i, u;
  double worst = 1.0;

  for (t = 0; t < BK_PHASES; t++) ok &= tab_ct[t] == ct_doc[t];
  st_check(ok, "BPS cosines match the zr_cpr chapter list");
  for (ok = tab_st[0] == 0, t = 1; t < BK_PHASES; t++) ok &= tab_st[t] == ct_doc[32 - t];
  st_check(ok, "BPS sines are St[t] = Ct[32 - t]");
  for (ok = 1, i = 0; i < BK_CORDIC_ITER; i++) ok &= tab_atan[i] == atan_doc[i];
  st_check(ok, "CORDIC angles match the zr_foe chapter table");

  for (u = 0; u < 256; u++) {
    double c = 16384.0 * cos(2.0 * BK_PI * u / 1024.0), s = 16384.0 * sin(2.0 * BK_PI * u / 1024.0);
    double dc = fabs(c - floor(c) - 0.5), ds = fabs(s - floor(s) - 0.5);
    worst = dc < worst ? dc : worst;
    worst = ds < worst ? ds : worst;
  }
  printf("back-selftest: closest sine table entry to a rounding tie %.3e\n", worst);
  st_check(worst >= 1e-4, "no sine table entry within 1e-4 of a tie");
}

/* Worst CORDIC error in 2^-16 turn over the full circle at one magnitude */
static double cordic_worst(double mag, int *at_x, int *at_y) {
  double worst = -1.0;
  int step;
  for (step = 0; step < 65536; step++) {
    double ang = 2.0 * BK_PI * (step + 0.37) / 65536.0, err;
    int64_t x = (int64_t)floor(mag * cos(ang) + 0.5), y = (int64_t)floor(mag * sin(ang) + 0.5);
    double want = atan2((double)y, (double)x) / (2.0 * BK_PI) * 65536.0;
    err = fabs(fmod(cordic(x, y) - want + 65536.0 * 1.5, 65536.0) - 32768.0);
    if (err > worst) {
      worst = err;
      *at_x = (int)x;
      *at_y = (int)y;
    }
  }
  return worst;
}

/* The chapter bound: within 2 LSB of the exact angle from magnitude 4096 */
static void test_cordic(void) {
  static const double mags[] = {4096.0, 5000.0, 8192.0, 65536.0, 1048576.0, 67000000.0};
  double worst, all = 0.0;
  int m, x = 0, y = 0;
  for (m = 0; m < (int)(sizeof(mags) / sizeof(mags[0])); m++) {
    worst = cordic_worst(mags[m], &x, &y);
    printf("back-selftest: CORDIC at magnitude %.0f: worst %.3f LSB, at x %d y %d\n", mags[m],
           worst, x, y);
    all = worst > all ? worst : all;
  }
  st_check(all <= 2.0, "CORDIC within 2 LSB from magnitude 4096");
}

/* LLRs against the max-log definition in double precision */
static void test_llr(void) {
  static const double qam[4] = {-0.75, -0.25, 0.25, 0.75};
  static const int scales[] = {1, 16, 32, 77, 255};
  int bad = 0, si, x, fmt, l, bit;
  for (fmt = 0; fmt < 2; fmt++) {
    for (si = 0; si < 5; si++) {
      for (x = -2048; x < 2048; x++) {
        double v = x / 512.0, d1[2] = {1e9, 1e9}, d0[2] = {1e9, 1e9};
        int hard[2], llr[2];
        dmap_axis(x, fmt, scales[si], hard, llr);

        /* Nearest level with each bit value */
        if (fmt == ZR_FMT_16QAM) {
          for (l = 0; l < 4; l++) {
            double d = (v - qam[l]) * (v - qam[l]);
            double *sign = qam[l] < 0 ? &d1[0] : &d0[0];
            double *inner = fabs(qam[l]) < 0.5 ? &d1[1] : &d0[1];
            *sign = d < *sign ? d : *sign;
            *inner = d < *inner ? d : *inner;
          }
        } else {
          d1[0] = (v + 0.5625) * (v + 0.5625);
          d0[0] = (v - 0.5625) * (v - 0.5625);
          d1[1] = d0[1] = 0.0;
        }

        /* Compare with the rounded, clamped max-log value */
        for (bit = 0; bit < 2; bit++) {
          int want = (int)floor(scales[si] * (d1[bit] - d0[bit]) + 0.5);
          want = want > 31 ? 31 : want < -31 ? -31 : want;
          bad += llr[bit] != want;
        }
        bad += hard[0] != (x < 0);
        bad += hard[1] != (fmt == ZR_FMT_16QAM && x > -256 && x < 256);
      }
    }
  }
  printf("back-selftest: %d LLR or hard-bit mismatches over every axis value\n", bad);
  st_check(bad == 0, "LLRs equal the rounded max-log values");
}

/* A commit marker leaves zr_dmap after the three unit latencies */
static void test_latency(int lanes) {
  bench *t = bench_new(lanes, ZR_FMT_16QAM, 0.0);
  int c, seen = -1, rise = -1, lat = ZR_LAT_FOE + ZR_LAT_CPR_L(lanes) + ZR_LAT_DMAP;
  char what[96];
  for (c = 0; c < 40; c++) {
    if (c == 5)
      bench_commit_sym(t, 1);
    else
      bench_beat(t, 1, NULL);
    if (t->out.dmap_sb.cmt && seen < 0) seen = c + 1;
    if (t->out.fec_vld && rise < 0) rise = c + 1;
  }
  snprintf(what, sizeof(what), "%d lanes: marker after %d cycles, fec_vld after %d", lanes,
           seen - 5, rise);
  st_check(seen - 5 == lat && rise == lat, what);
  bench_free(t);
}

/* Clean symbols at a frequency offset come out right after quadrant resolution */
static void test_clean(int lanes, int fmt, double foffset_hz, int gaps, int settle_alpha,
                       int settle_avg) {
  bench *t = bench_new(lanes, fmt, foffset_hz);
  int c, warm = 400000 / lanes, beats = warm + 150000 / lanes, valid = 0;
  long slips = 0;
  double freq_sum = 0.0, want = foffset_hz / 25e9 * 262144.0;
  int freq_n = 0;
  char what[128];

  snprintf(what, sizeof(what), "%d lanes %s %+.2f GHz%s", lanes,
           fmt == ZR_FMT_16QAM ? "16QAM" : "QPSK", foffset_hz / 1e9, gaps ? " with gaps" : "");
  printf("back-selftest: %s, %d beats\n", what, beats);

  /* Acquire fast, then commit the slow loop settings */
  t->cfg.foe_alpha = 2;
  bench_commit_all(t);
  for (c = 1; c < beats; c++) {
    int vld = !(gaps && (c % 7) == 3);
    if (c == warm / 4) {
      t->cfg.foe_alpha = settle_alpha;
      t->cfg.foe_avg = settle_avg;
      bench_commit_loop(t, vld);
    } else {
      bench_beat(t, vld, NULL);
    }
    valid += vld && c + ZR_LAT_FOE + ZR_LAT_CPR_L(lanes) + ZR_LAT_DMAP <= beats;
    if (c == warm) t->check_from = t->nsym;
    if (c > warm) {
      freq_sum += st_signed16(t->out.foe_freq);
      freq_n++;
      slips += t->out.slip_cnt;
    }
  }
  bench_report(t, what);
  printf("back-selftest: foe_freq mean %.1f, expected %.1f, %ld slips counted\n", freq_sum / freq_n,
         want, slips);
  st_check(fabs(freq_sum / freq_n - want) < 0.01 * fabs(want) + 20.0, "foe_freq settles on the offset");
  st_check(t->checked > 100000 && t->sym_errors == 0 && t->turns == 0,
           "decisions match after quadrant resolution");
  st_check(t->llr_errors == 0, "LLR signs follow the hard bits");
  st_check(t->idx_errors == 0 && t->fec_beats == valid + 1, "fec_idx counts the valid beats");
  bench_free(t);
}

/* QPSK to 16QAM commit in the middle of a beat */
static void test_format_commit(int lanes, int off) {
  bench *t = bench_new(lanes, ZR_FMT_QPSK, 0.9e9);
  int c, warm = 300000 / lanes, at = warm + 20, beats = at + 100000 / lanes;
  char what[96];

  t->cfg.foe_alpha = 2;
  bench_commit_all(t);
  for (c = 1; c < beats; c++) {
    if (c == warm / 4) {
      t->cfg.foe_alpha = 6;
      t->cfg.foe_avg = 5;
      bench_commit_loop(t, 1);
    } else if (c == at) {
      t->cfg.fmt = ZR_FMT_16QAM;
      t->switch_sym = (int64_t)t->nsym + off;
      t->switch_fmt = ZR_FMT_16QAM;
      bench_commit_sym(t, off);
    } else {
      bench_beat(t, 1, NULL);
    }
    if (c == warm) t->check_from = t->nsym;
  }
  snprintf(what, sizeof(what), "%d lanes QPSK to 16QAM at lane %d", lanes, off);
  bench_report(t, what);
  st_check(t->checked > 50000 && t->sym_errors == 0 && t->turns == 0 && t->llr_errors == 0,
           "format switches exactly at the commit symbol");
  bench_free(t);
}

/* Reacquisition clears the estimate, which then returns */
static void test_reacq(int lanes) {
  bench *t = bench_new(lanes, ZR_FMT_QPSK, -1.5e9);
  zr_sb mark;
  int c, beats = 3000, zero_after = 0, before = 0, again = 0;
  memset(&mark, 0, sizeof(mark));
  mark.reacq = 1;

  /* Use a fast estimator so that it settles twice within the run */
  t->cfg.foe_avg = 4;
  t->cfg.foe_alpha = 4;
  bench_commit_all(t);
  for (c = 1; c < beats; c++) {
    bench_beat(t, 1, c == 1500 ? &mark : NULL);
    if (c == 1499) before = st_signed16(t->out.foe_freq);
    if (c == 1500) zero_after = t->out.foe_freq == 0;
    if (c == beats - 1) again = st_signed16(t->out.foe_freq);
  }
  printf("back-selftest: reacquisition at 8 lanes: foe_freq %d before, 0 after: %s, %d at the end\n",
         before, zero_after ? "yes" : "no", again);
  st_check(zero_after && abs(before - again) < 300 && abs(before) > 15000,
           "reacquisition clears foe_freq in the next cycle and it returns");
  bench_free(t);
}

/* Slip threshold 0 steps on every group, and only the first step of that event counts */
static void test_slips(int lanes) {
  bench *t = bench_new(lanes, ZR_FMT_QPSK, 0.0);
  int c, bad = 0, counted = 0, quiet = 0, start = 100 + ZR_LAT_FOE + ZR_LAT_CPR_L(lanes);
  uint64_t first_idx = 0;
  bench_commit_all(t);
  for (c = 1; c < 200; c++) {
    if (c == 100) {
      t->cfg.slip_thr = 0;
      bench_commit_sym(t, 0);
    } else {
      bench_beat(t, 1, NULL);
    }
    if (c > 20 && c < 100) quiet += t->out.slip_cnt;
    if (c + 1 == start) {
      first_idx = t->out.slip_idx;
      if (t->out.slip_cnt != 2 || first_idx % (uint64_t)lanes != 0) bad++;
    } else if (c + 1 > start) {
      if (t->out.slip_cnt != 0 || t->out.slip_idx != first_idx) bad++;
    }
    if (c + 1 >= start) counted += t->out.slip_cnt;
  }
  printf("back-selftest: slip threshold 0 at %d lanes: %d slips counted, %d bad beats, %d slips before\n",
         lanes, counted, bad, quiet);
  st_check(bad == 0 && quiet == 0 && counted == 2,
           "threshold 0 steps on every group and counts one slip per polarization, at group 0");
  bench_free(t);
}

/* LLR scale switches per lane on the marked beat */
static void test_scale_commit(int lanes, int off) {
  bench *t = bench_new(lanes, ZR_FMT_QPSK, 0.0);
  int c, j, pol, bad = 0, seen = 0, passed = 0;
  t->noise = 0.0;
  t->cfg.llr_scale = 8;
  bench_commit_sym(t, 0);
  for (c = 1; c < 200; c++) {
    if (c == 100) {
      t->cfg.llr_scale = 16;
      bench_commit_sym(t, off);
    } else {
      bench_beat(t, 1, NULL);
    }
    if (c > 40 && t->out.dmap_sb.vld) {
      for (j = 0; j < lanes; j++) {
        int want_scale = t->out.dmap_sb.cmt ? (j >= off ? 16 : 8) : (passed ? 16 : 8);
        for (pol = 0; pol < 2; pol++) {
          int mag = abs(t->out.llr[pol][j][0]);
          /* Expect 9 * 286 * S / 2048, which is 10 at S = 8 and 20 at S = 16 */
          if (abs(mag - (want_scale == 8 ? 10 : 20)) > 1) bad++;
        }
      }
      seen += t->out.dmap_sb.cmt;
      passed |= t->out.dmap_sb.cmt;
    }
  }
  printf("back-selftest: LLR scale commit at lane %d: marked beat seen %d, %d bad LLRs\n", off, seen,
         bad);
  st_check(seen == 1 && bad == 0, "LLR scale switches per lane on the marked beat");
  bench_free(t);
}

/*
 * Measure the output SNR on cpr_* against the transmitted symbols, at 16QAM
 * with the given Es/N0, linewidth, offset and estimator settings. A turn is
 * a beat of one polarization that sits in another quadrant than the last.
 */
static void measure(int lanes, double snr_db, double linewidth_hz, double foffset_hz, int foe_en,
                    int avg, int alpha, int beats) {
  bench *t = bench_new(lanes, ZR_FMT_16QAM, foffset_hz);
  double pn[2], step = sqrt(2.0 * BK_PI * linewidth_hz / 25e9), sig = 0.0, err = 0.0;
  double freq_sum = 0.0, freq_sq = 0.0;
  long turns = 0, count = 0, slips = 0;
  int quadrant[2] = {-1, -1}, c, pol, j, r, settle = 0;
  double want = foe_en ? foffset_hz / 25e9 * 262144.0 : 0.0;

  t->noise = sqrt(0.625 * 512.0 * 512.0 / pow(10.0, snr_db / 10.0) / 2.0);
  t->cfg.foe_en = foe_en;
  t->cfg.foe_avg = avg;
  t->cfg.foe_alpha = alpha;
  pn[0] = t->phase[0];
  pn[1] = t->phase[1];
  for (c = 0; c < beats; c++) {
    int64_t src = (int64_t)c - ZR_LAT_FOE - BK_CPR_AHEAD(lanes);
    const bk_cpr_port *o;

    /* Walk the laser phase once per beat */
    for (pol = 0; pol < 2; pol++) {
      for (j = 0; j < lanes; j++) pn[pol] += step * st_gauss(t);
      t->phase[pol] = pn[pol];
    }
    if (c == 0)
      bench_commit_all(t);
    else
      bench_beat(t, 1, NULL);
    if (fabs(st_signed16(t->out.foe_freq) - want) > 210.0) settle = c + 1;
    if (src < beats / 3) continue;

    /* Score the beat that zr_cpr finished in this cycle */
    o = &t->b->cpr_port[(t->b->cyc + BK_CPR_FIXED - 1) & BK_RING_MASK];
    for (pol = 0; pol < 2; pol++) {
      double e4[4] = {0.0, 0.0, 0.0, 0.0}, s4 = 0.0;
      int best = 0;
      for (j = 0; j < lanes; j++) {
        uint64_t k = (uint64_t)src * lanes + j;
        double zr = o->beat.v[pol][0][j] / 128.0, zi = o->beat.v[pol][1][j] / 128.0;
        double ar = t->level[pol][0][k], ai = t->level[pol][1][k], tmp;
        for (r = 0; r < 4; r++) {
          e4[r] += (zr - ar) * (zr - ar) + (zi - ai) * (zi - ai);
          tmp = ar;
          ar = -ai;
          ai = tmp;
        }
        s4 += ar * ar + ai * ai;
      }
      for (r = 1; r < 4; r++) best = e4[r] < e4[best] ? r : best;
      if (quadrant[pol] >= 0 && best != quadrant[pol]) turns++;
      quadrant[pol] = best;
      sig += s4;
      err += e4[best];
    }
    slips += o->slip_cnt;
    freq_sum += st_signed16(t->out.foe_freq);
    freq_sq += (double)st_signed16(t->out.foe_freq) * st_signed16(t->out.foe_freq);
    count++;
  }
  printf("back-measure: %d lanes, window %d groups, mask 0x%x, %.1f dB, %.0f kHz, %.2f GHz, "
         "foe_en %d avg %d alpha %d: output SNR %.2f dB, %ld turns, %ld slips in %ld symbols, "
         "foe_freq %.1f rms %.1f, within 20 MHz from beat %d\n",
         lanes, 2 * ZR_CPR_WIN_HALF + 1, BK_CPR_METRIC_MASK, snr_db, linewidth_hz / 1e3,
         foffset_hz / 1e9, foe_en, avg, alpha, 10.0 * log10(sig / err), turns, slips, count * lanes,
         freq_sum / count, sqrt(freq_sq / count - (freq_sum / count) * (freq_sum / count)), settle);
  bench_free(t);
}

int main(int argc, char **argv) {
  build_tables();

  /* Measurement mode: lanes snr_db linewidth_hz foffset_hz foe_en avg alpha beats */
  if (argc == 10 && !strcmp(argv[1], "--measure")) {
    measure(atoi(argv[2]), atof(argv[3]), atof(argv[4]), atof(argv[5]), atoi(argv[6]),
            atoi(argv[7]), atoi(argv[8]), atoi(argv[9]));
    return 0;
  }

  printf("back-selftest: latencies foe %d, cpr %d at 4 lanes, %d at 8 and %d at 52, dmap %d\n",
         ZR_LAT_FOE, ZR_LAT_CPR_L(4), ZR_LAT_CPR_L(8), ZR_LAT_CPR_L(52), ZR_LAT_DMAP);
  test_tables();
  test_cordic();
  test_llr();
  test_latency(4);
  test_latency(8);
  test_latency(52);
  test_clean(52, ZR_FMT_16QAM, 1.2e9, 0, 6, 5);
  test_clean(52, ZR_FMT_16QAM, -2.0e9, 1, 6, 5);
  test_clean(8, ZR_FMT_QPSK, 2.0e9, 0, ZR_RST_FOE_ALPHA, ZR_RST_FOE_AVG);
  test_clean(4, ZR_FMT_QPSK, -0.6e9, 1, ZR_RST_FOE_ALPHA, ZR_RST_FOE_AVG);
  test_format_commit(52, 7);
  test_format_commit(52, 0);
  test_reacq(8);
  test_slips(8);
  test_scale_commit(8, 3);
  if (st_failures) {
    printf("TEST FAIL: %d checks failed\n", st_failures);
    return 1;
  }
  printf("TEST PASS\n");
  return 0;
}
#endif

