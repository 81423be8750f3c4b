/* Reference model top level */
#include <stdlib.h>
#include <string.h>

#include "zr_model_int.h"
#include "zr_model_eval.h"

/* Edges after rst_n rises before the synchronized reset is released */
#define ZR_RST_SYNC_EDGES 2

/* What every port between the units shows in one cycle */
typedef struct {
  zr_csr_out csr;
  zr_smp_beat fe;
  int fe_pow;
  int fe_sat;
  zr_smp_beat tr;
  int tr_sat;
  int tr_fine;
  int syn_phase;
  int syn_stb;
  zr_win_beat win;
  zr_sym_beat mimo;
  zr_err_beat err;
  zr_tap_bus taps;
  zr_upd_host upd;
  zr_back_out back;
  zr_mon_out mon;
  zr_reinit_port reinit;
  zr_dual fe_dual;
  zr_dual tr_dual;
} zr_ports;

struct zr_model {
  int lanes;
  int upd_lanes;
  int bw[ZR_NCOEF];
  int d[ZR_NCOEF];
  int rst_edges;
  uint64_t cycle;

  zr_csr *csr;
  zr_fe *fe;
  zr_tr *tr;
  zr_win *win;
  zr_mimo *mimo;
  zr_err *err;
  zr_upd *upd;
  zr_back *back;
  zr_mon *mon;

  zr_ports port;
  zr_ports next;
  zr_trace trace;
};

zr_model *zr_model_new(int lanes, const int *bw, const int *d) {
  if (lanes < 4 || lanes > ZR_MAX_LANES || lanes % 4) return NULL;
  for (int c = 0; c < ZR_NCOEF; c++)
    if (bw[c] < 0 || bw[c] > ZR_TAP_FRAC || d[c] < 0 || d[c] > bw[c]) return NULL;

  zr_model *m = calloc(1, sizeof(*m));
  m->lanes = lanes;
  m->upd_lanes = ZR_UPD_LANES_L(lanes);
  memcpy(m->bw, bw, sizeof(m->bw));
  memcpy(m->d, d, sizeof(m->d));
  m->csr = zr_csr_new(lanes);
  m->fe = zr_fe_new(lanes);
  m->tr = zr_tr_new(lanes);
  m->win = zr_win_new(lanes);
  m->mimo = zr_mimo_new(lanes, bw, d);
  m->err = zr_err_new(lanes);
  m->upd = zr_upd_new(lanes, bw, d);
  m->back = zr_back_new(lanes);
  m->mon = zr_mon_new(lanes);
  zr_csr_attach_upd(m->csr, m->upd);
  zr_trace_init(&m->trace);
  zr_model_reset(m);
  return m;
}

void zr_model_free(zr_model *m) {
  if (!m) return;
  zr_csr_free(m->csr);
  zr_fe_free(m->fe);
  zr_tr_free(m->tr);
  zr_win_free(m->win);
  zr_mimo_free(m->mimo);
  zr_err_free(m->err);
  zr_upd_free(m->upd);
  zr_back_free(m->back);
  zr_mon_free(m->mon);
  if (m->trace.fp && m->trace.fp != stderr) fclose(m->trace.fp);
  free(m);
}

/* Reset every unit and show the port values that reset forces */
void zr_model_reset(zr_model *m) {
  m->rst_edges = 0;
  m->cycle = 0;
  memset(&m->port, 0, sizeof(m->port));
  m->port.fe.beat = m->port.tr.beat = m->port.win.beat = -1;
  m->port.mimo.beat = m->port.err.beat = -1;

  zr_csr_reset(m->csr, &m->port.csr);
  zr_fe_reset(m->fe);
  zr_tr_reset(m->tr);
  zr_win_reset(m->win);
  zr_mimo_reset(m->mimo);
  zr_err_reset(m->err);
  zr_upd_reset(m->upd, &m->port.taps, &m->port.upd);
  zr_back_reset(m->back);
  zr_mon_reset(m->mon, &m->port.mon);
}

static void fill_csr_in(const zr_model *m, zr_csr_in *in) {
  const zr_ports *p = &m->port;
  in->fe_pow = p->fe_pow;
  in->fe_sat = p->fe_sat;
  in->fe_sb = p->fe.sb;
  in->tr_sat = p->tr_sat;
  in->tr_fine = p->tr_fine;
  in->err_rde = p->err.rde;
  in->foe_freq = p->back.foe_freq;
  in->slip_cnt = p->back.slip_cnt;
  in->slip_idx = p->back.slip_idx;
  in->dmap_sb = p->back.dmap_sb;
  in->upd = p->upd;
  in->mon = p->mon;
}

int zr_model_apb(zr_model *m, int write, uint32_t addr, uint32_t wdata,
                 uint32_t strb, uint32_t *rdata) {
  uint32_t dummy;
  if (!rdata) rdata = &dummy;
  *rdata = 0;

  /* Drop transfers while pready is low */
  if (m->rst_edges < ZR_RST_SYNC_EDGES || !m->port.csr.ready) return 0;

  zr_csr_in in;
  fill_csr_in(m, &in);
  int err = zr_csr_apb(m->csr, &in, write, addr, wdata, strb, rdata);
  if (m->trace.apb)
    fprintf(m->trace.fp, "zr_model: cycle %llu apb %s 0x%03x wdata 0x%08x strb %x rdata 0x%08x err %d\n",
            (unsigned long long)m->cycle + 1, write ? "write" : "read", addr, wdata, strb, *rdata, err);
  return err;
}

static void back_cfg(const zr_cfg *cfg, const zr_mon_out *mon, const zr_err_beat *err,
                     zr_back_cfg *b) {
  b->fmt = cfg->fmt;
  b->foe_en = cfg->foe_en;
  b->foe_avg = cfg->foe_avg;
  b->foe_alpha = cfg->foe_alpha;
  b->cpr_en = cfg->cpr_en;
  b->slip_thr = cfg->slip_thr;
  b->llr_scale = cfg->llr_scale;
  b->llr_auto = cfg->llr_auto;
  b->mon_llr_scale = mon->llr_scale;
  b->mon_llr_scale_cmt = mon->llr_scale_cmt;
  b->err_rde = err->rde;
  b->err_vld = err->sb.vld;
  b->err_reacq = err->sb.reacq;
}

static void fill_out(const zr_model *m, zr_model_out *out) {
  const zr_ports *p = &m->port;
  memset(out, 0, sizeof(*out));
  out->fec_vld = p->back.fec_vld;
  out->fec_idx = p->back.fec_idx;
  memcpy(out->hard, p->back.hard, sizeof(out->hard));
  memcpy(out->llr, p->back.llr, sizeof(out->llr));
  out->syn_phase = p->syn_phase;
  out->syn_stb = p->syn_stb;
  out->irq = p->csr.irq;
  for (int c = 0; c < ZR_NCOEF; c++) {
    out->taps[c][0] = (int16_t)p->taps.h[c][0];
    out->taps[c][1] = (int16_t)p->taps.h[c][1];
  }
  out->taps_ep = p->taps.ep;
}

static void trace_ports(const zr_model *m) {
  const zr_ports *p = &m->port;
  const zr_trace *t = &m->trace;
  if (t->apb && (p->upd.sat_cnt || p->tr_sat || p->back.slip_cnt))
    fprintf(t->fp, "zr_model: cycle %llu upd_sat_cnt %d tr_sat %d cpr_slip_cnt %d\n",
            (unsigned long long)m->cycle, p->upd.sat_cnt, p->tr_sat, p->back.slip_cnt);
  if (!t->on) return;
  zr_trace_smp(t, m->lanes, m->cycle, "fe", &p->fe);
  zr_trace_smp(t, m->lanes, m->cycle, "tr", &p->tr);
  if (zr_trace_beat(t, p->tr.beat))
    fprintf(t->fp, "  tr_fine %d tr_sat %d syn_phase %d syn_stb %d\n", p->tr_fine,
            p->tr_sat, p->syn_phase, p->syn_stb);
  const zr_tr_dbg *dbg = zr_tr_debug(m->tr);
  if (zr_trace_beat(t, dbg->beat))
    fprintf(t->fp,
            "zr_model: cycle %llu tr loop beat %lld e=%lld P=%lld D=%lld tau=%d I=%d C=%d Ca=%d\n",
            (unsigned long long)m->cycle, (long long)dbg->beat, (long long)dbg->err,
            (long long)dbg->prop, (long long)dbg->intg, dbg->tau, dbg->integ, dbg->coarse,
            dbg->applied);
  if (zr_trace_beat(t, p->win.beat)) {
    fprintf(t->fp, "zr_model: cycle %llu win beat %lld ", (unsigned long long)m->cycle,
            (long long)p->win.beat);
    zr_trace_sb(t->fp, &p->win.sb);
    fputc('\n', t->fp);
  }
  zr_trace_sym(t, m->lanes, m->cycle, "mimo", &p->mimo);
  zr_trace_err(t, m->upd_lanes, m->cycle, &p->err);
  if (zr_trace_beat(t, p->err.beat) || zr_trace_beat(t, p->mimo.beat)) {
    const zr_tap_bus *tb = &p->taps;
    fprintf(t->fp, "zr_model: cycle %llu upd_taps ep=%d pre=%d off=%d\n ",
            (unsigned long long)m->cycle, tb->ep, tb->pre, tb->off);
    for (int c = 0; c < ZR_NCOEF; c++)
      fprintf(t->fp, " %d%+dj%s", tb->h[c][0], tb->h[c][1], c % ZR_NTAPS == ZR_NTAPS - 1 ? "\n " : "");
    fputc('\n', t->fp);
  }
  if (p->back.fec_vld) {
    int64_t beat = (int64_t)(p->back.fec_idx / (uint64_t)m->lanes);
    if (zr_trace_beat(t, beat)) {
      fprintf(t->fp, "zr_model: cycle %llu fec idx %llu\n", (unsigned long long)m->cycle,
              (unsigned long long)p->back.fec_idx);
      for (int pol = 0; pol < 2; pol++) {
        fprintf(t->fp, "  %s", pol ? "y" : "x");
        for (int j = 0; j < m->lanes; j++)
          fprintf(t->fp, " %x:%d,%d,%d,%d", p->back.hard[pol][j], p->back.llr[pol][j][0],
                  p->back.llr[pol][j][1], p->back.llr[pol][j][2], p->back.llr[pol][j][3]);
        fputc('\n', t->fp);
      }
    }
  }
}

/* One rising edge. Every unit computes its next port values from what the
 * ports show before the edge, and the new values then replace them. */
void zr_model_step(zr_model *m, const int8_t adc[4][ZR_MAX_SMPS],
                   zr_model_out *out) {
  m->cycle++;
  if (m->rst_edges < ZR_RST_SYNC_EDGES) {
    m->rst_edges++;
    fill_out(m, out);
    return;
  }

  const zr_ports *p = &m->port;
  zr_ports *n = &m->next;
  const zr_cfg *cfg = &p->csr.cfg;

  /* Step the host port */
  zr_csr_in in;
  fill_csr_in(m, &in);
  zr_csr_step(m->csr, &in, &n->csr);

  /* Step the front end and timing */
  zr_fe_step(m->fe, adc, &p->csr.sb, p->csr.beat, cfg, &n->fe, &n->fe_pow,
             &n->fe_sat);
  zr_fe_dual(m->fe, &n->fe_dual);
  zr_tr_set_dual(m->tr, &p->fe_dual);
  zr_tr_set_lock(m->tr, p->mon.tim_lock);
  zr_tr_step(m->tr, &p->fe, cfg, &n->tr, &n->tr_sat, &n->tr_fine, &n->syn_phase,
             &n->syn_stb);
  zr_tr_dual(m->tr, &n->tr_dual);

  /* Step the equalizer loop */
  zr_win_set_dual(m->win, &p->tr_dual, &n->tr_dual);
  zr_win_step(m->win, &p->tr, &n->tr, &n->win);
  zr_mimo_step(m->mimo, &p->win, &p->taps, &n->mimo);
  zr_err_set_reinit_done(m->err, p->reinit.done);
  zr_err_step(m->err, &p->mimo, cfg, &n->err);
  zr_upd_set_sing_req(m->upd, p->mon.sing_req);
  zr_upd_step(m->upd, &p->csr.sb, &p->win, &p->err, cfg, &p->csr.cmd, &n->taps, &n->upd);
  zr_upd_reinit_port(m->upd, &n->reinit);

  /* Step the back end */
  int z[2][2][ZR_MAX_LANES];
  for (int c = 0; c < ZR_NCOMP; c++)
    for (int j = 0; j < m->lanes; j++) z[c / 2][c % 2][j] = p->mimo.v[c][j];
  zr_back_cfg bcfg;
  back_cfg(cfg, &p->mon, &p->err, &bcfg);
  zr_back_step(m->back, (const int(*)[2][ZR_MAX_LANES])z, &p->mimo.sb, &bcfg, &n->back);

  /* Step the monitor beside the path */
  zr_mon_in mon_in;
  mon_in.csr_sb = p->csr.sb;
  mon_in.fe_pow = p->fe_pow;
  mon_in.fe_sb = p->fe.sb;
  mon_in.tr_fine = p->tr_fine;
  mon_in.tr_sat = p->tr_sat;
  mon_in.tr_sb = p->tr.sb;
  mon_in.mimo = &p->mimo;
  mon_in.cpr = &p->back;
  zr_mon_step(m->mon, &mon_in, cfg, &n->mon);

  m->port = *n;
  trace_ports(m);
  fill_out(m, out);
}

/* Accessors for wrappers that cannot see the structure */
int zr_model_lanes(const zr_model *m) { return m->lanes; }
uint64_t zr_model_cycle(const zr_model *m) { return m->cycle; }

/* Equalizer output with the epoch of every lane, as the ports show them now */
int zr_model_probe_mimo(const zr_model *m, int z[4][ZR_MAX_LANES], int ep[ZR_MAX_LANES]) {
  for (int j = 0; j < ZR_MAX_LANES; j++) {
    for (int c = 0; c < ZR_NCOMP; c++) z[c][j] = m->port.mimo.v[c][j];
    ep[j] = m->port.mimo.ep[j];
  }
  return m->port.mimo.sb.vld;
}

/* Symbols on cpr_*, the zr_dmap input, [pol][re, im][lane] */
int zr_model_probe_cpr(const zr_model *m, int v[2][2][ZR_MAX_LANES]) {
  memcpy(v, m->port.back.cpr_v, sizeof(m->port.back.cpr_v));
  return m->port.back.cpr_sb.vld;
}

int zr_model_probe_tr(const zr_model *m, int *fine, int *sat) {
  *fine = m->port.tr_fine;
  *sat = m->port.tr_sat;
  return m->port.tr.sb.vld;
}

/* Sideband on a named port: csr, fe, tr, win, mimo, err or dmap */
int zr_model_probe_sb(const zr_model *m, const char *port, zr_sb *sb) {
  const zr_ports *p = &m->port;
  if (!strcmp(port, "csr"))
    *sb = p->csr.sb;
  else if (!strcmp(port, "fe"))
    *sb = p->fe.sb;
  else if (!strcmp(port, "tr"))
    *sb = p->tr.sb;
  else if (!strcmp(port, "win"))
    *sb = p->win.sb;
  else if (!strcmp(port, "mimo"))
    *sb = p->mimo.sb;
  else if (!strcmp(port, "err"))
    *sb = p->err.sb;
  else if (!strcmp(port, "dmap"))
    *sb = p->back.dmap_sb;
  else
    return -1;
  return 0;
}

/* Window of one lane as zr_mimo filters it, element n at tap 20 - n */
int zr_model_probe_window(const zr_model *m, int lane, int16_t w[ZR_NCOMP][ZR_NTAPS]) {
  zr_win_view v = zr_win_lane(&m->port.win, lane);
  for (int c = 0; c < ZR_NCOMP; c++)
    for (int e = 0; e < ZR_NTAPS; e++) w[c][e] = v[c][2 * lane + e];
  return m->port.win.sb.vld;
}

/* Equalizer loop inputs for the equalizer-only evaluation */
void zr_model_probe_eq(const zr_model *m, zr_eval_rec *rec) {
  rec->tr = m->port.tr;
  rec->cfg = m->port.csr.cfg;
  rec->csr_sb = m->port.csr.sb;
  rec->cmd = m->port.csr.cmd;
  rec->sing_req = m->port.mon.sing_req;
}
