/* Reference model helpers */
#include <stdlib.h>
#include <string.h>

#include "zr_model_int.h"

void zr_pipe_init(zr_pipe *p, size_t size, int depth) {
  p->size = size;
  p->depth = depth;
  p->head = 0;
  p->buf = depth > 0 ? calloc((size_t)depth, size) : NULL;
}

void zr_pipe_free(zr_pipe *p) {
  free(p->buf);
  p->buf = NULL;
}

void zr_pipe_clear(zr_pipe *p, const void *fill) {
  for (int i = 0; i < p->depth; i++) memcpy(p->buf + (size_t)i * p->size, fill, p->size);
  p->head = 0;
}

/* Push one record and take the one pushed depth calls ago. in and out may
 * be the same record. */
void zr_pipe_shift(zr_pipe *p, const void *in, void *out) {
  if (p->depth == 0) {
    if (out != in) memcpy(out, in, p->size);
    return;
  }
  unsigned char *slot = p->buf + (size_t)p->head * p->size;
  unsigned char tmp[p->size];
  memcpy(tmp, in, p->size);
  memcpy(out, slot, p->size);
  memcpy(slot, tmp, p->size);
  p->head = (p->head + 1) % p->depth;
}

/* Round half up to shift fewer fractional bits */
int64_t zr_rnd(int64_t x, int shift) {
  if (shift <= 0) return x * ((int64_t)1 << -shift);
  return (x + ((int64_t)1 << (shift - 1))) >> shift;
}

/* Round half away from zero */
int64_t zr_rnd_sym(int64_t x, int shift) {
  if (shift <= 0) return x * ((int64_t)1 << -shift);
  int64_t half = (int64_t)1 << (shift - 1);
  return x >= 0 ? (x + half) >> shift : -((-x + half) >> shift);
}

/* Saturate to a signed width, setting *flag when clipped */
int64_t zr_sat(int64_t x, int width, int *flag) {
  int64_t hi = ((int64_t)1 << (width - 1)) - 1;
  int64_t lo = -hi - 1;
  if (x > hi) {
    if (flag) *flag = 1;
    return hi;
  }
  if (x < lo) {
    if (flag) *flag = 1;
    return lo;
  }
  return x;
}

/* Keep the low width bits as a signed value */
int64_t zr_wrap(int64_t x, int width) {
  uint64_t mask = width >= 64 ? ~(uint64_t)0 : (((uint64_t)1 << width) - 1);
  uint64_t u = (uint64_t)x & mask;
  if (width < 64 && (u >> (width - 1)) & 1) u |= ~mask;
  return (int64_t)u;
}

int64_t zr_floor_div(int64_t x, int64_t d) {
  int64_t q = x / d;
  if ((x % d != 0) && ((x < 0) != (d < 0))) q--;
  return q;
}

/* Read ZR_MODEL_TRACE as FIRST:LAST or a single beat number */
void zr_trace_init(zr_trace *t) {
  const char *spec = getenv("ZR_MODEL_TRACE");
  const char *file = getenv("ZR_MODEL_TRACE_FILE");
  const char *apb = getenv("ZR_MODEL_TRACE_APB");
  t->on = 0;
  t->apb = apb && *apb && *apb != '0';
  t->fp = stderr;
  if (file && *file) {
    FILE *fp = fopen(file, "w");
    if (fp) t->fp = fp;
  }
  if (!spec || !*spec) return;
  char *end;
  t->first = strtoll(spec, &end, 0);
  t->last = *end == ':' ? strtoll(end + 1, NULL, 0) : t->first;
  t->on = 1;
}

int zr_trace_beat(const zr_trace *t, int64_t beat) {
  return t->on && beat >= t->first && beat <= t->last;
}

void zr_trace_sb(FILE *fp, const zr_sb *sb) {
  fprintf(fp, "vld=%d cmt=%d off=%d scmt=%d soff=%d reacq=%d pre=%d", sb->vld,
          sb->cmt, sb->off, sb->scmt, sb->soff, sb->reacq, sb->pre);
}

static void trace_row(FILE *fp, const char *name, const int16_t *v, int n) {
  fprintf(fp, "  %s", name);
  for (int i = 0; i < n; i++) fprintf(fp, " %d", v[i]);
  fputc('\n', fp);
}

static const char *const comp_name[ZR_NCOMP] = {"xi", "xq", "yi", "yq"};

void zr_trace_smp(const zr_trace *t, int lanes, uint64_t cycle,
                  const char *unit, const zr_smp_beat *b) {
  if (!zr_trace_beat(t, b->beat)) return;
  fprintf(t->fp, "zr_model: cycle %llu %s beat %lld ", (unsigned long long)cycle,
          unit, (long long)b->beat);
  zr_trace_sb(t->fp, &b->sb);
  fputc('\n', t->fp);
  for (int c = 0; c < ZR_NCOMP; c++) trace_row(t->fp, comp_name[c], b->v[c], 2 * lanes);
}

void zr_trace_sym(const zr_trace *t, int lanes, uint64_t cycle,
                  const char *unit, const zr_sym_beat *b) {
  if (!zr_trace_beat(t, b->beat)) return;
  fprintf(t->fp, "zr_model: cycle %llu %s beat %lld ", (unsigned long long)cycle,
          unit, (long long)b->beat);
  zr_trace_sb(t->fp, &b->sb);
  fputc('\n', t->fp);
  for (int c = 0; c < ZR_NCOMP; c++) trace_row(t->fp, comp_name[c], b->v[c], lanes);
  fprintf(t->fp, "  ep");
  for (int j = 0; j < lanes; j++) fprintf(t->fp, " %d", b->ep[j]);
  fputc('\n', t->fp);
}

void zr_trace_err(const zr_trace *t, int upd_lanes, uint64_t cycle,
                  const zr_err_beat *b) {
  if (!zr_trace_beat(t, b->beat)) return;
  fprintf(t->fp, "zr_model: cycle %llu err beat %lld rde=%d ",
          (unsigned long long)cycle, (long long)b->beat, b->rde);
  zr_trace_sb(t->fp, &b->sb);
  fputc('\n', t->fp);
  for (int c = 0; c < ZR_NCOMP; c++) trace_row(t->fp, comp_name[c], b->e[c], upd_lanes);
  fprintf(t->fp, "  ep");
  for (int i = 0; i < upd_lanes; i++) fprintf(t->fp, " %d", b->ep[i]);
  fputc('\n', t->fp);
}
