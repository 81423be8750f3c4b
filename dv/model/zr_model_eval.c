/* Equalizer-only evaluation */
#include <stdlib.h>
#include <string.h>

#include "zr_model_eval.h"

size_t zr_eval_rec_size(void) { return sizeof(zr_eval_rec); }

void zr_eval_capture(const zr_model *m, zr_eval_rec *rec) { zr_model_probe_eq(m, rec); }

/* Count the records with a singularity request of the monitor */
int zr_eval_sing_count(const zr_eval_rec *rec, int count) {
  int total = 0;
  for (int k = 0; k < count; k++) total += rec[k].sing_req != 0;
  return total;
}

/* Replay zr_win, zr_mimo, zr_err and zr_upd over a recorded stream, exactly
 * as zr_model_step steps them. rec[0] is what the ports show before the
 * first edge, so count records give count - 1 edges. A beat whose number b
 * has full[b] set, or every beat when full is null, is filtered on all lanes
 * and stored in z[beat][component][lane] with its beat number. Every other
 * beat is filtered on the update lanes alone, because only they feed zr_err
 * and zr_upd, so the loop runs exactly as with all lanes. The tap range and
 * the saturation count are kept when asked for. Returns the number of beats
 * stored. */
int zr_eval_run(int lanes, const int *bw, const int *d, const zr_eval_rec *rec, int count,
                const uint8_t *full, int full_len, int16_t *z, int64_t *beats, int max_beats,
                int32_t *tap_min, int32_t *tap_max, int64_t *sat) {
  if (lanes < 4 || lanes > ZR_MAX_LANES || lanes % 4) return -1;
  for (int c = 0; c < ZR_NCOEF; c++)
    if (bw[c] < 0 || bw[c] > ZR_TAP_FRAC || d[c] < 0 || d[c] > bw[c]) return -1;

  zr_win *win = zr_win_new(lanes);
  zr_mimo *mimo = zr_mimo_new(lanes, bw, d);
  zr_err *err = zr_err_new(lanes);
  zr_upd *upd = zr_upd_new(lanes, bw, d);

  /* Mark the lanes that feed the error and the update */
  uint8_t slots[ZR_MAX_LANES];
  memset(slots, 0, sizeof(slots));
  for (int i = 0; i < ZR_UPD_LANES_L(lanes); i++) slots[zr_upd_slot_lane(lanes, i)] = 1;

  /* Reset the units and their ports */
  zr_win_beat p_win, n_win;
  zr_sym_beat p_mimo, n_mimo;
  zr_err_beat p_err, n_err;
  zr_tap_bus p_taps, n_taps;
  zr_upd_host p_host, n_host;
  zr_reinit_port p_reinit, n_reinit;
  memset(&p_win, 0, sizeof(p_win));
  memset(&p_mimo, 0, sizeof(p_mimo));
  memset(&p_err, 0, sizeof(p_err));
  memset(&p_taps, 0, sizeof(p_taps));
  memset(&p_host, 0, sizeof(p_host));
  memset(&p_reinit, 0, sizeof(p_reinit));
  p_win.beat = p_mimo.beat = p_err.beat = -1;
  zr_win_reset(win);
  zr_mimo_reset(mimo);
  zr_err_reset(err);
  zr_upd_reset(upd, &p_taps, &p_host);

  int stored = 0;
  int64_t sat_sum = 0;
  for (int k = 1; k < count; k++) {
    const zr_eval_rec *p = &rec[k - 1];

    /* Step the equalizer loop */
    zr_win_step(win, &p->tr, &rec[k].tr, &n_win);
    int all = !full || (p_win.beat >= 0 && p_win.beat < full_len && full[p_win.beat]);
    zr_mimo_step_lanes(mimo, &p_win, &p_taps, all ? NULL : slots, &n_mimo);
    zr_err_set_reinit_done(err, p_reinit.done);
    zr_err_step(err, &p_mimo, &p->cfg, &n_err);
    zr_upd_set_sing_req(upd, p->sing_req);
    zr_upd_step(upd, &p->csr_sb, &p_win, &p_err, &p->cfg, &p->cmd, &n_taps, &n_host);
    zr_upd_reinit_port(upd, &n_reinit);

    p_win = n_win;
    p_mimo = n_mimo;
    p_err = n_err;
    p_taps = n_taps;
    p_host = n_host;
    p_reinit = n_reinit;

    /* Keep the output, the saturations and the tap range */
    int keep = !full || (p_mimo.beat >= 0 && p_mimo.beat < full_len && full[p_mimo.beat]);
    if (p_mimo.sb.vld && keep && stored < max_beats) {
      for (int c = 0; c < ZR_NCOMP; c++)
        memcpy(&z[((size_t)stored * ZR_NCOMP + c) * lanes], p_mimo.v[c],
               sizeof(int16_t) * lanes);
      beats[stored] = p_mimo.beat;
      stored++;
    }
    sat_sum += p_host.sat_cnt;
    if (tap_min && tap_max)
      for (int c = 0; c < ZR_NCOEF; c++)
        for (int i = 0; i < 2; i++) {
          int32_t h = (int16_t)p_taps.h[c][i];
          if (h < tap_min[2 * c + i]) tap_min[2 * c + i] = h;
          if (h > tap_max[2 * c + i]) tap_max[2 * c + i] = h;
        }
  }
  if (sat) *sat = sat_sum;

  zr_win_free(win);
  zr_mimo_free(mimo);
  zr_err_free(err);
  zr_upd_free(upd);
  return stored;
}
