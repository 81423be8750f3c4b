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

  /* Alternate stream of the latest sample-domain commit */
  int track_rel;
  int track_soff;
  int cmt_dist;
  int cmt_off;
  zr_smp_beat held_alt;
  int16_t back_alt[ZR_NCOMP][WIN_BACK];
  zr_dual dual_now;
  zr_dual dual_after;

  /* Input register of the component windows, one cycle on every output */
  zr_pipe out_pipe;
};

zr_win *zr_win_new(int lanes) {
  zr_win *u = calloc(1, sizeof(*u));
  u->lanes = lanes;
  zr_pipe_init(&u->out_pipe, sizeof(zr_win_beat), ZR_LAT_WIN - 2);
  return u;
}

void zr_win_free(zr_win *u) {
  zr_pipe_free(&u->out_pipe);
  free(u);
}

void zr_win_reset(zr_win *u) {
  memset(&u->held, 0, sizeof(u->held));
  u->held.beat = -1;
  memset(u->back, 0, sizeof(u->back));
  u->track_rel = -1;
  u->track_soff = 0;
  u->cmt_dist = -1;
  u->cmt_off = 0;
  u->held_alt = u->held;
  memset(u->back_alt, 0, sizeof(u->back_alt));
  memset(&u->dual_now, 0, sizeof(u->dual_now));
  memset(&u->dual_after, 0, sizeof(u->dual_after));
  zr_win_beat idle;
  memset(&idle, 0, sizeof(idle));
  idle.beat = -1;
  zr_pipe_clear(&u->out_pipe, &idle);
}

void zr_win_set_dual(zr_win *u, const zr_dual *now, const zr_dual *after) {
  u->dual_now = *now;
  u->dual_after = *after;
}

/* Replace the samples of the alternate range in a beat that lies rel beats
 * after the scmt beat */
static void alt_beat(const zr_win *u, const zr_smp_beat *b, int rel, const zr_dual *dual,
                     zr_smp_beat *alt) {
  int smps = 2 * u->lanes;
  *alt = *b;
  if (rel < 0) return;
  for (int s = 0; s < smps; s++) {
    int slot = smps * rel + s - u->track_soff;
    if (slot < ZR_DUAL_ALT_FIRST || slot > ZR_DUAL_ALT_LAST) continue;
    for (int c = 0; c < ZR_NCOMP; c++) alt->v[c][s] = dual->v[c][slot];
  }
}

/* Place the look-back, the beat and the look-ahead, zero where a beat was
 * not valid */
static void place(const zr_win *u, const int16_t back[ZR_NCOMP][WIN_BACK], const zr_smp_beat *b,
                  const zr_smp_beat *in, const zr_smp_beat *after,
                  int16_t v[ZR_NCOMP][ZR_MAX_WIN]) {
  int smps = 2 * u->lanes;
  for (int c = 0; c < ZR_NCOMP; c++) {
    for (int e = 0; e < WIN_BACK; e++) v[c][e] = back[c][e];
    for (int s = 0; s < smps; s++) v[c][WIN_BACK + s] = b->sb.vld ? b->v[c][s] : 0;
    for (int s = 0; s < WIN_AHEAD; s++) {
      const zr_smp_beat *src = s < smps ? in : after;
      int idx = s < smps ? s : s - smps;
      v[c][WIN_BACK + smps + s] = src->sb.vld ? src->v[c][idx] : 0;
    }
  }
}

/* The beat register holds beat b. It leaves in the window together with the
 * look-back of beat b - 1 and the look-ahead on the input. At 4 lanes the
 * last look-ahead element is sample 0 of beat b + 2, which goes from the
 * input register of the output cycle (after) into the window without a
 * further register. The input register delays every output by a cycle. */
void zr_win_step(zr_win *u, const zr_smp_beat *in, const zr_smp_beat *after,
                 zr_win_beat *port) {
  int smps = 2 * u->lanes;
  zr_win_beat res;
  zr_win_beat *out = &res;

  /* Count the arriving beats from the latest scmt beat */
  if (in->sb.vld && in->sb.scmt) {
    u->track_rel = 0;
    u->track_soff = in->sb.soff;
  } else if (u->track_rel >= 0) {
    u->track_rel++;
    if (smps * u->track_rel - u->track_soff > ZR_DUAL_ALT_LAST) u->track_rel = -1;
  }
  int after_rel = after->sb.vld && after->sb.scmt ? -1
                  : u->track_rel >= 0               ? u->track_rel + 1
                                                    : -1;

  /* Build both windows */
  zr_smp_beat in_alt, after_alt;
  alt_beat(u, in, u->track_rel, &u->dual_now, &in_alt);
  alt_beat(u, after, after_rel, &u->dual_after, &after_alt);
  out->sb = u->held.sb;
  out->beat = u->held.beat;
  place(u, u->back, &u->held, in, after, out->v);
  place(u, u->back_alt, &u->held_alt, &in_alt, &after_alt, out->alt);

  /* Keep the last ten samples for the next windows */
  for (int c = 0; c < ZR_NCOMP; c++)
    for (int e = 0; e < WIN_BACK; e++) {
      u->back[c][e] = out->v[c][smps + e];
      u->back_alt[c][e] = out->alt[c][smps + e];
    }

  /* Serve every lane from the alternate window on the beats after the
   * commit beat up to symbol S + 12 */
  if (u->held.sb.vld && u->held.sb.cmt) {
    u->cmt_dist = 0;
    u->cmt_off = u->held.sb.off;
  } else if (u->cmt_dist >= 0) {
    u->cmt_dist++;
    if (u->cmt_dist * u->lanes > u->cmt_off + ZR_DUAL_SYMS) u->cmt_dist = -1;
  }
  if (u->cmt_dist > 0) memcpy(out->v, out->alt, sizeof(out->v));

  u->held = *in;
  u->held_alt = in_alt;
  zr_pipe_shift(&u->out_pipe, out, port);
}
