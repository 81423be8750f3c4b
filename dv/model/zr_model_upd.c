/* Reference model of zr_upd */
#include <stdlib.h>
#include <string.h>

#include "zr_model_int.h"

/* Cycles from csr_sb to the tap event write */
#define UPD_EVENT_DELAY (ZR_LAT_FE + ZR_LAT_TR + ZR_LAT_WIN - ZR_LAT_DIST - 1)
/* Cycles from the err_* port to the tap write */
#define UPD_WRITE_DELAY (ZR_LAT_UPD - 1)

typedef struct {
  int msel;
  int step;
  int start;
  int freeze;
  int leak;
} upd_cfg;

/* An update on its way from err_* to the tap register */
typedef struct {
  int vld;
  int ep[ZR_MAX_UPD];
  int used[ZR_MAX_UPD][ZR_NFILT];
  int64_t term[ZR_MAX_UPD][ZR_NCOEF][2];
  int last_ep;
  int last_freeze;
  int last_leak;
} upd_pending;

struct zr_upd {
  int lanes;
  int upd_lanes;
  int log2_upd;
  int slot_lane[ZR_MAX_UPD];
  int bw[ZR_NCOEF];
  int width[ZR_NCOEF];

  int32_t taps[ZR_NCOEF][2];
  int32_t preload[ZR_NCOEF][2];
  int32_t start[ZR_NCOEF][2];
  int32_t snap[ZR_NCOEF][2];
  int start_is_spike;
  int spike;
  int epoch;
  int snap_seq;
  int sat_next;
  int sat_cnt;
  int taps_pre;
  int taps_off;
  upd_cfg active;

  zr_pipe event_pipe;
  zr_pipe win_pipe;
  zr_pipe upd_pipe;
  zr_win_beat win_delayed;
  upd_pending pending;

  zr_reinit *reinit;
  int sing_req;
  zr_reinit_port reinit_port;
};

zr_upd *zr_upd_new(int lanes, const int *bw, const int *d) {
  zr_upd *u = calloc(1, sizeof(*u));
  u->lanes = lanes;
  u->upd_lanes = ZR_UPD_LANES_L(lanes);
  while ((1 << (u->log2_upd + 1)) <= u->upd_lanes) u->log2_upd++;
  for (int i = 0; i < u->upd_lanes; i++) u->slot_lane[i] = zr_upd_slot_lane(lanes, i);
  for (int c = 0; c < ZR_NCOEF; c++) {
    u->bw[c] = bw[c];
    u->width[c] = 1 + bw[c] - d[c];
  }
  zr_pipe_init(&u->event_pipe, sizeof(zr_sb), UPD_EVENT_DELAY);
  zr_pipe_init(&u->win_pipe, sizeof(zr_win_beat), ZR_LAT_MIMO + ZR_LAT_ERR);
  zr_pipe_init(&u->upd_pipe, sizeof(upd_pending), UPD_WRITE_DELAY);
  u->reinit = zr_reinit_new(u->bw, u->width);
  return u;
}

void zr_upd_free(zr_upd *u) {
  if (!u) return;
  zr_pipe_free(&u->event_pipe);
  zr_pipe_free(&u->win_pipe);
  zr_pipe_free(&u->upd_pipe);
  zr_reinit_free(u->reinit);
  free(u);
}

/* Round half away from zero, as the chapter writes it */
static int64_t rsym(int64_t x, int s) {
  if (s <= 0) return x;
  return (x + ((int64_t)1 << (s - 1)) - (x < 0)) >> s;
}

static int64_t rhu(int64_t x, int s) { return (x + ((int64_t)1 << (s - 1))) >> s; }

static int32_t sat_tap(const zr_upd *u, int c, int64_t x, int *flag) {
  return (int32_t)zr_sat(x, u->width[c], flag);
}

/* Load the centre-spike set, returning the number of saturated parts */
static int spike_set(const zr_upd *u, int spike, int32_t taps[ZR_NCOEF][2]) {
  static const int centre[2] = {ZR_FILT_XX * ZR_NTAPS + 10, ZR_FILT_YY * ZR_NTAPS + 10};
  int sat = 0;
  memset(taps, 0, sizeof(int32_t) * ZR_NCOEF * 2);
  for (int i = 0; i < 2; i++) {
    int c = centre[i], flag = 0;
    taps[c][0] = sat_tap(u, c, rsym(spike, ZR_TAP_FRAC - u->bw[c]), &flag);
    sat += flag;
  }
  return sat;
}

static void tap_bus(const zr_upd *u, zr_tap_bus *taps, zr_upd_host *host) {
  memcpy(taps->h, u->taps, sizeof(u->taps));
  taps->ep = u->epoch;
  taps->pre = u->taps_pre;
  taps->off = u->taps_off;
  host->tap_rdata = 0;
  host->snap_seq = u->snap_seq;
  host->epoch = u->epoch;
  host->sat_cnt = u->sat_cnt;
}

void zr_upd_reset(zr_upd *u, zr_tap_bus *taps, zr_upd_host *host) {
  spike_set(u, ZR_RST_SPIKE, u->taps);
  memcpy(u->start, u->taps, sizeof(u->taps));
  memset(u->preload, 0, sizeof(u->preload));
  memset(u->snap, 0, sizeof(u->snap));
  u->start_is_spike = 1;
  u->spike = ZR_RST_SPIKE;
  u->epoch = 0;
  u->snap_seq = 0;
  u->sat_next = 0;
  u->sat_cnt = 0;
  u->taps_pre = 0;
  u->taps_off = 0;
  u->active.msel = ZR_RST_MSEL_L(u->lanes);
  u->active.step = ZR_RST_STEP;
  u->active.start = ZR_RST_START_STEP;
  u->active.freeze = ZR_RST_FREEZE;
  u->active.leak = ZR_RST_LEAK;

  zr_sb idle_sb;
  memset(&idle_sb, 0, sizeof(idle_sb));
  zr_pipe_clear(&u->event_pipe, &idle_sb);
  zr_win_beat idle_win;
  memset(&idle_win, 0, sizeof(idle_win));
  idle_win.beat = -1;
  zr_pipe_clear(&u->win_pipe, &idle_win);
  upd_pending idle_upd;
  memset(&idle_upd, 0, sizeof(idle_upd));
  zr_pipe_clear(&u->upd_pipe, &idle_upd);
  zr_reinit_reset(u->reinit);
  u->sing_req = 0;
  memset(&u->reinit_port, 0, sizeof(u->reinit_port));

  tap_bus(u, taps, host);
}

/* Host view of a snapshot coefficient, {im, re} in Q0.15 */
uint32_t zr_upd_snap_word(const zr_upd *u, int addr) {
  if (addr < 0 || addr >= ZR_NCOEF) return 0;
  int shift = ZR_TAP_FRAC - u->bw[addr];
  uint32_t re = (uint32_t)(u->snap[addr][0] * (1 << shift)) & 0xFFFF;
  uint32_t im = (uint32_t)(u->snap[addr][1] * (1 << shift)) & 0xFFFF;
  return im << 16 | re;
}

/* Slot terms of one error beat with the settings that travel with it */
static void slot_terms(zr_upd *u, const zr_err_beat *err, const zr_win_beat *win,
                       const zr_cfg *cfg, upd_pending *pd) {
  memset(pd, 0, sizeof(*pd));
  pd->vld = err->sb.vld;
  int commit = err->sb.vld && err->sb.cmt;
  upd_cfg fresh = u->active;
  if (commit) {
    fresh.msel = cfg->upd_msel;
    fresh.step = cfg->upd_step;
    fresh.start = cfg->upd_start;
    fresh.freeze = cfg->upd_freeze;
    fresh.leak = cfg->upd_leak;
  }

  for (int i = 0; i < u->upd_lanes; i++) {
    int lane = u->slot_lane[i];
    const upd_cfg *s = commit && lane >= err->sb.off ? &fresh : &u->active;
    int every = s->msel > u->log2_upd ? 1 : u->upd_lanes >> s->msel;
    int step = s->start + err->rung < s->step ? s->start + err->rung : s->step;
    int shift = 18 - u->log2_upd - step;
    pd->ep[i] = err->ep[i];
    if (i == u->upd_lanes - 1) {
      pd->last_ep = err->ep[i];
      pd->last_freeze = s->freeze;
      pd->last_leak = s->leak;
    }
    if (!pd->vld || i % every) continue;

    for (int f = 0; f < ZR_NFILT; f++) {
      if ((s->freeze >> f) & 1) continue;
      pd->used[i][f] = 1;
      int p = f >> 1, q = f & 1;
      int64_t ei = err->e[2 * p][i], eq = err->e[2 * p + 1][i];
      zr_win_view v = zr_win_lane(win, lane);
      for (int n = 0; n < ZR_NTAPS; n++) {
        int w = 2 * lane + 20 - n;
        int64_t ri = v[2 * q][w], rq = v[2 * q + 1][w];
        int c = f * ZR_NTAPS + n;
        pd->term[i][c][0] = (ei * ri + eq * rq) * ((int64_t)1 << shift);
        pd->term[i][c][1] = (eq * ri - ei * rq) * ((int64_t)1 << shift);
      }
    }
  }
  if (commit) u->active = fresh;
}

/* Apply an update at the write edge, returning the saturated parts */
static int apply_update(zr_upd *u, const upd_pending *pd) {
  int sat = 0;
  if (!pd->vld || pd->last_ep != u->epoch) return 0;

  for (int f = 0; f < ZR_NFILT; f++) {
    if ((pd->last_freeze >> f) & 1) continue;
    for (int n = 0; n < ZR_NTAPS; n++) {
      int c = f * ZR_NTAPS + n;
      for (int part = 0; part < 2; part++) {
        int64_t x = 0;
        for (int i = 0; i < u->upd_lanes; i++)
          if (pd->used[i][f] && pd->ep[i] == u->epoch) x += pd->term[i][c][part];
        int flag = 0;
        int64_t delta = zr_sat(rhu(x, 22), ZR_TAP_W, &flag);
        int64_t dq = rsym(delta, ZR_TAP_FRAC - u->bw[c]);
        int64_t h = u->taps[c][part];
        int64_t lk = pd->last_leak ? rsym(h, pd->last_leak) : 0;
        u->taps[c][part] = sat_tap(u, c, h + dq - lk, &flag);
        sat += flag;
      }
    }
  }
  return sat;
}

void zr_upd_step(zr_upd *u, const zr_sb *csr_sb, const zr_win_beat *win,
                 const zr_err_beat *err, const zr_cfg *cfg,
                 const zr_tap_cmd *cmd, zr_tap_bus *taps, zr_upd_host *host) {
  int sat = 0;

  /* Show the last saturation count */
  u->sat_cnt = u->sat_next;

  /* Take the snapshot */
  if (cmd->snap) {
    memcpy(u->snap, u->taps, sizeof(u->taps));
    u->snap_seq = (u->snap_seq + 1) & 0xFFFF;
  }

  /* Match the error beat with its delayed window */
  zr_win_beat *wd = &u->win_delayed;
  zr_pipe_shift(&u->win_pipe, win, wd);
  upd_pending fresh;
  slot_terms(u, err, wd, cfg, &fresh);
  zr_pipe_shift(&u->upd_pipe, &fresh, &u->pending);

  /* Apply the tap events */
  zr_sb ev;
  zr_pipe_shift(&u->event_pipe, csr_sb, &ev);
  int32_t preload_before[ZR_NCOEF][2];
  memcpy(preload_before, u->preload, sizeof(u->preload));
  u->taps_pre = 0;
  u->taps_off = 0;
  int reinit_write = zr_reinit_step(u->reinit, u->sing_req, ev.vld && (ev.reacq || (ev.cmt && ev.pre)),
                                    (const int32_t(*)[2])u->taps);
  zr_reinit_port_next(u->reinit, &u->reinit_port);
  if (ev.vld && ev.reacq) {
    if (u->start_is_spike)
      sat += spike_set(u, u->spike, u->taps);
    else
      memcpy(u->taps, u->start, sizeof(u->taps));
    u->epoch = (u->epoch + 1) & ZR_EPOCH_MASK;
  } else if (ev.vld && ev.cmt && ev.pre) {
    memcpy(u->taps, preload_before, sizeof(u->taps));
    memcpy(u->start, preload_before, sizeof(u->taps));
    u->start_is_spike = 0;
    u->epoch = (u->epoch + 1) & ZR_EPOCH_MASK;
    u->taps_pre = 1;
    u->taps_off = ev.off;
  } else if (reinit_write) {
    sat += zr_reinit_write(u->reinit, u->taps);
    u->epoch = (u->epoch + 1) & ZR_EPOCH_MASK;
  } else {
    sat += apply_update(u, &u->pending);
  }
  if (ev.vld && ev.cmt) u->spike = (int16_t)cfg->upd_spike;

  /* Write the preload buffer */
  if (cmd->we && cmd->addr < ZR_NCOEF) {
    int c = cmd->addr;
    for (int part = 0; part < 2; part++) {
      int16_t w = (int16_t)((cmd->wdata >> (16 * part)) & 0xFFFF);
      int flag = 0;
      u->preload[c][part] = sat_tap(u, c, rsym(w, ZR_TAP_FRAC - u->bw[c]), &flag);
      sat += flag;
    }
  }

  u->sat_next = sat;
  tap_bus(u, taps, host);
}

/* Y reinit request and ports */
void zr_upd_set_sing_req(zr_upd *u, int req) { u->sing_req = req; }

void zr_upd_reinit_port(const zr_upd *u, zr_reinit_port *port) { *port = u->reinit_port; }
