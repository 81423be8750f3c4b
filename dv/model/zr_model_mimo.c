/* Reference model of zr_mimo */
#include <stdlib.h>
#include <string.h>

#include "zr_model_eval.h"

struct zr_mimo {
  int lanes;
  int bw[ZR_NCOEF];
  int width[ZR_NCOEF];

  /* Distribution registers */
  int32_t shared[ZR_NCOEF][2];
  int shared_ep;
  int hold[ZR_MAX_LANES];
  int32_t lane_taps[ZR_MAX_LANES][ZR_NCOEF][2];
  int lane_ep[ZR_MAX_LANES];

  zr_pipe pipe;
};

zr_mimo *zr_mimo_new(int lanes, const int *bw, const int *d) {
  zr_mimo *u = calloc(1, sizeof(*u));
  u->lanes = lanes;
  for (int c = 0; c < ZR_NCOEF; c++) {
    u->bw[c] = bw[c];
    u->width[c] = 1 + bw[c] - d[c];
  }
  zr_pipe_init(&u->pipe, sizeof(zr_sym_beat), ZR_LAT_MIMO - 1);
  return u;
}

void zr_mimo_free(zr_mimo *u) {
  if (!u) return;
  zr_pipe_free(&u->pipe);
  free(u);
}

void zr_mimo_reset(zr_mimo *u) {
  zr_sym_beat idle;
  memset(&idle, 0, sizeof(idle));
  idle.beat = -1;
  zr_pipe_clear(&u->pipe, &idle);
  u->shared_ep = 0;
  memset(u->hold, 0, sizeof(u->hold));
  memset(u->lane_ep, 0, sizeof(u->lane_ep));
}

/* Aligned product on the 2^-24 grid */
static int64_t product(const zr_mimo *u, int c, int32_t h, int r) {
  return (int64_t)h * r * ((int64_t)1 << (ZR_TAP_FRAC - u->bw[c]));
}

static int16_t requant(int64_t sum) {
  int64_t q = (sum + ((int64_t)1 << 14)) >> 15;
  return (int16_t)zr_sat(q, ZR_SMP_W, NULL);
}

static void filter_lane(const zr_mimo *u, const zr_win_beat *in, int k,
                        int16_t out[ZR_NCOMP]) {
  const int32_t(*h)[2] = u->lane_taps[k];
  zr_win_view v = zr_win_lane(in, k);
  int64_t sum[ZR_NCOMP] = {0, 0, 0, 0};

  for (int n = 0; n < ZR_NTAPS; n++) {
    int e = 2 * k + 20 - n;
    int xi = v[ZR_XI][e], xq = v[ZR_XQ][e];
    int yi = v[ZR_YI][e], yq = v[ZR_YQ][e];
    int cxx = ZR_FILT_XX * ZR_NTAPS + n, cxy = ZR_FILT_XY * ZR_NTAPS + n;
    int cyx = ZR_FILT_YX * ZR_NTAPS + n, cyy = ZR_FILT_YY * ZR_NTAPS + n;

    sum[ZR_XI] += product(u, cxx, h[cxx][0], xi) - product(u, cxx, h[cxx][1], xq) +
                  product(u, cxy, h[cxy][0], yi) - product(u, cxy, h[cxy][1], yq);
    sum[ZR_XQ] += product(u, cxx, h[cxx][0], xq) + product(u, cxx, h[cxx][1], xi) +
                  product(u, cxy, h[cxy][0], yq) + product(u, cxy, h[cxy][1], yi);
    sum[ZR_YI] += product(u, cyx, h[cyx][0], xi) - product(u, cyx, h[cyx][1], xq) +
                  product(u, cyy, h[cyy][0], yi) - product(u, cyy, h[cyy][1], yq);
    sum[ZR_YQ] += product(u, cyx, h[cyx][0], xq) + product(u, cyx, h[cyx][1], xi) +
                  product(u, cyy, h[cyy][0], yq) + product(u, cyy, h[cyy][1], yi);
  }
  for (int c = 0; c < ZR_NCOMP; c++) out[c] = requant(sum[c]);
}

/* taps is what upd_taps shows before this edge. The beat is filtered with the
 * lane registers, which then load from the shared register. Only the lanes
 * set in active are filtered, the others read 0, and a null active filters
 * every lane. The registers load on every lane either way. */
void zr_mimo_step_lanes(zr_mimo *u, const zr_win_beat *in, const zr_tap_bus *taps,
                        const uint8_t *active, zr_sym_beat *out) {
  zr_sym_beat res;
  res.sb = in->sb;
  res.beat = in->beat;
  for (int k = 0; k < u->lanes; k++) {
    int16_t z[ZR_NCOMP] = {0, 0, 0, 0};
    if (!active || active[k]) filter_lane(u, in, k, z);
    for (int c = 0; c < ZR_NCOMP; c++) res.v[c][k] = z[c];
    res.ep[k] = u->lane_ep[k];
  }
  for (int k = u->lanes; k < ZR_MAX_LANES; k++) {
    for (int c = 0; c < ZR_NCOMP; c++) res.v[c][k] = 0;
    res.ep[k] = 0;
  }
  zr_pipe_shift(&u->pipe, &res, out);

  /* Load the lane registers unless held */
  for (int k = 0; k < u->lanes; k++) {
    if (u->hold[k]) continue;
    memcpy(u->lane_taps[k], u->shared, sizeof(u->shared));
    u->lane_ep[k] = u->shared_ep;
  }

  /* Load the shared register with the stored bits only */
  for (int c = 0; c < ZR_NCOEF; c++)
    for (int i = 0; i < 2; i++)
      u->shared[c][i] = (int32_t)zr_wrap(taps->h[c][i], u->width[c]);
  u->shared_ep = taps->ep;
  for (int k = 0; k < u->lanes; k++) u->hold[k] = taps->pre && k < taps->off;
}

void zr_mimo_step(zr_mimo *u, const zr_win_beat *in, const zr_tap_bus *taps,
                  zr_sym_beat *out) {
  zr_mimo_step_lanes(u, in, taps, NULL, out);
}
