/* Reference model of zr_win */
#include <stdlib.h>
#include <string.h>

#include "zr_model_int.h"

#define WIN_BACK 10
#define WIN_AHEAD 9

struct zr_win {
  int lanes;
  zr_smp_beat held;
  int16_t back[ZR_NCOMP][WIN_BACK];
};

zr_win *zr_win_new(int lanes) {
  zr_win *u = calloc(1, sizeof(*u));
  u->lanes = lanes;
  return u;
}

void zr_win_free(zr_win *u) { free(u); }

void zr_win_reset(zr_win *u) {
  memset(&u->held, 0, sizeof(u->held));
  u->held.beat = -1;
  memset(u->back, 0, sizeof(u->back));
}

/* The beat register holds beat b. It leaves in the window together with the
 * look-back of beat b - 1 and the look-ahead on the input. At 4 lanes the
 * last look-ahead element is sample 0 of beat b + 2, which goes from the
 * tr_* port of the next cycle (after) into the window without a register. */
void zr_win_step(zr_win *u, const zr_smp_beat *in, const zr_smp_beat *after,
                 zr_win_beat *out) {
  int smps = 2 * u->lanes;
  const zr_smp_beat *b = &u->held;

  /* Place the three parts, zero where a beat was not valid */
  out->sb = b->sb;
  out->beat = b->beat;
  for (int c = 0; c < ZR_NCOMP; c++) {
    for (int e = 0; e < WIN_BACK; e++) out->v[c][e] = u->back[c][e];
    for (int s = 0; s < smps; s++) out->v[c][WIN_BACK + s] = b->sb.vld ? b->v[c][s] : 0;
    for (int s = 0; s < WIN_AHEAD; s++) {
      const zr_smp_beat *src = s < smps ? in : after;
      int idx = s < smps ? s : s - smps;
      out->v[c][WIN_BACK + smps + s] = src->sb.vld ? src->v[c][idx] : 0;
    }
  }

  /* Keep the last ten samples for the next window */
  for (int c = 0; c < ZR_NCOMP; c++)
    for (int e = 0; e < WIN_BACK; e++) u->back[c][e] = out->v[c][smps + e];

  u->held = *in;
}
