/* Reference model of zr_err */
#include <stdlib.h>
#include <string.h>

#include "zr_model_int.h"

#define LADDER_MAX 65535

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
} err_cfg;

struct zr_err {
  int lanes;
  int upd_lanes;
  int slot_lane[ZR_MAX_UPD];
  err_cfg active;
  int count;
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
  u->active.fmt = ZR_RST_FMT;
  u->active.cma_beats = ZR_RST_CMA_BEATS;
  u->active.cma_r2 = ZR_RST_CMA_R2;
  u->active.qpsk_r2 = ZR_RST_QPSK_R2;
  u->active.qam_r2a = ZR_RST_QAM_R2A;
  u->active.qam_r2b = ZR_RST_QAM_R2B;
  u->active.qam_r2c = ZR_RST_QAM_R2C;
  u->active.qam_thr_lo = ZR_RST_QAM_THR_LO;
  u->active.qam_thr_hi = ZR_RST_QAM_THR_HI;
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

  /* Take the commit and decide the mode */
  int commit = in->sb.vld && in->sb.cmt;
  err_cfg next = u->active;
  if (commit) shadow(cfg, &next);
  if (in->sb.vld && (in->sb.reacq || u->reinit_done || (commit && next.fmt != u->active.fmt)))
    u->count = 0;
  if (!in->sb.vld && u->reinit_done) u->count = 0;
  int rde = u->count >= next.cma_beats;
  res.rde = rde;

  /* Compute each slot's error */
  for (int i = 0; i < u->upd_lanes; i++) {
    int lane = u->slot_lane[i];
    const err_cfg *s = commit && lane >= in->sb.off ? &next : &u->active;
    res.ep[i] = in->ep[lane];
    for (int pol = 0; pol < 2; pol++) {
      int zi = in->v[2 * pol][lane];
      int zq = in->v[2 * pol + 1][lane];
      int64_t pow = (int64_t)zi * zi + (int64_t)zq * zq;
      int64_t dist = 16 * (int64_t)radius(s, rde, pow) - pow;
      res.e[2 * pol][i] = error(zi, dist);
      res.e[2 * pol + 1][i] = error(zq, dist);
    }
  }

  if (in->sb.vld && u->count < LADDER_MAX) u->count++;
  u->active = next;
  zr_pipe_shift(&u->pipe, &res, out);
}
