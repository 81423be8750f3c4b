/* Reference model of the Y reinit engine in zr_upd */
#include <stdlib.h>
#include <string.h>

#include "zr_model_int.h"

/* Cycles from the request to the write of the Y filters */
#define REINIT_RUN 63

struct zr_reinit {
  int bw[ZR_NCOEF];
  int width[ZR_NCOEF];

  int age;
  int write_ok;
  int32_t y[2 * ZR_NTAPS][2];
  int y_sat;
  zr_reinit_port next;
};

zr_reinit *zr_reinit_new(const int *bw, const int *width) {
  zr_reinit *r = calloc(1, sizeof(*r));
  memcpy(r->bw, bw, sizeof(r->bw));
  memcpy(r->width, width, sizeof(r->width));
  return r;
}

void zr_reinit_free(zr_reinit *r) { free(r); }

void zr_reinit_reset(zr_reinit *r) {
  r->age = -1;
  r->write_ok = 0;
  memset(&r->next, 0, sizeof(r->next));
}

static int64_t rhu(int64_t x, int s) {
  if (s <= 0) return x;
  return (x + ((int64_t)1 << (s - 1))) >> s;
}

static int64_t rsym(int64_t x, int s) {
  if (s <= 0) return x;
  return (x + ((int64_t)1 << (s - 1)) - (x < 0)) >> s;
}

/* Smallest m with -2^m <= v < 2^m */
static int span(int64_t v) {
  int m = 0;
  while (v < -((int64_t)1 << m) || v >= ((int64_t)1 << m)) m++;
  return m;
}

/* Compute the Y filters from the X filters of the tap register */
static void compute(zr_reinit *r, const int32_t taps[ZR_NCOEF][2]) {
  int64_t x[ZR_NTAPS][2], y[ZR_NTAPS][2];
  int64_t a[2] = {0, 0}, b[2] = {0, 0};

  /* Snapshot on the Q0.15 grid and DC gains */
  for (int n = 0; n < ZR_NTAPS; n++) {
    int cx = ZR_FILT_XX * ZR_NTAPS + n, cy = ZR_FILT_XY * ZR_NTAPS + n;
    for (int part = 0; part < 2; part++) {
      x[n][part] = (int64_t)taps[cx][part] * ((int64_t)1 << (ZR_TAP_FRAC - r->bw[cx]));
      y[n][part] = (int64_t)taps[cy][part] * ((int64_t)1 << (ZR_TAP_FRAC - r->bw[cy]));
      a[part] += x[n][part];
      b[part] += y[n][part];
    }
  }
  r->write_ok = a[0] || a[1] || b[0] || b[1];
  r->y_sat = 0;
  if (!r->write_ok) return;

  /* Normalize the gains to 15 bits */
  int k = span(a[0]);
  if (span(a[1]) > k) k = span(a[1]);
  if (span(b[0]) > k) k = span(b[0]);
  if (span(b[1]) > k) k = span(b[1]);
  int64_t p[2], q[2];
  for (int part = 0; part < 2; part++) {
    p[part] = k <= 14 ? a[part] * ((int64_t)1 << (14 - k)) : rhu(a[part], k - 14);
    q[part] = k <= 14 ? b[part] * ((int64_t)1 << (14 - k)) : rhu(b[part], k - 14);
  }

  /* Products and divisor */
  int64_t norm = p[0] * p[0] + p[1] * p[1] + q[0] * q[0] + q[1] * q[1];
  int64_t u[3][2] = {
      {p[0] * p[0] - p[1] * p[1], -2 * p[0] * p[1]},
      {p[0] * q[0] - p[1] * q[1], -p[0] * q[1] - p[1] * q[0]},
      {q[0] * q[0] - q[1] * q[1], -2 * q[0] * q[1]},
  };
  int t = norm >= ((int64_t)1 << 29) ? 0 : norm >= ((int64_t)1 << 28) ? 1 : norm >= ((int64_t)1 << 27) ? 2 : 3;
  int64_t den = rhu(norm * ((int64_t)1 << t), 15);
  int64_t recip = ((int64_t)1 << 29) / den;

  /* Coefficients alpha, beta and delta in Q1.14 */
  int64_t coef[3][2];
  for (int i = 0; i < 3; i++)
    for (int part = 0; part < 2; part++)
      coef[i][part] = rhu(rhu(u[i][part] * ((int64_t)1 << t), 16) * recip, 14);
  const int64_t *al = coef[0], *be = coef[1], *de = coef[2];

  /* New taps, rounded once to each coefficient's width */
  for (int n = 0; n < ZR_NTAPS; n++) {
    int64_t xr = x[n][0], xi = x[n][1], yr = y[n][0], yi = y[n][1];
    int64_t sum[2][2] = {
        {-be[0] * xr + be[1] * xi - de[0] * yr + de[1] * yi,
         -be[0] * xi - be[1] * xr - de[0] * yi - de[1] * yr},
        {al[0] * xr - al[1] * xi + be[0] * yr - be[1] * yi,
         al[0] * xi + al[1] * xr + be[0] * yi + be[1] * yr},
    };
    for (int f = 0; f < 2; f++) {
      int c = (ZR_FILT_YX + f) * ZR_NTAPS + n;
      for (int part = 0; part < 2; part++) {
        int flag = 0;
        r->y[f * ZR_NTAPS + n][part] =
            (int32_t)zr_sat(rsym(sum[f][part], 29 - r->bw[c]), r->width[c], &flag);
        r->y_sat += flag;
      }
    }
  }
}

/*
 * One cycle of the engine. req is mon_sing_req and event says that a
 * reacquisition or a preload commit is written at the end of this cycle.
 * Returns 1 when the Y filters are to be written at the end of this cycle.
 */
int zr_reinit_step(zr_reinit *r, int req, int event, const int32_t taps[ZR_NCOEF][2]) {
  int busy = r->age >= 1 && r->age <= REINIT_RUN;
  int write = 0;
  memset(&r->next, 0, sizeof(r->next));

  if (busy) {
    if (event) {
      r->age = -1;
      return 0;
    }
    if (r->age == REINIT_RUN) {
      r->age = -1;
      write = r->write_ok;
      r->next.done = write;
      r->next.sat = write ? r->y_sat : 0;
      return write;
    }
    r->age++;
    r->next.busy = 1;
    return 0;
  }

  /* Accept a request and take the snapshot at the end of this cycle */
  if (req && !event) {
    compute(r, taps);
    r->age = 1;
    r->next.busy = 1;
  }
  return 0;
}

/* Load filters yx and yy, returning the saturated parts */
int zr_reinit_write(zr_reinit *r, int32_t taps[ZR_NCOEF][2]) {
  for (int i = 0; i < 2 * ZR_NTAPS; i++) {
    taps[ZR_FILT_YX * ZR_NTAPS + i][0] = r->y[i][0];
    taps[ZR_FILT_YX * ZR_NTAPS + i][1] = r->y[i][1];
  }
  return r->y_sat;
}

void zr_reinit_port_next(const zr_reinit *r, zr_reinit_port *port) { *port = r->next; }
