/* Reference model of zr_fe */
#include <stdlib.h>
#include <string.h>

#include "zr_model_int.h"

#define FE_ACC_W 34
#define FE_POW_MAX ((1 << ZR_POW_W) - 1)

/* Beat sum of one beat on its way to the accumulator */
typedef struct {
  int vld;
  int64_t inc[ZR_NCOMP];
} fe_sum;

typedef struct {
  zr_smp_beat beat;
  int pow;
} fe_out;

struct zr_fe {
  int lanes;
  int64_t acc[ZR_NCOMP];
  int est[ZR_NCOMP];
  int dc_en;
  int dc_shift;
  int shift_pending;
  zr_pipe sum_pipe;
  zr_pipe out_pipe;
};

zr_fe *zr_fe_new(int lanes) {
  zr_fe *u = calloc(1, sizeof(*u));
  u->lanes = lanes;
  zr_pipe_init(&u->sum_pipe, sizeof(fe_sum), ZR_LAT_FE - 1);
  zr_pipe_init(&u->out_pipe, sizeof(fe_out), ZR_LAT_FE - 1);
  return u;
}

void zr_fe_free(zr_fe *u) {
  if (!u) return;
  zr_pipe_free(&u->sum_pipe);
  zr_pipe_free(&u->out_pipe);
  free(u);
}

void zr_fe_reset(zr_fe *u) {
  memset(u->acc, 0, sizeof(u->acc));
  memset(u->est, 0, sizeof(u->est));
  u->dc_en = ZR_RST_DC_EN;
  u->dc_shift = ZR_RST_DC_SHIFT;
  u->shift_pending = 0;
  fe_sum idle_sum;
  memset(&idle_sum, 0, sizeof(idle_sum));
  zr_pipe_clear(&u->sum_pipe, &idle_sum);
  fe_out idle_out;
  memset(&idle_out, 0, sizeof(idle_out));
  idle_out.beat.beat = -1;
  zr_pipe_clear(&u->out_pipe, &idle_out);
}

void zr_fe_step(zr_fe *u, const int8_t adc[ZR_NCOMP][ZR_MAX_SMPS],
                const zr_sb *sb, int64_t beat, const zr_cfg *cfg,
                zr_smp_beat *out, int *pow) {
  int smps = 2 * u->lanes;
  int marked = sb->vld && sb->scmt;

  /* Round the accumulator to the estimate */
  for (int c = 0; c < ZR_NCOMP; c++)
    u->est[c] = (int)zr_sat((u->acc[c] + ((int64_t)1 << 21)) >> 22, ZR_SMP_W, NULL);

  /* Pick the loop shift */
  int shift = u->dc_shift;
  if (u->shift_pending || (marked && sb->soff == 0)) {
    shift = cfg->dc_shift;
    u->shift_pending = 0;
  } else if (marked) {
    u->shift_pending = 1;
  }
  u->dc_shift = shift;

  /* Convert, subtract and sum */
  fe_out res;
  fe_sum sum;
  res.beat.sb = *sb;
  res.beat.beat = sb->vld ? beat : -1;
  sum.vld = sb->vld;
  int64_t energy = 0;
  for (int c = 0; c < ZR_NCOMP; c++) {
    int64_t err_sum = 0;
    for (int s = 0; s < smps; s++) {
      int x = 8 * adc[c][s];
      int d = x - u->est[c];
      int en = marked && s >= sb->soff ? cfg->dc_en : u->dc_en;
      int y = en ? (int)zr_sat(d, ZR_SMP_W, NULL) : x;
      res.beat.v[c][s] = (int16_t)y;
      err_sum += d;
      energy += (int64_t)y * y;
    }
    sum.inc[c] = err_sum * ((int64_t)1 << (15 - shift));
  }
  if (marked) u->dc_en = cfg->dc_en;
  int64_t p = (energy + (1 << 7)) >> 8;
  res.pow = sb->vld ? (int)(p > FE_POW_MAX ? FE_POW_MAX : p) : 0;

  /* Accumulate the sum of the beat five edges back */
  fe_sum old;
  zr_pipe_shift(&u->sum_pipe, &sum, &old);
  if (old.vld)
    for (int c = 0; c < ZR_NCOMP; c++) u->acc[c] = zr_sat(u->acc[c] + old.inc[c], FE_ACC_W, NULL);

  fe_out done;
  zr_pipe_shift(&u->out_pipe, &res, &done);
  *out = done.beat;
  *pow = done.pow;
}
