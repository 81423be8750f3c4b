/* Reference model of zr_fe */
#include <stdlib.h>
#include <string.h>

#include "zr_model_int.h"

#define FE_ACC_W 34
#define FE_POW_MAX ((1 << ZR_POW_W) - 1)
#define FE_SAT_MAX ((1 << ZR_FE_SAT_W) - 1)
#define FE_SKEW_TAPS 4
#define FE_SKEW_ONE (1 << ZR_SKEW_FRAC)
#define FE_COEF_FRAC 14
#define FE_GS_GAIN_MAX ((1 << ZR_GAIN_W) - 1)
#define FE_GS_RHO_W 16
#define FE_GS_CROSS_W 18

/* Pipeline depths of the model, in steps */
#define FE_SUM_DEPTH 5
#define FE_OUT_DEPTH (ZR_LAT_FE - 2)
#define FE_GS_DEPTH 8

/* Beat sum of one beat on its way to the DC accumulator */
typedef struct {
  int vld;
  int64_t inc[ZR_NCOMP];
} fe_sum;

/* Gram-Schmidt sums of one beat on their way to the block accumulator */
typedef struct {
  int vld;
  int restart;
  int64_t ii[2];
  int64_t qq[2];
  int64_t iq[2];
} fe_gs_sum;

/* Place of a beat relative to the beat that carried scmt, -1 outside a
 * commit, with the switch offset of the main path on the beat that holds Q */
typedef struct {
  int rel;
  int soff;
  int main_sw;
  int main_off;
  int loop_sw;
} fe_place;

typedef struct {
  zr_smp_beat beat;
  int pow;
  int sat;
  fe_place place;
  uint32_t dual_mask;
  int16_t dual[ZR_NCOMP][ZR_DUAL_SLOTS];
} fe_out;

/* Coefficients of the Gram-Schmidt stage, per polarization */
typedef struct {
  int gi;
  int gq;
  int rho;
  int cross;
} fe_gs_coef;

struct zr_fe {
  int lanes;
  int64_t acc[ZR_NCOMP];
  int est[ZR_NCOMP];
  int dc_en;
  int dc_shift;
  int gain[ZR_NCOMP];
  int skew[2];
  int gs_en;

  /* Gained beat waiting for its look-ahead sample */
  fe_out held;
  int16_t tail[ZR_NCOMP][2];

  /* Gram-Schmidt loop */
  fe_gs_coef coef[2];
  int gs_frz;
  int gs_blk;
  int gs_step;
  int gs_pwr;
  int gs_count;
  int64_t gs_acc_ii[2];
  int64_t gs_acc_qq[2];
  int64_t gs_acc_iq[2];

  /* Dual path: commit tracking, gained slots and the fe_dual port */
  int track_rel;
  int track_soff;
  int16_t dual_g[ZR_NCOMP][ZR_DUAL_SLOTS];
  zr_dual dual_port;
  uint32_t dual_defined;
  uint32_t dual_written;

  zr_pipe sum_pipe;
  zr_pipe gs_pipe;
  zr_pipe out_pipe;
};

/* Cubic Lagrange coefficients for a delay of mu / 64 sample, on samples
 * n + 1, n, n - 1 and n - 2, rounded half up to Q1.14 */
void zr_fe_skew_coef(int mu, int coef[4]) {
  int64_t a = mu, p = FE_SKEW_ONE + mu, m = FE_SKEW_ONE - mu, t = 2 * FE_SKEW_ONE - mu;
  int64_t num[FE_SKEW_TAPS] = {-a * m * t, p * m * t, a * p * t, -a * p * m};
  int64_t den[FE_SKEW_TAPS] = {96, 32, 32, 96};
  for (int k = 0; k < FE_SKEW_TAPS; k++)
    coef[k] = (int)zr_floor_div(2 * num[k] + den[k], 2 * den[k]);
}

zr_fe *zr_fe_new(int lanes) {
  zr_fe *u = calloc(1, sizeof(*u));
  u->lanes = lanes;
  zr_pipe_init(&u->sum_pipe, sizeof(fe_sum), FE_SUM_DEPTH);
  zr_pipe_init(&u->gs_pipe, sizeof(fe_gs_sum), FE_GS_DEPTH);
  zr_pipe_init(&u->out_pipe, sizeof(fe_out), FE_OUT_DEPTH);
  return u;
}

void zr_fe_free(zr_fe *u) {
  if (!u) return;
  zr_pipe_free(&u->sum_pipe);
  zr_pipe_free(&u->gs_pipe);
  zr_pipe_free(&u->out_pipe);
  free(u);
}

static void gs_coef_reset(fe_gs_coef *c) {
  c->gi = 1 << ZR_GAIN_FRAC;
  c->gq = 1 << ZR_GAIN_FRAC;
  c->rho = 0;
  c->cross = 0;
}

void zr_fe_reset(zr_fe *u) {
  memset(u->acc, 0, sizeof(u->acc));
  memset(u->est, 0, sizeof(u->est));
  u->dc_en = ZR_RST_DC_EN;
  u->dc_shift = ZR_RST_DC_SHIFT;
  for (int c = 0; c < ZR_NCOMP; c++) u->gain[c] = ZR_RST_GAIN;
  u->skew[0] = u->skew[1] = ZR_RST_SKEW;
  u->gs_en = ZR_RST_GS_EN;
  memset(&u->held, 0, sizeof(u->held));
  u->held.beat.beat = -1;
  u->held.place.rel = -1;
  memset(u->tail, 0, sizeof(u->tail));
  gs_coef_reset(&u->coef[0]);
  gs_coef_reset(&u->coef[1]);
  u->gs_frz = ZR_RST_GS_FRZ;
  u->gs_blk = ZR_RST_GS_BLK;
  u->gs_step = ZR_RST_GS_STEP;
  u->gs_pwr = ZR_RST_GS_PWR;
  u->gs_count = 0;
  memset(u->gs_acc_ii, 0, sizeof(u->gs_acc_ii));
  memset(u->gs_acc_qq, 0, sizeof(u->gs_acc_qq));
  memset(u->gs_acc_iq, 0, sizeof(u->gs_acc_iq));
  u->track_rel = -1;
  u->track_soff = 0;
  memset(u->dual_g, 0, sizeof(u->dual_g));
  memset(&u->dual_port, 0, sizeof(u->dual_port));
  u->dual_defined = 0;
  u->dual_written = 0;

  fe_sum idle_sum;
  memset(&idle_sum, 0, sizeof(idle_sum));
  zr_pipe_clear(&u->sum_pipe, &idle_sum);
  fe_gs_sum idle_gs;
  memset(&idle_gs, 0, sizeof(idle_gs));
  zr_pipe_clear(&u->gs_pipe, &idle_gs);
  fe_out idle_out;
  memset(&idle_out, 0, sizeof(idle_out));
  idle_out.beat.beat = -1;
  idle_out.place.rel = -1;
  zr_pipe_clear(&u->out_pipe, &idle_out);
}

/* Skew delay of lane c for a skew setting of its polarization */
static int skew_mu(int c, int skew) {
  if (c % 2) return skew > 0 ? skew : 0;
  return skew < 0 ? -skew : 0;
}

/* Find where a beat lies relative to the commit in flight */
static fe_place fe_track(zr_fe *u, const zr_sb *sb) {
  int smps = 2 * u->lanes;
  fe_place pl;
  memset(&pl, 0, sizeof(pl));
  pl.rel = -1;

  /* Count every beat from the scmt beat on, valid or not */
  if (sb->vld && sb->scmt) {
    u->track_rel = 0;
    u->track_soff = sb->soff;
  } else if (u->track_rel >= 0) {
    u->track_rel++;
  }
  if (u->track_rel < 0) return pl;

  int q = u->track_soff + ZR_DUAL_SPAN;
  int q_beat = q / smps;
  int loop_beat = (q + smps - 1) / smps;
  int last_beat = (u->track_soff + ZR_DUAL_SLOTS - 1) / smps;
  pl.rel = u->track_rel;
  pl.soff = u->track_soff;
  pl.main_sw = pl.rel == q_beat;
  pl.main_off = q % smps;
  pl.loop_sw = pl.rel == loop_beat;
  if (u->track_rel > loop_beat && u->track_rel > last_beat) u->track_rel = -1;
  return pl;
}

/* Slot of sample s of a beat, or -1 when the dual path does not hold it */
static int fe_slot(const zr_fe *u, const fe_place *pl, int s) {
  if (pl->rel < 0) return -1;
  int c = 2 * u->lanes * pl->rel + s - pl->soff;
  return c >= 0 && c < ZR_DUAL_SLOTS ? c : -1;
}

/* Delay I or Q of each polarization by its skew, for the held beat */
static void fe_skew(zr_fe *u, const fe_out *next, const zr_cfg *cfg, zr_smp_beat *out) {
  int smps = 2 * u->lanes;
  const zr_smp_beat *in = &u->held.beat;
  const fe_place *pl = &u->held.place;
  int marked = pl->main_sw;
  int coef_old[ZR_NCOMP][FE_SKEW_TAPS], coef_new[ZR_NCOMP][FE_SKEW_TAPS];
  for (int c = 0; c < ZR_NCOMP; c++) {
    zr_fe_skew_coef(skew_mu(c, u->skew[c / 2]), coef_old[c]);
    zr_fe_skew_coef(skew_mu(c, cfg->fe_skew[c / 2]), coef_new[c]);
  }

  *out = *in;
  for (int c = 0; c < ZR_NCOMP; c++) {
    int ext[ZR_MAX_SMPS + 3];
    ext[0] = u->tail[c][0];
    ext[1] = u->tail[c][1];
    for (int s = 0; s < smps; s++) ext[s + 2] = in->v[c][s];
    ext[smps + 2] = next->beat.sb.vld ? next->beat.v[c][0] : 0;
    for (int s = 0; s < smps; s++) {
      const int *k = marked && s >= pl->main_off ? coef_new[c] : coef_old[c];
      int64_t acc = (int64_t)k[0] * ext[s + 3] + (int64_t)k[1] * ext[s + 2] +
                    (int64_t)k[2] * ext[s + 1] + (int64_t)k[3] * ext[s];
      out->v[c][s] = (int16_t)zr_sat(zr_rnd(acc, FE_COEF_FRAC), ZR_SMP_W, NULL);
    }
  }
  if (marked) {
    u->skew[0] = cfg->fe_skew[0];
    u->skew[1] = cfg->fe_skew[1];
  }

  /* Keep the last two samples of a valid beat as history */
  for (int c = 0; c < ZR_NCOMP; c++) {
    u->tail[c][0] = in->sb.vld ? in->v[c][smps - 2] : 0;
    u->tail[c][1] = in->sb.vld ? in->v[c][smps - 1] : 0;
  }
}

/* Orthogonalize and normalize each polarization, and form the loop sums */
static void fe_gs(zr_fe *u, const zr_cfg *cfg, const fe_place *pl, zr_smp_beat *beat,
                  fe_gs_sum *sum) {
  int smps = 2 * u->lanes;
  int marked = pl->main_sw;
  memset(sum, 0, sizeof(*sum));
  sum->vld = beat->sb.vld;
  sum->restart = pl->loop_sw;
  for (int p = 0; p < 2; p++) {
    const fe_gs_coef *k = &u->coef[p];
    for (int s = 0; s < smps; s++) {
      int a = beat->v[2 * p][s], b = beat->v[2 * p + 1][s];
      int yi = (int)zr_sat(zr_rnd((int64_t)k->gi * a, ZR_GAIN_FRAC), ZR_SMP_W, NULL);
      int yq = (int)zr_sat(zr_rnd((int64_t)k->gq * b - (int64_t)k->cross * a, ZR_GAIN_FRAC),
                           ZR_SMP_W, NULL);
      sum->ii[p] += (int64_t)yi * yi;
      sum->qq[p] += (int64_t)yq * yq;
      sum->iq[p] += (int64_t)yi * yq;
      int en = marked && s >= pl->main_off ? cfg->gs_en : u->gs_en;
      if (en) {
        beat->v[2 * p][s] = (int16_t)yi;
        beat->v[2 * p + 1][s] = (int16_t)yq;
      }
    }
  }
  if (marked) u->gs_en = cfg->gs_en;
}

/* Add the sums of one beat to the block and update at the block end */
static void fe_gs_loop(zr_fe *u, const fe_gs_sum *sum, const zr_cfg *cfg) {
  int load = sum->restart;

  /* Restart the block on new loop settings */
  if (load) {
    u->gs_frz = cfg->gs_frz;
    u->gs_blk = cfg->gs_blk;
    u->gs_step = cfg->gs_step;
    u->gs_pwr = cfg->gs_pwr;
    u->gs_count = 0;
    memset(u->gs_acc_ii, 0, sizeof(u->gs_acc_ii));
    memset(u->gs_acc_qq, 0, sizeof(u->gs_acc_qq));
    memset(u->gs_acc_iq, 0, sizeof(u->gs_acc_iq));
  }
  if (!sum->vld) return;

  for (int p = 0; p < 2; p++) {
    u->gs_acc_ii[p] += sum->ii[p];
    u->gs_acc_qq[p] += sum->qq[p];
    u->gs_acc_iq[p] += sum->iq[p];
  }
  if (++u->gs_count < (1 << u->gs_blk)) return;

  /* Step the coefficients of a complete block */
  int shift = u->gs_blk + u->gs_step;
  int64_t target = ((int64_t)2 * u->lanes * u->gs_pwr) << (u->gs_blk + 8);
  for (int p = 0; p < 2 && !u->gs_frz; p++) {
    fe_gs_coef *k = &u->coef[p];
    int64_t gi = k->gi + zr_rnd(target - u->gs_acc_ii[p], shift);
    int64_t gq = k->gq + zr_rnd(target - u->gs_acc_qq[p], shift);
    int64_t rho = k->rho + zr_rnd(u->gs_acc_iq[p], shift);
    k->gi = (int)(gi < 0 ? 0 : gi > FE_GS_GAIN_MAX ? FE_GS_GAIN_MAX : gi);
    k->gq = (int)(gq < 0 ? 0 : gq > FE_GS_GAIN_MAX ? FE_GS_GAIN_MAX : gq);
    k->rho = (int)zr_sat(rho, FE_GS_RHO_W, NULL);
    k->cross = (int)zr_sat(zr_rnd((int64_t)k->gq * k->rho, ZR_GAIN_FRAC), FE_GS_CROSS_W, NULL);
  }
  u->gs_count = 0;
  memset(u->gs_acc_ii, 0, sizeof(u->gs_acc_ii));
  memset(u->gs_acc_qq, 0, sizeof(u->gs_acc_qq));
  memset(u->gs_acc_iq, 0, sizeof(u->gs_acc_iq));
}

/* Remove DC and apply the new gains to the slots of the arriving beat */
static void fe_dual_gain(zr_fe *u, const int8_t adc[ZR_NCOMP][ZR_MAX_SMPS], const zr_sb *sb,
                         const fe_place *pl, const zr_cfg *cfg) {
  for (int s = 0; s < 2 * u->lanes; s++) {
    int slot = fe_slot(u, pl, s);
    if (slot < 0) continue;
    for (int c = 0; c < ZR_NCOMP; c++) {
      int x = 8 * adc[c][s];
      int y = cfg->dc_en ? (int)zr_sat(x - u->est[c], ZR_SMP_W, NULL) : x;
      int g = (int)zr_sat(zr_rnd((int64_t)y * cfg->fe_gain[c], ZR_GAIN_FRAC), ZR_SMP_W, NULL);
      u->dual_g[c][slot] = (int16_t)(sb->vld ? g : 0);
    }
  }
}

/* Skew filter and Gram-Schmidt stage on the slots of the held beat, with the
 * coefficients that the main path uses for that beat */
static void fe_dual_finish(zr_fe *u, const zr_cfg *cfg, fe_out *done) {
  int coef[ZR_NCOMP][FE_SKEW_TAPS];
  for (int c = 0; c < ZR_NCOMP; c++) zr_fe_skew_coef(skew_mu(c, cfg->fe_skew[c / 2]), coef[c]);

  done->dual_mask = 0;
  for (int s = 0; s < 2 * u->lanes; s++) {
    int slot = fe_slot(u, &done->place, s);
    if (slot < 2 || slot > ZR_DUAL_SLOTS - 2) continue;

    /* Filter the gained slots */
    int k[ZR_NCOMP];
    for (int c = 0; c < ZR_NCOMP; c++) {
      const int16_t *g = u->dual_g[c];
      int64_t acc = (int64_t)coef[c][0] * g[slot + 1] + (int64_t)coef[c][1] * g[slot] +
                    (int64_t)coef[c][2] * g[slot - 1] + (int64_t)coef[c][3] * g[slot - 2];
      k[c] = (int)zr_sat(zr_rnd(acc, FE_COEF_FRAC), ZR_SMP_W, NULL);
    }

    /* Orthogonalize when the new enable asks for it */
    for (int p = 0; p < 2; p++) {
      const fe_gs_coef *gs = &u->coef[p];
      int a = k[2 * p], b = k[2 * p + 1];
      if (cfg->gs_en) {
        a = (int)zr_sat(zr_rnd((int64_t)gs->gi * k[2 * p], ZR_GAIN_FRAC), ZR_SMP_W, NULL);
        b = (int)zr_sat(zr_rnd((int64_t)gs->gq * k[2 * p + 1] - (int64_t)gs->cross * k[2 * p],
                               ZR_GAIN_FRAC),
                        ZR_SMP_W, NULL);
      }
      done->dual[2 * p][slot] = (int16_t)a;
      done->dual[2 * p + 1][slot] = (int16_t)b;
    }
    done->dual_mask |= 1u << slot;
  }
}

void zr_fe_step(zr_fe *u, const int8_t adc[ZR_NCOMP][ZR_MAX_SMPS],
                const zr_sb *sb, int64_t beat, const zr_cfg *cfg,
                zr_smp_beat *out, int *pow, int *sat) {
  int smps = 2 * u->lanes;
  fe_place pl = fe_track(u, sb);
  int marked = pl.main_sw;

  /* Round the accumulator to the estimate */
  for (int c = 0; c < ZR_NCOMP; c++)
    u->est[c] = (int)zr_sat((u->acc[c] + ((int64_t)1 << 21)) >> 22, ZR_SMP_W, NULL);

  /* Pick the loop shift */
  if (pl.loop_sw) u->dc_shift = cfg->dc_shift;
  int shift = u->dc_shift;

  /* Convert, subtract, sum and apply the lane gains */
  fe_out res;
  fe_sum sum;
  memset(&res, 0, sizeof(res));
  res.beat.sb = *sb;
  res.beat.beat = sb->vld ? beat : -1;
  res.place = pl;
  sum.vld = sb->vld;
  int64_t energy = 0;
  int clipped = 0;
  for (int c = 0; c < ZR_NCOMP; c++) {
    int64_t err_sum = 0;
    for (int s = 0; s < smps; s++) {
      int x = 8 * adc[c][s];
      int d = x - u->est[c];
      int en = marked && s >= pl.main_off ? cfg->dc_en : u->dc_en;
      int y = en ? (int)zr_sat(d, ZR_SMP_W, NULL) : x;
      int gain = marked && s >= pl.main_off ? cfg->fe_gain[c] : u->gain[c];
      int flag = 0;
      res.beat.v[c][s] = (int16_t)zr_sat(zr_rnd((int64_t)y * gain, ZR_GAIN_FRAC), ZR_SMP_W, &flag);
      clipped += flag;
      err_sum += d;
      energy += (int64_t)y * y;
    }
    sum.inc[c] = err_sum * ((int64_t)1 << (15 - shift));
  }
  if (marked) {
    u->dc_en = cfg->dc_en;
    for (int c = 0; c < ZR_NCOMP; c++) u->gain[c] = cfg->fe_gain[c];
  }
  int64_t p = (energy + (1 << 7)) >> 8;
  res.pow = sb->vld ? (int)(p > FE_POW_MAX ? FE_POW_MAX : p) : 0;
  res.sat = sb->vld ? (clipped > FE_SAT_MAX ? FE_SAT_MAX : clipped) : 0;
  fe_dual_gain(u, adc, sb, &pl, cfg);

  /* Accumulate the DC sum of the beat four edges back */
  fe_sum old;
  zr_pipe_shift(&u->sum_pipe, &sum, &old);
  if (old.vld)
    for (int c = 0; c < ZR_NCOMP; c++) u->acc[c] = zr_sat(u->acc[c] + old.inc[c], FE_ACC_W, NULL);

  /* Finish the held beat now that its look-ahead sample is here */
  fe_out done = u->held;
  fe_skew(u, &res, cfg, &done.beat);
  fe_dual_finish(u, cfg, &done);
  fe_gs_sum gs_sum, gs_old;
  fe_gs(u, cfg, &done.place, &done.beat, &gs_sum);
  u->held = res;

  /* Run the Gram-Schmidt loop on the sums of an earlier beat */
  zr_pipe_shift(&u->gs_pipe, &gs_sum, &gs_old);
  fe_gs_loop(u, &gs_old, cfg);

  /* Show the slots of the beat that leaves on fe_dual */
  fe_out final;
  zr_pipe_shift(&u->out_pipe, &done, &final);
  for (int slot = 0; slot < ZR_DUAL_SLOTS; slot++)
    if (final.dual_mask >> slot & 1)
      for (int c = 0; c < ZR_NCOMP; c++) u->dual_port.v[c][slot] = final.dual[c][slot];
  u->dual_defined |= final.dual_mask;
  u->dual_written = final.dual_mask;
  *out = final.beat;
  *pow = final.pow;
  *sat = final.sat;
}

void zr_fe_dual(const zr_fe *u, zr_dual *out) { *out = u->dual_port; }

uint32_t zr_fe_dual_defined(const zr_fe *u) { return u->dual_defined; }

uint32_t zr_fe_dual_written(const zr_fe *u) { return u->dual_written; }
