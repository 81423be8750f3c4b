/* Reference model of zr_err */
#include <stdlib.h>
#include <string.h>

#include "zr_model_int.h"

#define LADDER_MAX 65535
#define RUNG_MAX 15
#define AMP_AVG 4
#define AMP_FRAC 22
#define AMP_LIMIT ((int64_t)1 << 39)

typedef struct {
  int fmt;
  int cma_beats;
  int cma_r2;
  int qpsk_r2;
  int qam_r2a;
  int qam_r2b;
  int qam_r2c;
  int qam_thr_lo;
  int qam_thr_hi;
  int amp_shift;
  int amp_qam;
  int amp_qpsk;
  int rung_beats;
} err_cfg;

/* Amplitude loop registers of one polarization */
typedef struct {
  int64_t q_sum;
  int64_t q_sq_sum;
  int64_t m2;
  int64_t m2_sq;
  int64_t amp_err;
  int64_t alpha;
} amp_pol;

/* Beat state in the amplitude pipeline */
typedef struct {
  int vld;
  int restart;
  int shift;
  int target;
} amp_beat;

struct zr_err {
  int lanes;
  int upd_lanes;
  int slot_lane[ZR_MAX_UPD];
  err_cfg active;
  err_cfg sampled;
  int count;
  int rung;
  int rung_count;
  int64_t q[2][ZR_MAX_UPD];
  int64_t q_sq[2][ZR_MAX_UPD];
  amp_beat a3, a4, a5;
  amp_pol amp[2];
  int reinit_done;
  zr_pipe stage_pipe;
  zr_sym_beat stage2;
  zr_pipe pipe;
};

/* The Y reinit restarts the ladder on the beat in stage 2 */
#define ERR_STAGE 2

int zr_upd_slot_lane(int lanes, int slot) {
  int u = ZR_UPD_LANES_L(lanes);
  return (2 * slot * (lanes - 1) + (u - 1)) / (2 * (u - 1));
}

zr_err *zr_err_new(int lanes) {
  zr_err *u = calloc(1, sizeof(*u));
  u->lanes = lanes;
  u->upd_lanes = ZR_UPD_LANES_L(lanes);
  for (int i = 0; i < u->upd_lanes; i++) u->slot_lane[i] = zr_upd_slot_lane(lanes, i);
  zr_pipe_init(&u->stage_pipe, sizeof(zr_sym_beat), ERR_STAGE);
  zr_pipe_init(&u->pipe, sizeof(zr_err_beat), ZR_LAT_ERR - 1 - ERR_STAGE);
  return u;
}

void zr_err_free(zr_err *u) {
  if (!u) return;
  zr_pipe_free(&u->stage_pipe);
  zr_pipe_free(&u->pipe);
  free(u);
}

void zr_err_reset(zr_err *u) {
  zr_err_beat idle;
  memset(&idle, 0, sizeof(idle));
  idle.beat = -1;
  zr_pipe_clear(&u->pipe, &idle);
  zr_sym_beat idle_sym;
  memset(&idle_sym, 0, sizeof(idle_sym));
  idle_sym.beat = -1;
  zr_pipe_clear(&u->stage_pipe, &idle_sym);
  u->count = 0;
  u->reinit_done = 0;
  u->rung = 0;
  u->rung_count = 0;
  memset(u->q, 0, sizeof(u->q));
  memset(u->q_sq, 0, sizeof(u->q_sq));
  memset(&u->a3, 0, sizeof(u->a3));
  memset(&u->a4, 0, sizeof(u->a4));
  memset(&u->a5, 0, sizeof(u->a5));
  memset(u->amp, 0, sizeof(u->amp));
  u->active.amp_shift = ZR_RST_AMP_SHIFT;
  u->active.amp_qam = ZR_RST_AMP_QAM;
  u->active.amp_qpsk = ZR_RST_AMP_QPSK;
  u->active.rung_beats = ZR_RST_RUNG_BEATS;
  u->active.fmt = ZR_RST_FMT;
  u->active.cma_beats = ZR_RST_CMA_BEATS;
  u->active.cma_r2 = ZR_RST_CMA_R2;
  u->active.qpsk_r2 = ZR_RST_QPSK_R2;
  u->active.qam_r2a = ZR_RST_QAM_R2A;
  u->active.qam_r2b = ZR_RST_QAM_R2B;
  u->active.qam_r2c = ZR_RST_QAM_R2C;
  u->active.qam_thr_lo = ZR_RST_QAM_THR_LO;
  u->active.qam_thr_hi = ZR_RST_QAM_THR_HI;
  u->sampled = u->active;
}

static void shadow(const zr_cfg *cfg, err_cfg *e) {
  e->fmt = cfg->fmt;
  e->cma_beats = cfg->cma_beats;
  e->cma_r2 = cfg->cma_r2;
  e->qpsk_r2 = cfg->qpsk_r2;
  e->qam_r2a = cfg->qam_r2a;
  e->qam_r2b = cfg->qam_r2b;
  e->qam_r2c = cfg->qam_r2c;
  e->qam_thr_lo = cfg->qam_thr_lo;
  e->qam_thr_hi = cfg->qam_thr_hi;
  e->amp_shift = cfg->amp_shift;
  e->amp_qam = cfg->amp_qam;
  e->amp_qpsk = cfg->amp_qpsk;
  e->rung_beats = cfg->rung_beats;
}

/* Offset of the radii on the power grid, from the loop accumulator */
static int64_t amp_offset(const amp_pol *a) { return a->alpha >> AMP_FRAC; }

int zr_err_amp_offset(const zr_err *u, int pol) { return (int)amp_offset(&u->amp[pol]); }

/* Advance the amplitude pipeline by one beat */
static void amp_advance(zr_err *u, const amp_beat *in, int64_t q[2][ZR_MAX_UPD],
                        int64_t q_sq[2][ZR_MAX_UPD]) {
  int log2u = 0;
  while ((1 << log2u) < u->upd_lanes) log2u++;

  for (int pol = 0; pol < 2; pol++) {
    amp_pol *a = &u->amp[pol];

    /* Update the offset from the beat in stage 5 */
    if (u->a5.vld) {
      if (u->a5.restart || !u->a5.shift) {
        a->alpha = 0;
      } else {
        int64_t next = a->alpha + a->amp_err * ((int64_t)1 << (20 - u->a5.shift));
        a->alpha = next >= AMP_LIMIT ? AMP_LIMIT - 1 : next < -AMP_LIMIT ? -AMP_LIMIT : next;
      }
    }

    /* Form the moment error of the beat in stage 4 */
    int64_t target = (int64_t)u->a4.target << 6;
    int64_t err = target - 2 * a->m2_sq + (a->q_sq_sum >> log2u);

    /* Average the power of the beat in stage 4 */
    int64_t m2_next = a->m2;
    if (u->a4.vld) {
      int64_t mean = (a->q_sum << 8) >> log2u;
      m2_next = u->a4.restart ? mean : a->m2 + ((mean - a->m2) >> AMP_AVG);
    }
    int64_t m2_top = a->m2 >> 8;
    a->m2_sq = m2_top * m2_top;
    a->m2 = m2_next;
    a->amp_err = err;

    /* Sum the slot moments of the beat in stage 3 */
    int64_t sum = 0, sum_sq = 0;
    for (int i = 0; i < u->upd_lanes; i++) {
      sum += u->q[pol][i];
      sum_sq += u->q_sq[pol][i];
    }
    a->q_sum = sum;
    a->q_sq_sum = sum_sq;
  }

  u->a5 = u->a4;
  u->a4 = u->a3;
  u->a3 = *in;
  memcpy(u->q, q, sizeof(u->q));
  memcpy(u->q_sq, q_sq, sizeof(u->q_sq));
}

static int radius(const err_cfg *s, int rde, int64_t pow) {
  if (s->fmt == ZR_FMT_QPSK) return s->qpsk_r2;
  if (!rde) return s->cma_r2;
  if (pow < 16 * (int64_t)s->qam_thr_lo) return s->qam_r2a;
  if (pow < 16 * (int64_t)s->qam_thr_hi) return s->qam_r2b;
  return s->qam_r2c;
}

static int16_t error(int zi, int64_t dist) {
  int64_t e = (int64_t)zi * dist;
  return (int16_t)zr_sat((e + ((int64_t)1 << 16)) >> 17, ZR_ERR_W, NULL);
}

void zr_err_set_reinit_done(zr_err *u, int done) { u->reinit_done = done; }

void zr_err_step(zr_err *u, const zr_sym_beat *port, const zr_cfg *cfg,
                 zr_err_beat *out) {
  const zr_sym_beat *in = &u->stage2;
  zr_pipe_shift(&u->stage_pipe, port, &u->stage2);
  zr_err_beat res;
  memset(&res, 0, sizeof(res));
  res.sb = in->sb;
  res.beat = in->beat;

  /* Take the commit with the settings sampled a cycle earlier */
  int commit = in->sb.vld && in->sb.cmt;
  err_cfg next = u->active;
  if (commit) next = u->sampled;
  shadow(cfg, &u->sampled);
  int preload = commit && in->sb.pre;
  int restart = in->sb.vld && (in->sb.reacq || u->reinit_done || preload ||
                               (commit && next.fmt != u->active.fmt));
  if (!in->sb.vld && u->reinit_done) u->count = 0;
  if (restart) {
    u->count = 0;
    u->rung = 0;
    u->rung_count = 0;
  }
  int rde = u->count >= next.cma_beats;
  res.rde = rde;
  res.rung = next.rung_beats ? u->rung : RUNG_MAX;
  int64_t offset[2] = {amp_offset(&u->amp[0]), amp_offset(&u->amp[1])};
  int64_t q[2][ZR_MAX_UPD], q_sq[2][ZR_MAX_UPD];

  /* Compute each slot's error */
  for (int i = 0; i < u->upd_lanes; i++) {
    int lane = u->slot_lane[i];
    const err_cfg *s = commit && lane >= in->sb.off ? &next : &u->active;
    res.ep[i] = in->ep[lane];
    for (int pol = 0; pol < 2; pol++) {
      int zi = in->v[2 * pol][lane];
      int zq = in->v[2 * pol + 1][lane];
      int64_t pow = (int64_t)zi * zi + (int64_t)zq * zq;
      int64_t dist = 16 * (int64_t)radius(s, rde, pow) + offset[pol] - pow;
      q[pol][i] = pow >> 8;
      q_sq[pol][i] = q[pol][i] * q[pol][i];
      res.e[2 * pol][i] = error(zi, dist);
      res.e[2 * pol + 1][i] = error(zq, dist);
    }
  }

  if (in->sb.vld && u->count < LADDER_MAX) u->count++;
  if (in->sb.vld && u->rung < RUNG_MAX && next.rung_beats) {
    if (u->rung_count + 1 >= next.rung_beats) {
      u->rung++;
      u->rung_count = 0;
    } else {
      u->rung_count++;
    }
  }
  amp_beat beat = {in->sb.vld, restart, next.amp_shift,
                   next.fmt == ZR_FMT_QPSK ? next.amp_qpsk : next.amp_qam};
  amp_advance(u, &beat, q, q_sq);
  u->active = next;
  zr_pipe_shift(&u->pipe, &res, out);
}
