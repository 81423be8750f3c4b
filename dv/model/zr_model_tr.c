/* Reference model of zr_tr */
#include <stdlib.h>
#include <string.h>

#include "zr_model_int.h"

#define TR_QLEN (256 + ZR_LAT_FE - 6)
#define TR_MU_MAX 16384
/* Cycles from a beat on fe_* to its fine phase, its loop update and the
 * settings switch */
#define TR_MU_LEAD 4
#define TR_LOOP_DELAY 8
#define TR_SWITCH_DELAY 8
/* Interpolation of a beat happens one cycle after it arrives */
#define TR_OUT_DELAY (ZR_LAT_TR - 2)
#define TR_DECIDE_STAGES 2
/* Beats that the slots of one commit can span, at 4 lanes */
#define TR_DUAL_BEATS 8

typedef struct {
  int en;
  int kp;
  int ki;
  int dly;
  int ivl;
  int gear_kp;
  int gear_ki;
} tr_cfg;

typedef struct {
  int vld;
  int reacq;
  int sat;
  int64_t beat;
  int64_t err;
} tr_loop;

typedef struct {
  zr_smp_beat beat;
  int mu;
  int sat;
  uint32_t dual_mask;
  int16_t dual[ZR_NCOMP][ZR_DUAL_SLOTS];
} tr_out;

typedef struct {
  int vld;
  int target;
} tr_decision;

struct zr_tr {
  int lanes;
  int32_t tau;
  int32_t integ;
  int coarse;
  int coarse_applied;
  int line[TR_QLEN];
  int ic;
  int syn_stb;
  tr_decision stage[TR_DECIDE_STAGES];
  tr_cfg active;
  int lock;
  int lock_in;

  zr_smp_beat held;
  int held_mu;
  int held_sat;
  int prev_vld;
  int16_t prev_last[ZR_NCOMP];
  int prev_y_vld;
  int16_t prev_y[ZR_NCOMP][2];

  /* Dual path: beats counted from the scmt beat, their vld bits and ports */
  int track_rel;
  int track_soff;
  int held_rel;
  int rel_vld[TR_DUAL_BEATS];
  zr_dual dual_in;
  zr_dual dual_port;
  uint32_t dual_defined;
  uint32_t dual_written;

  zr_tr_dbg dbg;
  zr_pipe mu_pipe;
  zr_pipe loop_pipe;
  zr_pipe switch_pipe;
  zr_pipe out_pipe;
};

zr_tr *zr_tr_new(int lanes) {
  zr_tr *u = calloc(1, sizeof(*u));
  u->lanes = lanes;
  zr_pipe_init(&u->mu_pipe, sizeof(int[2]), TR_MU_LEAD);
  zr_pipe_init(&u->loop_pipe, sizeof(tr_loop), TR_LOOP_DELAY);
  zr_pipe_init(&u->switch_pipe, sizeof(int), TR_SWITCH_DELAY);
  zr_pipe_init(&u->out_pipe, sizeof(tr_out), TR_OUT_DELAY);
  return u;
}

void zr_tr_free(zr_tr *u) {
  if (!u) return;
  zr_pipe_free(&u->mu_pipe);
  zr_pipe_free(&u->loop_pipe);
  zr_pipe_free(&u->switch_pipe);
  zr_pipe_free(&u->out_pipe);
  free(u);
}

static void clear_loop(zr_tr *u) {
  u->tau = 0;
  u->integ = 0;
  u->coarse = 0;
  u->coarse_applied = 0;
  memset(u->line, 0, sizeof(u->line));
  memset(u->stage, 0, sizeof(u->stage));
}

void zr_tr_reset(zr_tr *u) {
  clear_loop(u);
  u->ic = 0;
  u->syn_stb = 0;
  u->active.en = ZR_RST_TR_EN;
  u->active.kp = ZR_RST_TR_KP;
  u->active.ki = ZR_RST_TR_KI;
  u->active.dly = ZR_RST_TR_DLY;
  u->active.ivl = ZR_RST_TR_IVL;
  u->active.gear_kp = ZR_RST_TR_GEAR_KP;
  u->active.gear_ki = ZR_RST_TR_GEAR_KI;
  u->lock = 0;
  u->lock_in = 0;
  u->track_rel = -1;
  u->track_soff = 0;
  u->held_rel = -1;
  memset(u->rel_vld, 0, sizeof(u->rel_vld));
  memset(&u->dual_in, 0, sizeof(u->dual_in));
  memset(&u->dual_port, 0, sizeof(u->dual_port));
  u->dual_defined = 0;
  u->dual_written = 0;
  memset(&u->held, 0, sizeof(u->held));
  u->held.beat = -1;
  u->held_mu = 0;
  u->held_sat = 0;
  u->prev_vld = 0;
  u->prev_y_vld = 0;
  memset(u->prev_last, 0, sizeof(u->prev_last));
  memset(u->prev_y, 0, sizeof(u->prev_y));

  int idle_mu[2] = {0, 0};
  zr_pipe_clear(&u->mu_pipe, idle_mu);
  tr_loop idle_loop = {0, 0, 0, -1, 0};
  zr_pipe_clear(&u->loop_pipe, &idle_loop);
  int idle_switch = 0;
  zr_pipe_clear(&u->switch_pipe, &idle_switch);
  tr_out idle_out;
  memset(&idle_out, 0, sizeof(idle_out));
  idle_out.beat.beat = -1;
  zr_pipe_clear(&u->out_pipe, &idle_out);
}

/* Multiply by a power of two with rounding half up on a right shift */
static int64_t scale(int64_t v, int pow2) {
  if (pow2 >= 0) return v * ((int64_t)1 << pow2);
  return (v + ((int64_t)1 << (-pow2 - 1))) >> -pow2;
}

/* Fine phase from the loop phase and the coarse phase of the samples */
static void fine_phase(const zr_tr *u, int *mu, int *sat) {
  int32_t f = (int32_t)((uint32_t)u->tau - ((uint32_t)u->coarse_applied << 16));
  int64_t v = ((int64_t)f + (1 << 8)) >> 9;
  *sat = v > TR_MU_MAX || v < -TR_MU_MAX;
  *mu = (int)(v > TR_MU_MAX ? TR_MU_MAX : v < -TR_MU_MAX ? -TR_MU_MAX : v);
}

static void weights(int mu, int64_t h[4]) {
  int64_t m = mu;
  int64_t m2 = (m * m + (1 << 14)) >> 15;
  int64_t m3 = (m2 * m + (1 << 14)) >> 15;
  int64_t a = m3 - m;
  int64_t h2 = (a * 21845 + (1 << 15)) >> 16;
  h[3] = h2;
  h[0] = m2 - m - h2;
  h[1] = 3 * h2 - 2 * m2 + 65536;
  h[2] = m2 + m - 3 * h2;
}

/* Interpolate the held beat and form its Gardner error */
static void interpolate(zr_tr *u, const zr_smp_beat *next, tr_out *res, int64_t *err) {
  int smps = 2 * u->lanes;
  const zr_smp_beat *b = &u->held;
  int64_t h[4];
  weights(u->held_mu, h);
  *err = 0;

  res->beat.sb = b->sb;
  res->beat.beat = b->beat;
  res->mu = u->held_mu;
  res->sat = u->held_sat && b->sb.vld;

  for (int c = 0; c < ZR_NCOMP; c++) {
    /* Build the lane window, w[s] at element s + 1 */
    int64_t w[ZR_MAX_SMPS + 3];
    w[0] = u->prev_vld ? u->prev_last[c] : 0;
    for (int s = 0; s < smps; s++) w[1 + s] = b->v[c][s];
    w[1 + smps] = next->sb.vld ? next->v[c][0] : 0;
    w[2 + smps] = next->sb.vld ? next->v[c][1] : 0;

    int16_t *y = res->beat.v[c];
    for (int s = 0; s < smps; s++) {
      int64_t acc = h[0] * w[s] + h[1] * w[s + 1] + h[2] * w[s + 2] + h[3] * w[s + 3];
      y[s] = (int16_t)zr_sat((acc + (1 << 15)) >> 16, ZR_SMP_W, NULL);
    }

    /* Sum the Gardner products */
    int64_t ym2 = u->prev_y_vld ? u->prev_y[c][0] : 0;
    int64_t ym1 = u->prev_y_vld ? u->prev_y[c][1] : 0;
    for (int j = 0; j < u->lanes; j++) {
      int64_t before = j ? y[2 * j - 2] : ym2;
      int64_t mid = j ? y[2 * j - 1] : ym1;
      *err += mid * (before - y[2 * j]);
    }
  }
}

/* Count the arriving beat from the scmt beat and say whether the loop
 * settings switch on it */
static int tr_track(zr_tr *u, const zr_sb *sb, int *rel_out) {
  int smps = 2 * u->lanes;
  if (sb->vld && sb->scmt) {
    u->track_rel = 0;
    u->track_soff = sb->soff;
    memset(u->rel_vld, 0, sizeof(u->rel_vld));
  } else if (u->track_rel >= 0) {
    u->track_rel++;
  }
  *rel_out = u->track_rel;
  if (u->track_rel < 0) return 0;

  int rel = u->track_rel;
  int loop_beat = (u->track_soff + ZR_DUAL_SPAN + smps - 1) / smps;
  int last_beat = (u->track_soff + ZR_DUAL_SLOTS - 1) / smps;
  if (rel < TR_DUAL_BEATS) u->rel_vld[rel] = sb->vld;
  if (rel >= loop_beat && rel > last_beat) u->track_rel = -1;
  return rel == loop_beat;
}

/* Interpolate the slots of the held beat with the weights of that beat */
static void tr_dual_interpolate(const zr_tr *u, tr_out *res) {
  int smps = 2 * u->lanes;
  res->dual_mask = 0;
  if (u->held_rel < 0) return;
  int64_t h[4];
  weights(u->held_mu, h);

  for (int s = 0; s < smps; s++) {
    int slot = smps * u->held_rel + s - u->track_soff;
    if (slot < ZR_DUAL_ALT_FIRST || slot > ZR_DUAL_ALT_LAST) continue;
    for (int c = 0; c < ZR_NCOMP; c++) {
      int64_t acc = 0;
      for (int t = 0; t < 4; t++) {
        int src = slot - 1 + t;
        int rel = (u->track_soff + src) / smps;
        acc += h[t] * (u->rel_vld[rel] ? u->dual_in.v[c][src] : 0);
      }
      res->dual[c][slot] = (int16_t)zr_sat((acc + (1 << 15)) >> 16, ZR_SMP_W, NULL);
    }
    res->dual_mask |= 1u << slot;
  }
}

static tr_cfg shadow(const zr_cfg *cfg) {
  tr_cfg t;
  t.en = cfg->tr_en;
  t.kp = cfg->tr_kp;
  t.ki = cfg->tr_ki;
  t.dly = cfg->tr_dly;
  t.ivl = cfg->tr_ivl;
  t.gear_kp = cfg->tr_gear_kp;
  t.gear_ki = cfg->tr_gear_ki;
  return t;
}

static int interval(const tr_cfg *t) { return t->ivl > 1 ? t->ivl : 1; }

/* Shift of the beat, narrowed by the gear while timing lock is held */
static int gear_shift(int shift, int offset, int lock, int width) {
  int narrow = shift + (lock ? offset : 0);
  int most = (1 << width) - 1;
  return narrow < most ? narrow : most;
}

/* Target word of a coarse decision launched now */
static int target_word(const zr_tr *u) {
  const tr_cfg *t = &u->active;
  int64_t rate = t->en ? (int64_t)(u->integ >> 12) : 0;
  int64_t gain = 2 * t->dly + 2 * ZR_LAT_FE - 3 + interval(t);
  uint32_t target = (uint32_t)u->tau + (uint32_t)(8 * rate * gain) + (1u << 15);
  return (int)(target >> 16);
}

void zr_tr_step(zr_tr *u, const zr_smp_beat *in, const zr_cfg *cfg,
                zr_smp_beat *out, int *sat, int *fine, int *syn_phase,
                int *syn_stb) {
  int smps = 2 * u->lanes;

  /* Form the fine phase four beats ahead */
  int phase[2], arrived[2];
  fine_phase(u, &phase[0], &phase[1]);
  zr_pipe_shift(&u->mu_pipe, phase, arrived);

  /* Interpolate the held beat with the look-ahead of this one */
  int in_rel;
  int is_switch = tr_track(u, &in->sb, &in_rel);
  tr_out res;
  tr_loop loop;
  int64_t err;
  interpolate(u, in, &res, &err);
  tr_dual_interpolate(u, &res);
  loop.vld = u->held.sb.vld;
  loop.reacq = u->held.sb.reacq;
  loop.sat = u->held_sat;
  loop.beat = u->held.beat;
  loop.err = err;
  if (u->held.sb.vld) {
    for (int c = 0; c < ZR_NCOMP; c++) {
      u->prev_y[c][0] = res.beat.v[c][smps - 2];
      u->prev_y[c][1] = res.beat.v[c][smps - 1];
    }
  }
  u->prev_y_vld = u->held.sb.vld;
  u->prev_vld = u->held.sb.vld;
  for (int c = 0; c < ZR_NCOMP; c++) u->prev_last[c] = u->held.v[c][smps - 1];
  tr_out done;
  zr_pipe_shift(&u->out_pipe, &res, &done);

  /* Delay the settings switch to the loop stage */
  int switch_now;
  zr_pipe_shift(&u->switch_pipe, &is_switch, &switch_now);

  /* Hold the arriving beat with its fine phase */
  u->held = *in;
  u->held_rel = in_rel;
  u->held_mu = arrived[0];
  u->held_sat = arrived[1];

  /* Run the coarse decisions, last stage first */
  int stb = 0;
  int coarse = u->coarse;
  if (u->stage[1].vld) {
    int step = (int)(int16_t)(uint16_t)(u->stage[1].target - u->coarse);
    if (step > 127) step = 127;
    if (step < -128) step = -128;
    if (step) {
      coarse = (u->coarse + step) & 0xFFFF;
      stb = 1;
    }
  }
  u->stage[1] = u->stage[0];
  u->stage[0].vld = u->ic == 0;
  u->stage[0].target = u->ic == 0 ? target_word(u) : 0;
  u->ic = u->ic == 0 ? interval(&u->active) - 1 : u->ic - 1;

  /* Shift the coarse phase line */
  int applied = u->line[u->active.dly + ZR_LAT_FE - 6];
  memmove(&u->line[1], &u->line[0], sizeof(u->line[0]) * (TR_QLEN - 1));
  u->line[0] = u->coarse;

  /* Update the loop filter */
  tr_loop at;
  zr_pipe_shift(&u->loop_pipe, &loop, &at);
  const tr_cfg *t = &u->active;
  u->dbg.beat = at.beat;
  u->dbg.err = at.err;
  u->dbg.prop = u->dbg.intg = 0;
  if (at.vld && at.reacq) {
    stb = (u->coarse & 0xFF) != 0;
    clear_loop(u);
    u->ic = interval(t) - 1;
    coarse = 0;
    applied = 0;
  } else if (at.vld && t->en && at.sat) {
    u->tau = (int32_t)((uint32_t)u->tau + (uint32_t)(u->integ >> 8));
  } else if (at.vld && t->en) {
    int kp = gear_shift(t->kp, t->gear_kp, u->lock, ZR_TR_KP_W);
    int ki = gear_shift(t->ki, t->gear_ki, u->lock, ZR_TR_KI_W);
    int64_t prop = zr_sat(scale(at.err, 4 - kp), 32, NULL);
    int64_t intg = scale(at.err, 13 - ki);
    u->tau = (int32_t)((uint32_t)u->tau + (uint32_t)prop + (uint32_t)(u->integ >> 8));
    u->integ = (int32_t)zr_sat((int64_t)u->integ + intg, 32, NULL);
    u->dbg.prop = prop;
    u->dbg.intg = intg;
  }
  u->coarse = coarse;
  u->coarse_applied = applied;
  u->syn_stb = stb;
  u->lock = u->lock_in;

  u->dbg.tau = u->tau;
  u->dbg.integ = u->integ;
  u->dbg.coarse = u->coarse;
  u->dbg.applied = u->coarse_applied;

  /* Switch the loop settings */
  if (switch_now) u->active = shadow(cfg);

  for (int slot = 0; slot < ZR_DUAL_SLOTS; slot++)
    if (done.dual_mask >> slot & 1)
      for (int c = 0; c < ZR_NCOMP; c++) u->dual_port.v[c][slot] = done.dual[c][slot];
  u->dual_defined |= done.dual_mask;
  u->dual_written = done.dual_mask;
  *out = done.beat;
  *fine = done.mu;
  *sat = done.sat;
  *syn_phase = u->coarse & 0xFF;
  *syn_stb = u->syn_stb;
}

const zr_tr_dbg *zr_tr_debug(const zr_tr *u) { return &u->dbg; }

void zr_tr_set_dual(zr_tr *u, const zr_dual *in) { u->dual_in = *in; }

void zr_tr_set_lock(zr_tr *u, int lock) { u->lock_in = lock != 0; }

void zr_tr_dual(const zr_tr *u, zr_dual *out) { *out = u->dual_port; }

uint32_t zr_tr_dual_defined(const zr_tr *u) { return u->dual_defined; }

uint32_t zr_tr_dual_written(const zr_tr *u) { return u->dual_written; }
