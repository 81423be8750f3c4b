/* Reference model internals */
#ifndef ZR_MODEL_INT_H
#define ZR_MODEL_INT_H

#include <stdint.h>
#include <stdio.h>

#include "zr_model.h"
#include "zr_model_back.h"
#include "zr_params_gen.h"

#define ZR_MAX_UPD 8
#define ZR_MAX_WIN (ZR_MAX_SMPS + 19)
#define ZR_EPOCH_MASK ((1 << ZR_EPOCH_W) - 1)

/* Component order of every sample and symbol bus */
enum { ZR_XI, ZR_XQ, ZR_YI, ZR_YQ, ZR_NCOMP };

/* Settings as zr_csr drives them on its csr_* ports */
typedef struct {
  int fmt;
  int dc_en;
  int dc_shift;
  int gs_en;
  int gs_frz;
  int gs_blk;
  int gs_step;
  int gs_pwr;
  int fe_gain[4];
  int fe_skew[2];
  int tr_en;
  int tr_kp;
  int tr_ki;
  int tr_dly;
  int tr_ivl;
  int tr_gear_kp;
  int tr_gear_ki;
  int cma_beats;
  int cma_r2;
  int qpsk_r2;
  int qam_r2a;
  int qam_r2b;
  int qam_r2c;
  int qam_thr_lo;
  int qam_thr_hi;
  int amp_shift;
  int amp_qam;
  int amp_qpsk;
  int rung_beats;
  int upd_start;
  int upd_msel;
  int upd_step;
  int upd_freeze;
  int upd_leak;
  int upd_spike;
  int foe_en;
  int foe_avg;
  int foe_alpha;
  int cpr_en;
  int slip_thr;
  int llr_scale;
  int llr_auto;
  int mon_blk;
  int mon_los_en;
  int mon_sing_en;
  int mon_lock_n;
  int mon_unlock_n;
  int mon_los_lo;
  int mon_los_hi;
  int mon_los_on;
  int mon_los_off;
  int mon_eq_thr;
  int mon_slip_max;
  int mon_tr_thr;
  int mon_sing_thr;
  int mon_sing_hold;
  int mon_llr_gain;
} zr_cfg;

/* Host tap window and commands toward zr_upd */
typedef struct {
  int snap;
  int addr;
  int we;
  uint32_t wdata;
} zr_tap_cmd;

/* A beat of 2L samples per component. beat is the stream beat number, kept
 * by the model for tracing only, and -1 when vld is low. */
typedef struct {
  zr_sb sb;
  int64_t beat;
  int16_t v[ZR_NCOMP][ZR_MAX_SMPS];
} zr_smp_beat;

/* Window of 2L + 19 samples, sample 0 is 10 samples before the beat */
typedef struct {
  zr_sb sb;
  int64_t beat;
  int16_t v[ZR_NCOMP][ZR_MAX_WIN];
  int16_t alt[ZR_NCOMP][ZR_MAX_WIN];
} zr_win_beat;

/* Window that lane j filters: the alternate one from the commit offset on */
typedef const int16_t (*zr_win_view)[ZR_MAX_WIN];
static inline zr_win_view zr_win_lane(const zr_win_beat *w, int j) {
  return w->sb.vld && w->sb.cmt && j >= w->sb.off ? w->alt : w->v;
}

/* Dual path of a sample-domain commit, slot c holding stream sample P + c */
typedef struct {
  int16_t v[ZR_NCOMP][ZR_DUAL_SLOTS];
} zr_dual;

/* Equalizer output, one symbol per lane with the epoch of its taps */
typedef struct {
  zr_sb sb;
  int64_t beat;
  int16_t v[ZR_NCOMP][ZR_MAX_LANES];
  int ep[ZR_MAX_LANES];
} zr_sym_beat;

/* Errors of the update slots */
typedef struct {
  zr_sb sb;
  int64_t beat;
  int16_t e[ZR_NCOMP][ZR_MAX_UPD];
  int ep[ZR_MAX_UPD];
  int rde;
  int rung;
} zr_err_beat;

/* Tap register as seen on upd_taps */
typedef struct {
  int32_t h[ZR_NCOEF][2];
  int ep;
  int pre;
  int off;
} zr_tap_bus;

/* Fixed delay of n cycles for records of one size */
typedef struct {
  unsigned char *buf;
  size_t size;
  int depth;
  int head;
} zr_pipe;

void zr_pipe_init(zr_pipe *p, size_t size, int depth);
void zr_pipe_free(zr_pipe *p);
void zr_pipe_clear(zr_pipe *p, const void *fill);
void zr_pipe_shift(zr_pipe *p, const void *in, void *out);

/* Arithmetic helpers */
int64_t zr_rnd(int64_t x, int shift);
int64_t zr_rnd_sym(int64_t x, int shift);
int64_t zr_sat(int64_t x, int width, int *flag);
int64_t zr_wrap(int64_t x, int width);
int64_t zr_floor_div(int64_t x, int64_t d);

/* Tracing */
typedef struct {
  int on;
  int apb;
  int64_t first;
  int64_t last;
  FILE *fp;
} zr_trace;

void zr_trace_init(zr_trace *t);
int zr_trace_beat(const zr_trace *t, int64_t beat);
void zr_trace_smp(const zr_trace *t, int lanes, uint64_t cycle,
                  const char *unit, const zr_smp_beat *b);
void zr_trace_sym(const zr_trace *t, int lanes, uint64_t cycle,
                  const char *unit, const zr_sym_beat *b);
void zr_trace_err(const zr_trace *t, int upd_lanes, uint64_t cycle,
                  const zr_err_beat *b);
void zr_trace_sb(FILE *fp, const zr_sb *sb);

/* zr_fe */
typedef struct zr_fe zr_fe;
zr_fe *zr_fe_new(int lanes);
void zr_fe_free(zr_fe *u);
void zr_fe_reset(zr_fe *u);
void zr_fe_step(zr_fe *u, const int8_t adc[ZR_NCOMP][ZR_MAX_SMPS],
                const zr_sb *sb, int64_t beat, const zr_cfg *cfg,
                zr_smp_beat *out, int *pow, int *sat);
void zr_fe_skew_coef(int mu, int coef[4]);
void zr_fe_dual(const zr_fe *u, zr_dual *out);
uint32_t zr_fe_dual_defined(const zr_fe *u);
uint32_t zr_fe_dual_written(const zr_fe *u);

/* zr_tr */
typedef struct zr_tr zr_tr;
typedef struct {
  int64_t beat;
  int64_t err;
  int64_t prop;
  int64_t intg;
  int32_t tau;
  int32_t integ;
  int coarse;
  int applied;
} zr_tr_dbg;
const zr_tr_dbg *zr_tr_debug(const zr_tr *u);
zr_tr *zr_tr_new(int lanes);
void zr_tr_free(zr_tr *u);
void zr_tr_reset(zr_tr *u);
void zr_tr_step(zr_tr *u, const zr_smp_beat *in, const zr_cfg *cfg,
                zr_smp_beat *out, int *sat, int *fine, int *syn_phase,
                int *syn_stb);
void zr_tr_set_dual(zr_tr *u, const zr_dual *in);
void zr_tr_set_lock(zr_tr *u, int lock);
void zr_tr_dual(const zr_tr *u, zr_dual *out);
uint32_t zr_tr_dual_defined(const zr_tr *u);
uint32_t zr_tr_dual_written(const zr_tr *u);

/* zr_win */
typedef struct zr_win zr_win;
zr_win *zr_win_new(int lanes);
void zr_win_free(zr_win *u);
void zr_win_reset(zr_win *u);
void zr_win_step(zr_win *u, const zr_smp_beat *in, const zr_smp_beat *after,
                 zr_win_beat *out);
void zr_win_set_dual(zr_win *u, const zr_dual *now, const zr_dual *after);
int zr_model_probe_sb(const zr_model *m, const char *port, zr_sb *sb);
int zr_model_probe_window(const zr_model *m, int lane, int16_t w[ZR_NCOMP][ZR_NTAPS]);

/* zr_mimo */
typedef struct zr_mimo zr_mimo;
zr_mimo *zr_mimo_new(int lanes, const int *bw, const int *d);
void zr_mimo_free(zr_mimo *u);
void zr_mimo_reset(zr_mimo *u);
void zr_mimo_step(zr_mimo *u, const zr_win_beat *in, const zr_tap_bus *taps,
                  zr_sym_beat *out);

/* zr_err */
typedef struct zr_err zr_err;
zr_err *zr_err_new(int lanes);
void zr_err_free(zr_err *u);
void zr_err_reset(zr_err *u);
void zr_err_step(zr_err *u, const zr_sym_beat *in, const zr_cfg *cfg,
                 zr_err_beat *out);
int zr_upd_slot_lane(int lanes, int slot);
int zr_err_amp_offset(const zr_err *u, int pol);

/* zr_upd */
typedef struct zr_upd zr_upd;
typedef struct {
  uint32_t tap_rdata;
  int snap_seq;
  int epoch;
  int sat_cnt;
} zr_upd_host;
zr_upd *zr_upd_new(int lanes, const int *bw, const int *d);
void zr_upd_free(zr_upd *u);
void zr_upd_reset(zr_upd *u, zr_tap_bus *taps, zr_upd_host *host);
void zr_upd_step(zr_upd *u, const zr_sb *csr_sb, const zr_win_beat *win,
                 const zr_err_beat *err, const zr_cfg *cfg,
                 const zr_tap_cmd *cmd, zr_tap_bus *taps, zr_upd_host *host);
uint32_t zr_upd_snap_word(const zr_upd *u, int addr);

/* Y reinit engine inside zr_upd */
typedef struct {
  int busy;
  int done;
  int sat;
} zr_reinit_port;
void zr_upd_set_sing_req(zr_upd *u, int req);
void zr_upd_reinit_port(const zr_upd *u, zr_reinit_port *port);
void zr_err_set_reinit_done(zr_err *u, int done);

typedef struct zr_reinit zr_reinit;
zr_reinit *zr_reinit_new(const int *bw, const int *width);
void zr_reinit_free(zr_reinit *r);
void zr_reinit_reset(zr_reinit *r);
int zr_reinit_step(zr_reinit *r, int req, int event, const int32_t taps[ZR_NCOEF][2]);
int zr_reinit_write(zr_reinit *r, int32_t taps[ZR_NCOEF][2]);
void zr_reinit_port_next(const zr_reinit *r, zr_reinit_port *port);

/* zr_mon */
typedef struct zr_mon zr_mon;
typedef struct {
  zr_sb csr_sb;
  int fe_pow;
  zr_sb fe_sb;
  int tr_fine;
  int tr_sat;
  zr_sb tr_sb;
  const zr_sym_beat *mimo;
  const zr_back_out *cpr;
} zr_mon_in;
typedef struct {
  int llr_scale;
  int llr_scale_cmt;
  int los;
  int sing_req;
  int snr[2];
  uint32_t err_pow[2];
  uint32_t sig_pow[2];
  int tr_act;
  int blk_slips;
  int snr_seq;
  int eq_lock;
  int car_lock;
  int tim_lock;
  int sing_hold;
  int snr_stb;
} zr_mon_out;
zr_mon *zr_mon_new(int lanes);
void zr_mon_free(zr_mon *u);
void zr_mon_reset(zr_mon *u, zr_mon_out *out);
void zr_mon_step(zr_mon *u, const zr_mon_in *in, const zr_cfg *cfg, zr_mon_out *out);

/* zr_csr */
typedef struct zr_csr zr_csr;
typedef struct {
  int fe_pow;
  int fe_sat;
  zr_sb fe_sb;
  int tr_sat;
  int tr_fine;
  int err_rde;
  int foe_freq;
  int slip_cnt;
  uint64_t slip_idx;
  zr_sb dmap_sb;
  zr_upd_host upd;
  zr_mon_out mon;
} zr_csr_in;
typedef struct {
  zr_sb sb;
  int64_t beat;
  zr_cfg cfg;
  zr_tap_cmd cmd;
  int irq;
  int ready;
} zr_csr_out;
zr_csr *zr_csr_new(int lanes);
void zr_csr_free(zr_csr *u);
void zr_csr_attach_upd(zr_csr *u, const zr_upd *upd);
void zr_csr_reset(zr_csr *u, zr_csr_out *out);
int zr_csr_apb(zr_csr *u, const zr_csr_in *in, int write, uint32_t addr,
               uint32_t wdata, uint32_t strb, uint32_t *rdata);
void zr_csr_step(zr_csr *u, const zr_csr_in *in, zr_csr_out *out);

#endif
